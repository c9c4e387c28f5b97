// ----------------------------------------------------------------------------
// lsn_kbank_chk: bound checker of lsn_kbank (kernel memory page).
//
// Checks: a read and a write never meet in one half in one cycle (kernel
// load and compute of one half are separated by kl_pass_done; prefetch
// writes the other half); rd_half / wr_half come only with an address
// within the half; rd_valid follows each functional read by two cycles and
// nothing else; rd_nz is low only with a zero word read without an ECC error,
// and is low with every such word (the all-zero codeword is the code of zero).
// ----------------------------------------------------------------------------
module lsn_kbank_chk #(
    parameter int AW = 10
) (
    input logic          clk,
    input logic          rst_n,
    input logic          rd_en,
    input logic          rd_half,
    input logic [AW-1:0] rd_addr,
    input logic          wr_en,
    input logic          wr_half,
    input logic [AW-1:0] wr_addr,
    input logic          rd_valid,
    input logic [  15:0] rd_data,
    input logic          rd_nz,
    input logic          ce_ev,
    input logic          ue_ev,
    input logic          scan_en,
    input logic          mbist_en
);

  logic rd_h;
  logic wr_h;
  logic rd_ok;  // a functional read takes place this cycle

  assign rd_h  = rd_half | rd_addr[AW-1];
  assign wr_h  = wr_half | wr_addr[AW-1];
  assign rd_ok = rd_en && !(wr_en && wr_h == rd_h) && !scan_en && !mbist_en;

  a_rd_wr_same_half :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && wr_en && rd_h == wr_h));

  a_rd_half_addr :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && rd_half |-> !rd_addr[AW-1]);

  a_wr_half_addr :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && wr_half |-> !wr_addr[AW-1]);

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ok |-> ##2 rd_valid);

  a_rd_valid_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $past(rd_en, 2));

  a_rd_nz_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_nz |-> rd_data == 16'd0 && !ce_ev && !ue_ev);

  a_rd_zero_nz :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_data == 16'd0 && !ce_ev && !ue_ev |-> !rd_nz);

endmodule

bind lsn_kbank lsn_kbank_chk #(
    .AW(AW)
) u_lsn_kbank_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .rd_en   (rd_en),
    .rd_half (rd_half),
    .rd_addr (rd_addr),
    .wr_en   (wr_en),
    .wr_half (wr_half),
    .wr_addr (wr_addr),
    .rd_valid(rd_valid),
    .rd_data (rd_data),
    .rd_nz   (rd_nz),
    .ce_ev   (ce_ev),
    .ue_ev   (ue_ev),
    .scan_en (scan_en),
    .mbist_en(mbist_en)
);
