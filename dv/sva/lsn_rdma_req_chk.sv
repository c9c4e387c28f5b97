// ----------------------------------------------------------------------------
// lsn_rdma_req_chk: bound checker of lsn_rdma_req (request side of the read
// DMA; partitions page, Read DMA: request side, response side and staging
// side).
//
// Checks: AR valid and payload stable until ar_ready; ar_len <= 15, no burst
// crosses 4 KB, AR addresses beat aligned; no allocation in a flush cycle;
// at most 16 slots used; the allocation register shows only allocations
// (one cycle after each, with its ID, client and length).
// ----------------------------------------------------------------------------
module lsn_rdma_req_chk #(
    parameter int DW  = 128,
    parameter int IDW = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           flush,
    input logic           ar_valid,
    input logic           ar_ready,
    input logic [IDW-1:0] ar_id,
    input logic [   39:0] ar_addr,
    input logic [    7:0] ar_len,
    input logic           pol_al_valid,
    input logic [    3:0] pol_al_id,
    input logic [    3:0] pol_al_cli,
    input logic [    3:0] pol_al_len,
    input logic           al_valid,
    input logic [    3:0] al_id,
    input logic [    3:0] al_cli,
    input logic [    3:0] al_len,
    input logic [    4:0] used_q
);

  localparam int BEAT_LSB = $clog2(DW / 8);
  localparam int WIN_BEATS = 4096 / (DW / 8);  // beats in 4 KB

  // ---------------------------------------------------------------- AR
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_valid && !ar_ready) |=> ar_valid && $stable(
      {ar_id, ar_addr, ar_len}
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_len <= 8'd15);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (int'(ar_addr[11:BEAT_LSB]) + int'(ar_len)) < WIN_BEATS);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[BEAT_LSB-1:0] == '0);

  // ---------------------------------------------------------------- slots and flush
  a_no_alloc_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !pol_al_valid);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= 5'd16);

  // the allocation register: exactly the allocations, one cycle later
  a_al_reg :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid == $past(
      pol_al_valid
  ) && (!al_valid || {al_id, al_cli, al_len} == $past(
      {pol_al_id, pol_al_cli, pol_al_len}
  )));

endmodule

bind lsn_rdma_req lsn_rdma_req_chk #(
    .DW (DW),
    .IDW(IDW)
) u_lsn_rdma_req_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .ar_valid    (ar_valid),
    .ar_ready    (ar_ready),
    .ar_id       (ar_id),
    .ar_addr     (ar_addr),
    .ar_len      (ar_len),
    .pol_al_valid(pol_al_valid),
    .pol_al_id   (pol_al_id),
    .pol_al_cli  (pol_al_cli),
    .pol_al_len  (pol_al_len),
    .al_valid    (al_valid),
    .al_id       (al_id),
    .al_cli      (al_cli),
    .al_len      (al_len),
    .used_q      (used_q)
);
