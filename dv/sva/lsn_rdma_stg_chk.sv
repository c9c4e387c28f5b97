// ----------------------------------------------------------------------------
// lsn_rdma_stg_chk: bound checker of lsn_rdma_stg (staging side of the read
// DMA; partitions page, Read DMA: request side, response side and staging
// side).
//
// Checks: the input head is that of group in_sel, stable while in_sel stays
// unless the group is cleared in the next cycle; in_avail[in_sel] equals
// in_valid; a group's head beat stays available until it is taken or the
// group is cleared.
// ----------------------------------------------------------------------------
module lsn_rdma_stg_chk #(
    parameter int DW = 128
) (
    input logic          clk,
    input logic          rst_n,
    input logic [   7:0] clr_grp,
    input logic [   2:0] in_sel,
    input logic [   7:0] in_avail,
    input logic          in_valid,
    input logic          in_ready,
    input logic [DW-1:0] in_data,
    input logic          in_end
);

  // clr_grp is the request side's registered clear: a group cleared in the
  // next cycle may withdraw its beat
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && !in_ready) |=> clr_grp[$past(
      in_sel
  )] || (in_sel != $past(
      in_sel
  )) || (in_valid && $stable(
      {in_data, in_end}
  )));

  a_in_avail_sel :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid == in_avail[in_sel]);

  for (genvar g = 0; g < 8; g++) begin : g_avail
    a_in_avail_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_avail[g] && !(in_ready && in_sel == g)) |=> clr_grp[g] || in_avail[g]);
  end

endmodule

bind lsn_rdma_stg lsn_rdma_stg_chk #(
    .DW(DW)
) u_lsn_rdma_stg_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clr_grp (clr_grp),
    .in_sel  (in_sel),
    .in_avail(in_avail),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data (in_data),
    .in_end  (in_end)
);
