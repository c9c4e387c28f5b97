// ----------------------------------------------------------------------------
// lsn_kmem_loader_chk: bound checker of lsn_kmem_loader.
//
// Checks: kd valid and payload stable until kd_ready; a beat is used only
// while a part loads; a weight beat enables blocks of one half, contiguous
// from the half's first block (or, a compressed pair, the low half whole and
// the high half so), and addresses a slice below C;
// with kw_half set the address is within the half; bias enables contiguous
// from bit 0; weight and bias beats never share a cycle; a write comes only
// from a loading state (one cycle later); kd_stop and kf_ev are single
// pulses; the running pass's done level never rises while a write of its
// own part is still to come (the level is set only after the part ended).
// ----------------------------------------------------------------------------
module lsn_kmem_loader_chk #(
    parameter int AXI_DW = 128,
    parameter int C      = 8,
    parameter int C_W    = 3,
    parameter int KB_AW  = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              kd_valid,
    input logic              kd_ready,
    input logic [AXI_DW-1:0] kd_data,
    input logic              kd_last,
    input logic              kd_gen,
    input logic              kd_use,
    input logic              loading,
    input logic              nxt_q,
    input logic              kw_valid,
    input logic [   C_W-1:0] kw_slice,
    input logic [      15:0] kw_be,
    input logic [ KB_AW-1:0] kw_addr,
    input logic              kw_half,
    input logic              bias_valid,
    input logic [       3:0] bias_be,
    input logic              kl_pass_done,
    input logic              kd_stop,
    input logic              kf_ev
);

  function automatic bit low_ones(input logic [7:0] m);
    return m != 8'd0 && ((m & (m + 8'd1)) == 8'd0);
  endfunction

  a_kd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kd_valid && !kd_ready) |=> kd_valid && $stable(
      kd_data
  ) && $stable(
      kd_last
  ) && $stable(
      kd_gen
  ));

  a_use_loading :
  assert property (@(posedge clk) disable iff (!rst_n) kd_use |-> loading);

  // one half, or a pair of chunks (compressed INT16): the low half whole
  a_kw_half :
  assert property (@(posedge clk) disable iff (!rst_n) kw_valid |->
      (kw_be[15:8] == 8'd0 && low_ones(
      kw_be[7:0]
  )) || ((kw_be[7:0] == 8'd0 || kw_be[7:0] == 8'hFF) && low_ones(
      kw_be[15:8]
  )));

  a_kw_slice :
  assert property (@(posedge clk) disable iff (!rst_n) kw_valid |-> int'(kw_slice) < C);

  a_kw_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) (kw_valid && kw_half) |->
      !kw_addr[KB_AW-1]);

  a_bias_be :
  assert property (@(posedge clk) disable iff (!rst_n) bias_valid |-> low_ones({4'd0, bias_be}));

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(kw_valid && bias_valid));

  a_write_from_load :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kw_valid || bias_valid) |-> $past(
      loading
  ));

  // a part loading for the running pass writes only while its level is low
  a_no_write_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kl_pass_done && !nxt_q) |-> !kw_valid && !bias_valid);

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kd_stop |=> !kd_stop);

  a_kf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kf_ev |=> !kf_ev);

endmodule

bind lsn_kmem_loader lsn_kmem_loader_chk #(
    .AXI_DW(AXI_DW),
    .C     (C),
    .C_W   (C_W),
    .KB_AW (KB_AW)
) u_lsn_kmem_loader_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .kd_valid    (kd_valid),
    .kd_ready    (kd_ready),
    .kd_data     (kd_data),
    .kd_last     (kd_last),
    .kd_gen      (kd_gen),
    .kd_use      (kd_use),
    .loading     (loading),
    .nxt_q       (nxt_q),
    .kw_valid    (kw_valid),
    .kw_slice    (kw_slice),
    .kw_be       (kw_be),
    .kw_addr     (kw_addr),
    .kw_half     (kw_half),
    .bias_valid  (bias_valid),
    .bias_be     (bias_be),
    .kl_pass_done(kl_pass_done),
    .kd_stop     (kd_stop),
    .kf_ev       (kf_ev)
);
