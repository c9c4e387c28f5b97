// ----------------------------------------------------------------------------
// lsn_unpack_chk: bound checker of lsn_unpack.
//
// Write request held with address and data until granted (except when the
// unpacker clears); granted lines at consecutive ring addresses within a
// pass; line tail_line-1 never queued; in_grp_done one-hot; event pulses one
// cycle wide; in_sel changes only after a cycle without in_ready; the writer
// position never moves back within a pass. INT8: the layer mode is constant
// while a pass is parsed, the owed pad-byte flag is set only with owed value
// words, and an odd error address (only a pad byte has one) only in an INT8
// layer.
// ----------------------------------------------------------------------------
module lsn_unpack_chk #(
    parameter integer LA_W = 15
) (
    input wire            clk,
    input wire            rst_n,
    input wire            restart,      // flush or streamed pass start
    input wire            pk_clr,       // the packer clears (restart or error)
    input wire            pm_wr_req,
    input wire            pm_wr_gnt,
    input wire [LA_W-1:0] pm_wr_addr,
    input wire [   127:0] pm_wr_data,
    input wire            push,         // a line enters the write queue
    input wire [LA_W-1:0] wp,
    input wire [LA_W-1:0] tail_line,
    input wire [     7:0] in_grp_done,
    input wire            fmt_ev,
    input wire            ovf_ev,
    input wire            wr_wrap_ev,
    input wire [     2:0] in_sel,
    input wire            in_ready,
    input wire [     9:0] wr_row,
    input wire [     2:0] wr_grp,
    input wire            int8,         // layer_cfg INT8
    input wire            run,          // the parser runs a pass
    input wire [     4:0] owed,         // value words owed by the last segment
    input wire            owed_odd,     // ... the last of them has a pad byte
    input wire [    39:0] fmt_addr
);
  reg            seen_q;  // a line was granted in this pass
  reg [LA_W-1:0] last_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= 1'b0;
    else if (restart) seen_q <= 1'b0;
    else if (pm_wr_req && pm_wr_gnt) seen_q <= 1'b1;
  end
  always @(posedge clk) if (pm_wr_req && pm_wr_gnt) last_q <= pm_wr_addr;

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pm_wr_req && !pm_wr_gnt && !pk_clr) |=>
      (pm_wr_req && $stable(
      pm_wr_addr
  ) && $stable(
      pm_wr_data
  )))
  else $error("unpack: write request dropped or changed before the grant");
  a_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      (pm_wr_req && pm_wr_gnt && seen_q) |-> (pm_wr_addr == last_q + 1'b1))
  else $error("unpack: granted lines not at consecutive addresses");
  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ((wp + 1'b1) != tail_line))
  else $error("unpack: line tail_line-1 written");
  a_gdone :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_grp_done))
  else $error("unpack: in_grp_done not one-hot");
  a_fmt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_ev |=> !fmt_ev)
  else $error("unpack: fmt_ev longer than one cycle");
  a_ovf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_ev |=> !ovf_ev)
  else $error("unpack: ovf_ev longer than one cycle");
  a_wrap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wr_wrap_ev |=> !wr_wrap_ev)
  else $error("unpack: wr_wrap_ev longer than one cycle");
  // The restart cycle and the cycle after it reload the position and the
  // selected group; $past() still sees the previous pass there.
  a_sel_change :
  assert property (@(posedge clk) disable iff (!rst_n) (!restart && !$past(
      restart
  ) && (in_sel != $past(
      in_sel
  ))) |-> $past(
      !in_ready
  ))
  else $error("unpack: in_sel changed after a cycle with in_ready");
  a_pos_mono :
  assert property (@(posedge clk) disable iff (!rst_n) (!restart && !$past(
      restart
  )) |-> ({wr_row, wr_grp} >= $past(
      {wr_row, wr_grp}
  )))
  else $error("unpack: writer position moved back");
  a_int8_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (run && $past(run)) |-> $stable(int8))
  else $error("unpack: layer mode changed during a pass");
  a_owed_odd :
  assert property (@(posedge clk) disable iff (!rst_n) owed_odd |-> (owed != 5'd0) && int8)
  else $error("unpack: pad-byte flag without owed words or outside INT8");
  a_odd_addr :
  assert property (@(posedge clk) disable iff (!rst_n) (fmt_ev && fmt_addr[0]) |-> int8)
  else $error("unpack: odd format error address in an INT16 layer");
  c_owed_odd :
  cover property (@(posedge clk) disable iff (!rst_n) owed_odd);
  c_pad_byte_err :
  cover property (@(posedge clk) disable iff (!rst_n) fmt_ev && fmt_addr[0]);
endmodule

bind lsn_unpack lsn_unpack_chk #(
    .LA_W($clog2(PM_LINES))
) u_lsn_unpack_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (restart),
    .pk_clr     (restart | err_state),
    .pm_wr_req  (pm_wr_req),
    .pm_wr_gnt  (pm_wr_gnt),
    .pm_wr_addr (pm_wr_addr),
    .pm_wr_data (pm_wr_data),
    .push       (u_pack.push),
    .wp         (u_pack.wp_q),
    .tail_line  (tail_line),
    .in_grp_done(in_grp_done),
    .fmt_ev     (fmt_ev),
    .ovf_ev     (ovf_ev),
    .wr_wrap_ev (wr_wrap_ev),
    .in_sel     (in_sel),
    .in_ready   (in_ready),
    .wr_row     (wr_row),
    .wr_grp     (wr_grp),
    .int8       (layer_cfg[LC_INT8]),
    .run        (u_parse.run),
    .owed       (u_parse.owed_q),
    .owed_odd   (u_parse.owed_odd_q),
    .fmt_addr   (fmt_addr)
);
