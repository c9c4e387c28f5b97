// lsn_ram_1r1w_chk: bound checker of lsn_ram_1r1w.
// A functional read of the address written in the same cycle returns
// undefined data; no unit may issue one (MBIST and scan cycles excluded).
// With NCP port copies the rule holds for every copy, and the copies are
// equal (the wrapper's contract: copy k serves its share of the addresses)
// from the first cycle with every enable low (after the users' reset).
// The RAM has no reset: the check runs at every clock edge but the first.
// The users drive the enables from flops with an asynchronous reset. A
// reset that is low from time zero without a falling edge (the output flop
// of the reset synchronizer starting at zero under random initial state) is
// applied by the simulator's flops only at the first clock edge, so the
// enables sampled at that edge are the initial state, which a reset held
// low never shows in silicon; from the second edge of the reset on they are
// low.
module lsn_ram_1r1w_chk #(
    parameter int AW  = 8,
    parameter int NCP = 1
) (
    input logic              clk,
    input logic [   NCP-1:0] rd_en,
    input logic [NCP*AW-1:0] rd_addr,
    input logic [   NCP-1:0] wr_en,
    input logic [NCP*AW-1:0] wr_addr,
    input logic              scan_en,
    input logic              mb_sel
);

  // high from the second clock edge on (header: the first edge is not checked)
  logic past_first = 1'b0;
  always @(posedge clk) past_first <= 1'b1;

  for (genvar k = 0; k < NCP; k++) begin : g_k
    a_same_addr :
    assert property (@(posedge clk) past_first |-> !(rd_en[k] && wr_en[k] && !scan_en &&
                                                     !mb_sel &&
                                                     rd_addr[k*AW+:AW] == wr_addr[k*AW+:AW]))
    else $error("lsn_ram_1r1w: read and write of the same address in one cycle");

    if (k > 0) begin : g_eq
      // The copies are flops that may start unequal (no reset seen yet):
      // the check is armed once every enable has been low in one cycle,
      // which the users' reset gives.
      logic armed = 1'b0;
      always @(posedge clk) begin
        if (rd_en == '0 && wr_en == '0) armed <= 1'b1;
      end

      a_copies_equal :
      assert property (@(posedge clk) disable iff (!armed)
                       rd_en[k] == rd_en[0] && wr_en[k] == wr_en[0] &&
                       (!rd_en[0] || rd_addr[k*AW+:AW] == rd_addr[AW-1:0]) &&
                       (!wr_en[0] || wr_addr[k*AW+:AW] == wr_addr[AW-1:0]))
      else $error("lsn_ram_1r1w: port copy %0d differs from copy 0", k);
    end
  end

endmodule

bind lsn_ram_1r1w lsn_ram_1r1w_chk #(
    .AW (AW),
    .NCP(NCP)
) u_lsn_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .scan_en(scan_en),
    .mb_sel (mb_sel)
);
