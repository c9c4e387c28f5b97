// ----------------------------------------------------------------------------
// lsn_rdma_stage_chk: bound checker of lsn_rdma_stage (the read DMA's staging
// regions in the head-buffer RAM; read DMA page, Head-buffer RAM; partitions
// page, Read DMA: staging push).
//
// The staging push has no back-pressure: the lease guarantees the row. The
// push is checked in the cycle of its HBR write (wr_en, wr_grp: the unit's
// write stage W1, one cycle after the beat on sw_*). Checks:
// a beat is written into group g's region only while the region holds fewer
// than REG_DEPTH staged beats (a full region would overwrite its oldest
// unread row, which is also the row read in that cycle); a region never holds
// more than REG_DEPTH beats; the read scheduler reads a region only when it
// holds a staged beat; a lease return follows a read of the same group one
// cycle later, and only then.
// ----------------------------------------------------------------------------
module lsn_rdma_stage_chk #(
    parameter int NGRP      = 8,
    parameter int REG_DEPTH = 256
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           wr_en,
    input logic [                    2:0] sw_grp,
    input logic [               NGRP-1:0] clr_grp,
    input logic [               NGRP-1:0] gnt,
    input logic [               NGRP-1:0] ret,
    input logic [$clog2(REG_DEPTH+1)-1:0] scnt_q [NGRP]
);

  for (genvar g = 0; g < NGRP; g++) begin : g_grp
    a_stg_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_en && sw_grp == 3'(g)) |-> int'(scnt_q[g]) < REG_DEPTH);

    a_stg_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(scnt_q[g]) <= REG_DEPTH);

    a_stg_read_staged :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[g] |-> scnt_q[g] != '0);

    a_stg_ret :
    assert property (@(posedge clk) disable iff (!rst_n) ret[g] == $past(gnt[g] && !clr_grp[g]));
  end

endmodule

bind lsn_rdma_stage lsn_rdma_stage_chk #(
    .NGRP     (NGRP),
    .REG_DEPTH(REG_DEPTH)
) u_lsn_rdma_stage_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .sw_grp (wr_grp),
    .clr_grp(clr_grp),
    .gnt    (gnt),
    .ret    (ret),
    .scnt_q (scnt_q)
);
