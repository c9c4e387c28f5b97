// ----------------------------------------------------------------------------
// lsn_part_kload_chk: bound checker of lsn_part_kload, the kernel-loader
// partition (partitions page, PRE side and Kernel-write bus).
//
// Checks: the kernel stream into the partition is held until taken (valid
// and payload stable while not ready, except from the sender's clear
// kd_clr); at most one slice copy carries a kernel write in a cycle, and
// copy s only writes of slice s; every slice's kl_pass_done copy equals the
// partition's kl_pass_done (one stage); a slice never sees a write of the
// running pass's part while that pass's done level is high (the copies and
// the level leave in the same stage); no kernel write leaves while the
// partition reports idle; kd_stop and kf_ev are single pulses.
// ----------------------------------------------------------------------------
module lsn_part_kload_chk #(
    parameter int AXI_DW = 128,
    parameter int C      = 8,
    parameter int C_W    = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              kd_valid,
    input logic              kd_ready,
    input logic [AXI_DW-1:0] kd_data,
    input logic              kd_last,
    input logic              kd_gen,
    input logic              kd_clr,
    input logic              kd_stop,
    input logic [     C-1:0] slc_kw_valid,
    input logic [ C*C_W-1:0] slc_kw_slice,
    input logic [     C-1:0] slc_kl_pass_done,
    input logic              kl_pass_done,
    input logic              kl_idle_out,
    input logic              kf_ev,
    input logic              nxt_q              // the loader's part is the next pass's
);

  a_kd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kd_valid && !kd_ready && !kd_clr) |=> kd_valid && $stable(
      kd_data
  ) && $stable(
      kd_last
  ) && $stable(
      kd_gen
  ))
  else $error("lsn_part_kload: kernel beat withdrawn or changed before it was taken");

  a_one_slice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slc_kw_valid))
  else $error("lsn_part_kload: kernel write on more than one slice copy");

  for (genvar s = 0; s < C; s++) begin : g_s
    a_own_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        slc_kw_valid[s] |-> int'(slc_kw_slice[s*C_W+:C_W]) == s)
    else $error("lsn_part_kload: slice copy %0d carries a write of another slice", s);

    a_done_copy :
    assert property (@(posedge clk) disable iff (!rst_n) slc_kl_pass_done[s] == kl_pass_done)
    else $error("lsn_part_kload: kl_pass_done copy of slice %0d differs", s);

    // the write and the level of the loader's cycle before leave together
    a_no_write_after_done :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        (slc_kw_valid[s] && slc_kl_pass_done[s]) |-> $past(
        nxt_q
    ))
    else
      $error("lsn_part_kload: slice %0d sees a write of the running pass after its done level", s);
  end

  a_idle_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) kl_idle_out |-> slc_kw_valid == '0)
  else $error("lsn_part_kload: a kernel write while the partition reports idle");

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kd_stop |=> !kd_stop)
  else $error("lsn_part_kload: kd_stop longer than one cycle");

  a_kf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kf_ev |=> !kf_ev)
  else $error("lsn_part_kload: kf_ev longer than one cycle");

endmodule

bind lsn_part_kload lsn_part_kload_chk #(
    .AXI_DW(AXI_DW),
    .C     (C),
    .C_W   (C_W)
) u_lsn_part_kload_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .kd_valid        (kd_valid),
    .kd_ready        (kd_ready),
    .kd_data         (kd_data),
    .kd_last         (kd_last),
    .kd_gen          (kd_gen),
    .kd_clr          (kd_clr),
    .kd_stop         (kd_stop),
    .slc_kw_valid    (slc_kw_valid),
    .slc_kw_slice    (slc_kw_slice),
    .slc_kl_pass_done(slc_kl_pass_done),
    .kl_pass_done    (kl_pass_done),
    .kl_idle_out     (kl_idle_out),
    .kf_ev           (kf_ev),
    .nxt_q           (u_kl.nxt_q)
);
