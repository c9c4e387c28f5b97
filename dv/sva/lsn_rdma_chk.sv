// ----------------------------------------------------------------------------
// lsn_rdma_chk: bound checker of lsn_rdma, for the properties that need both
// the AR and the R channel (the request and the response side).
//
// Checks: an AR ID is never reused while outstanding (AR accepted, last R not
// yet); an R beat for an ID not outstanding (no AR of that ID pending) gives
// rerr_ev with address 0 two cycles later, an r_last not on beat ar_len gives
// rerr_ev with the AR's address; rd_idle only with nothing outstanding and
// no AR shown. The checkers of the three sides (lsn_rdma_req_chk,
// lsn_rdma_rsp_chk, lsn_rdma_stg_chk) check each side's ports.
// ----------------------------------------------------------------------------
module lsn_rdma_chk #(
    parameter int IDW = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ar_valid,
    input logic           ar_ready,
    input logic [IDW-1:0] ar_id,
    input logic [   39:0] ar_addr,
    input logic [    7:0] ar_len,
    input logic           r_valid,
    input logic           r_ready,
    input logic [IDW-1:0] r_id,
    input logic           r_last,
    input logic           rerr_ev,
    input logic [   39:0] rerr_addr,
    input logic           rd_idle
);

  localparam int NID = 1 << IDW;

  logic [NID-1:0] outst_q;  // ID outstanding (AR accepted, last R not yet)
  logic [    7:0] len_q                                                        [NID];
  logic [    7:0] beat_q                                                       [NID];
  logic [   39:0] addr_q                                                       [NID];
  logic           stray_s1;  // R beat for an ID not outstanding, no AR pending
  logic [IDW-1:0] stray_id_s1;
  logic           lerr_s1;  // r_last mismatch on an outstanding ID
  logic           lerr_s2;
  logic [   39:0] lerr_addr_s1;
  logic [   39:0] lerr_addr_s2;

  wire            ar_hs = ar_valid && ar_ready;
  wire            r_hs = r_valid && r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outst_q <= '0;
      for (int i = 0; i < NID; i++) begin
        beat_q[i] <= '0;
        len_q[i]  <= '0;
      end
    end else begin
      if (r_hs && outst_q[r_id]) begin
        if (beat_q[r_id] == len_q[r_id]) begin
          outst_q[r_id] <= 1'b0;
          beat_q[r_id]  <= '0;
        end else begin
          beat_q[r_id] <= beat_q[r_id] + 8'd1;
        end
      end
      if (ar_hs) begin
        outst_q[ar_id] <= 1'b1;
        len_q[ar_id]   <= ar_len;
        beat_q[ar_id]  <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_s1 <= 1'b0;
      lerr_s1  <= 1'b0;
      lerr_s2  <= 1'b0;
    end else begin
      stray_s1 <= r_hs && !outst_q[r_id] && !(ar_valid && ar_id == r_id);
      lerr_s1  <= r_hs && outst_q[r_id] && (r_last != (beat_q[r_id] == len_q[r_id]));
      lerr_s2  <= lerr_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_hs) addr_q[ar_id] <= ar_addr;
    stray_id_s1  <= r_id;
    lerr_addr_s1 <= addr_q[r_id];
    lerr_addr_s2 <= lerr_addr_s1;
  end

  // ---------------------------------------------------------------- AR
  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> !outst_q[ar_id]);

  // ---------------------------------------------------------------- R
  // responses outside the protocol are reported (the slot of an AR still
  // waiting in the AR buffer is already open, so that case is excluded)
  a_r_stray_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stray_s1 && !(ar_valid && ar_id == stray_id_s1)) |=> rerr_ev && rerr_addr == 40'd0);

  a_r_last_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      lerr_s2 |-> rerr_ev && rerr_addr == lerr_addr_s2);

  // ---------------------------------------------------------------- idle
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_idle |-> (outst_q == '0 && !ar_valid));

endmodule

bind lsn_rdma lsn_rdma_chk #(
    .IDW(IDW)
) u_lsn_rdma_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ar_valid (ar_valid),
    .ar_ready (ar_ready),
    .ar_id    (ar_id),
    .ar_addr  (ar_addr),
    .ar_len   (ar_len),
    .r_valid  (r_valid),
    .r_ready  (r_ready),
    .r_id     (r_id),
    .r_last   (r_last),
    .rerr_ev  (rerr_ev),
    .rerr_addr(rerr_addr),
    .rd_idle  (rd_idle)
);
