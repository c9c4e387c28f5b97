// ----------------------------------------------------------------------------
// lsn_px_probe: bound to the partition that holds the row FSMs' pixel FIFOs
// and the merge; passes, every core cycle, its flush and pass start, the
// entries the row FSMs send across the boundary, the pops returned to them
// and the bundles taken from the pixel bus (with px_eos) to lsn_test_pkg's
// px_probe_note(), so that lsn_test_px_flush can flush mid-stripe with
// entries in flight. It reads ports only and drives nothing; no expected
// value comes from it.
// ----------------------------------------------------------------------------
module lsn_px_probe #(
    parameter int NFSM = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic            flush,
    input logic            pass_start,
    input logic [NFSM-1:0] ent_valid,
    input logic [NFSM-1:0] ent_pop_ret,
    input logic            px_valid,
    input logic            px_ready,
    input logic            px_eos
);
  always @(posedge clk) begin
    if (rst_n)
      lsn_test_pkg::px_probe_note(flush, pass_start, $countones(ent_valid), $countones(ent_pop_ret),
                                  px_valid && px_ready, px_valid && px_ready && px_eos);
  end
endmodule

bind lsn_part_idp lsn_px_probe #(
    .NFSM(NFSM)
) u_lsn_px_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .pass_start (pass_start),
    .ent_valid  (f_ent_valid),
    .ent_pop_ret(f_ent_pop),
    .px_valid   (px_valid),
    .px_ready   (px_ready),
    .px_eos     (px_eos)
);
