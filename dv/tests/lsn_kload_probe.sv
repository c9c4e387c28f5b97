// ----------------------------------------------------------------------------
// lsn_kload_probe: bound to the kernel loader (lsn_kmem_loader); passes its
// kernel-pass command, pass start, done level, writes, taken beats and format
// event of each core cycle to lsn_test_pkg's kload_probe_note(), so that the
// kernel-path tests can see when a kernel pass starts (with its pass_start
// or alone: a prefetch), when its last bank or bias write is, and how many
// beats it takes. It reads ports of the loader only and drives nothing; no
// expected value comes from it.
// ----------------------------------------------------------------------------
module lsn_kload_probe (
    input logic clk,
    input logic rst_n,
    input logic kp_start,
    input logic pass_start,
    input logic kl_pass_done,
    input logic kw_valid,
    input logic bias_valid,
    input logic kd_valid,
    input logic kd_ready,
    input logic kf_ev
);
  always @(posedge clk) begin
    if (rst_n)
      lsn_test_pkg::kload_probe_note(
          {kf_ev, kd_valid && kd_ready, kl_pass_done, kw_valid || bias_valid, pass_start, kp_start
          });
  end
endmodule

bind lsn_kmem_loader lsn_kload_probe u_lsn_kload_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .kp_start    (kp_start),
    .pass_start  (pass_start),
    .kl_pass_done(kl_pass_done),
    .kw_valid    (kw_valid),
    .bias_valid  (bias_valid),
    .kd_valid    (kd_valid),
    .kd_ready    (kd_ready),
    .kf_ev       (kf_ev)
);
