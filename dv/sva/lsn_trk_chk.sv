// ----------------------------------------------------------------------------
// lsn_trk_chk: bound checker of lsn_trk.
//
// idp read port: request held with its address until rd_ready (assumption on
// the idp, checked); every accepted read answered exactly 3 cycles later and
// no response without one; no read of the entry written in the same cycle;
// a tail lookup keeps rd_ready low; ce/ue and the event pulses; a ce_ev or
// ue_ev only in the cycle after one with rd_busy high, so that the idle level
// that waits for rd_busy never lets an ECC event of the tracker come later.
// ----------------------------------------------------------------------------
module lsn_trk_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       clr,
    input wire       rd_valid,
    input wire       rd_ready,
    input wire [8:0] rd_row,
    input wire [2:0] rd_grp,
    input wire       rd_resp_valid,
    input wire       id_rd,
    input wire       issue,
    input wire       trk_wr_valid,
    input wire [8:0] trk_wr_row,
    input wire [2:0] trk_wr_grp,
    input wire       ce_ev,
    input wire       ue_ev,
    input wire       rd_busy
);
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      {rd_row, rd_grp}
  )))
  else $error("trk: idp read request dropped or changed before rd_ready");
  a_resp_lat :
  assert property (@(posedge clk) disable iff (!rst_n || clr) id_rd |-> ##3 rd_resp_valid)
  else $error("trk: accepted read not answered 3 cycles later");
  a_resp_only :
  assert property (@(posedge clk) disable iff (!rst_n) rd_resp_valid |-> $past(id_rd, 3))
  else $error("trk: response without a read 3 cycles before");
  a_no_same_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (id_rd && trk_wr_valid) |-> ({rd_row, rd_grp} != {trk_wr_row, trk_wr_grp}))
  else $error("trk: idp read of the entry written in the same cycle");
  a_lookup_first :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (!rd_ready && !id_rd))
  else $error("trk: idp read accepted in a tail-lookup cycle");
  a_ce_ue :
  assert property (@(posedge clk) disable iff (!rst_n) !(ce_ev && ue_ev))
  else $error("trk: ce and ue together");
  a_ev_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (ce_ev || ue_ev) |-> $past(rd_busy))
  else $error("trk: ce_ev or ue_ev without rd_busy high in the previous cycle");
endmodule

bind lsn_trk lsn_trk_chk u_lsn_trk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clr          (clr),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_row       (rd_row),
    .rd_grp       (rd_grp),
    .rd_resp_valid(rd_resp_valid),
    .id_rd        (id_rd),
    .issue        (issue),
    .trk_wr_valid (trk_wr_valid),
    .trk_wr_row   (trk_wr_row),
    .trk_wr_grp   (trk_wr_grp),
    .ce_ev        (ce_ev),
    .ue_ev        (ue_ev),
    .rd_busy      (rd_busy)
);
