// ----------------------------------------------------------------------------
// lsn_part_slice_chk: bound assertions for the slice partition wrapper.
//
// Lane link: a lane entry is taken from the receiver only while it is valid,
// and an entry at the head of a slice that holds no map of the pass (its
// controller not assigned) is popped in the cycle it is there, outside the
// receiver's clear window: the credits of an unassigned slice come back as
// fast as those of a slice that pops every cycle.
// Injection: with ONCE set, only slice 0 passes a kernel-bank or
// controller-parity request to its MAC groups (lsn_part_macgrp) or its
// controller.
// ----------------------------------------------------------------------------
module lsn_part_slice_chk #(
    parameter int SLICE_IDX = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_win,
    input logic        ctrl_assigned,
    input logic        sl_valid,
    input logic        sl_pop,
    input logic        inj_once,
    input logic        par_once,
    input logic [15:0] km_inj,         // groups 7..0 (LSN_MG_NUM), two bits each
    input logic        par_inj
);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sl_pop |-> sl_valid)
  else $error("lsn_part_slice: the controller pops an empty lane receiver");

  a_unassigned_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sl_valid && !ctrl_assigned && !rx_win) |-> sl_pop)
  else $error("lsn_part_slice: an unassigned slice leaves a lane entry at its head");

  if (SLICE_IDX != 0) begin : g_once
    a_km_once_slice0 :
    assert property (@(posedge clk) disable iff (!rst_n) inj_once |-> km_inj == 16'd0)
    else $error("lsn_part_slice: slice %0d takes a ONCE kernel-bank injection", SLICE_IDX);

    a_par_once_slice0 :
    assert property (@(posedge clk) disable iff (!rst_n) par_once |-> !par_inj)
    else $error("lsn_part_slice: slice %0d takes a ONCE parity injection", SLICE_IDX);
  end

endmodule

bind lsn_part_slice lsn_part_slice_chk #(
    .SLICE_IDX(SLICE_IDX)
) u_lsn_part_slice_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_win(u_sctl.u_lane_rx.win),
    .ctrl_assigned(u_sctl.u_ctrl.assigned_q),
    .sl_valid(u_sctl.sl_valid),
    .sl_pop(u_sctl.sl_pop),
    .inj_once(inj_once),
    .par_once(par_once),
    .km_inj({
      g_grp[7].u_grp.km_inj,
      g_grp[6].u_grp.km_inj,
      g_grp[5].u_grp.km_inj,
      g_grp[4].u_grp.km_inj,
      g_grp[3].u_grp.km_inj,
      g_grp[2].u_grp.km_inj,
      g_grp[1].u_grp.km_inj,
      g_grp[0].u_grp.km_inj
    }),
    .par_inj(u_sctl.par_inj)
);
