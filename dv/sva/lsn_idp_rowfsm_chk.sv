// lsn_idp_rowfsm_chk: bound checker of lsn_idp_rowfsm.
// Credits: the pixel FIFO (counted here: entries sent and not returned)
// and the line FIFO of each fetch lane are never written when full (the FSM
// and the lanes issue only against free entries); at most one action (EMIT, LOAD, column end) per cycle; a switch
// only with groups > 1. Stage F (IDP manager page, row FSM pipeline): while
// the FSM runs, its registered find state equals the two lowest eligible
// bits of the active cursor (mask and bits below L), recomputed here; the
// lane that was active restarts in the cycle after each group switch, and
// no lane's FIFO head is taken in its restart.
// Row-length bounds: the checker parses every kept pixel-memory answer of
// each cursor with the stream format (the row of group g has SEGF or SEGL
// segments, each followed by its non-zero values) and keeps, per group, the
// row length in words proven by the lines received so far; once all segments
// are parsed it is the true row length. The answers of a lane belong to the
// group of its last restart. Asserted per lane: the look-ahead bound, while
// valid, never exceeds it; no line i of the row is requested unless 8i is
// below it (the fetch never passes the row); the answers of a lane skip no
// line of the row; groups take turns in order within a column. A stripe launch
// starts every cursor at word 0; after an uncorrectable answer the rest of
// that row is unknown and its checks stop until the next launch.
// INT8 (IDP manager page, INT8 values): a segment's list is ceil(k/2) words
// in the parse above; the byte half h of the cursor is zero in INT16 layers
// and at every LOAD; every value of an INT8 EMIT is sign-extended from its
// low byte; the layer mode does not change while the FSM runs.
module lsn_idp_rowfsm_chk #(
    parameter int NGRP = 8,
    parameter int NF_W = 15,
    parameter int LB_W = 17
) (
    input logic            clk,
    input logic            rst_n,
    input logic            px_wr,
    input logic            px_wr_ready,
    input logic [     1:0] line_wr,
    input logic [     1:0] line_wr_ready,
    input logic            do_emit,
    input logic            do_load,
    input logic            do_cend,
    input logic            sw,
    input logic [     2:0] ngrp_m1,
    // INT8 values
    input logic            int8,
    input logic            w_h,            // cursor byte half
    input logic [     1:0] co_pv,          // pixels of the EMIT
    input logic [    15:0] co_v0,
    input logic [    15:0] co_v1,
    // stage F find state
    input logic            running,
    input logic [    15:0] w_mask,
    input logic [     8:0] w_l,
    input logic [    15:0] f_b0,
    input logic [    15:0] f_b1,
    input logic [    15:0] f_rest,
    input logic            f_has0,
    input logic            f_has1,
    input logic            f_has3,
    input logic [     1:0] hd_pop,         // per lane: its FIFO head is taken
    // row-length bounds
    input logic              clr,
    input logic              launch_go,    // a stripe starts: every cursor at line 0
    input logic [       1:0] restart,      // lane restart (launch, or after a switch)
    input logic              nx_restart,   // the next lane restarts (cycle after a switch)
    input logic [       2:0] g_q,          // active group
    input logic [       5:0] lane_grp,     // group of each lane
    input logic [2*NF_W-1:0] nf_init,      // first line a restarted lane fetches
    input logic [      12:0] seg_full,     // SEGF
    input logic [      12:0] seg_last,     // SEGL
    input logic [       1:0] ans_ok,       // kept answer of a lane, no uncorrectable error
    input logic [       1:0] ans_ue,       // kept answer with an uncorrectable error
    input logic [     127:0] ans_data,
    input logic [       1:0] la_valid,     // a lane's look-ahead bound belongs to its row
    input logic [2*LB_W-1:0] la_bound,     // look-ahead bound in words
    input logic [       1:0] fetch_issue,  // a lane's line request is taken
    input logic [2*NF_W-1:0] fetch_line    // its line index within the row
);

  a_px_credit :
  assert property (@(posedge clk) disable iff (!rst_n) px_wr |-> px_wr_ready)
  else $error("lsn_idp_rowfsm: pixel FIFO written while full");

  a_line_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (line_wr & ~line_wr_ready) == 2'b00)
  else $error("lsn_idp_rowfsm: line FIFO written while full");

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({do_emit, do_load, do_cend}))
  else $error("lsn_idp_rowfsm: more than one action in a cycle");

  a_switch_groups :
  assert property (@(posedge clk) disable iff (!rst_n) sw |-> ngrp_m1 != 3'd0)
  else $error("lsn_idp_rowfsm: group switch with one group");

  a_restart_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n) sw && !clr |=> nx_restart || clr)
  else $error("lsn_idp_rowfsm: no lane restart in the cycle after a group switch");

  a_no_pop_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) (hd_pop & (restart | {2{clr}})) == 2'b00)
  else $error("lsn_idp_rowfsm: FIFO head of a lane taken in its restart");

  // ------------------------------------------------------------ INT8 values
  a_h_int16 :
  assert property (@(posedge clk) disable iff (!rst_n) running && !int8 |-> !w_h)
  else $error("lsn_idp_rowfsm: byte half set in an INT16 layer");

  a_h_load :
  assert property (@(posedge clk) disable iff (!rst_n) do_load |-> !w_h)
  else $error("lsn_idp_rowfsm: LOAD with the value pointer inside a word");

  a_int8_sext :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_emit && int8 |-> (co_v0[15:8] == {8{co_v0[7]}}) &&
                          (!co_pv[1] || (co_v1[15:8] == {8{co_v1[7]}})))
  else $error("lsn_idp_rowfsm: INT8 value not sign-extended (%h %h)", co_v0, co_v1);

  a_int8_stable :
  assert property (@(posedge clk) disable iff (!rst_n) running && $past(running) |-> $stable(int8))
  else $error("lsn_idp_rowfsm: layer mode changed while the FSM runs");

  c_int8_half_emit :
  cover property (@(posedge clk) disable iff (!rst_n) do_emit && int8 && w_h && co_pv[1]);

  // ------------------------------------------------------------ find state
  // Independent of lsn_idp_find2: lowest set bits by two's-complement.
  logic [15:0] elig;
  logic [15:0] e_b0;
  logic [15:0] e_r0;
  logic [15:0] e_b1;
  logic [15:0] e_rest;

  always_comb begin
    for (int b = 0; b < 16; b++) elig[b] = w_mask[b] && ($signed(w_l) > b);
    e_b0   = elig & (~elig + 16'd1);
    e_r0   = elig & ~e_b0;
    e_b1   = e_r0 & (~e_r0 + 16'd1);
    e_rest = e_r0 & ~e_b1;
  end

  a_find_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> f_b0 == e_b0 && f_b1 == e_b1 && f_rest == e_rest &&
                  f_has0 == (elig != 0) && f_has1 == (e_r0 != 0) && f_has3 == (e_rest != 0))
  else
    $error(
        "lsn_idp_rowfsm: find state b0 %h b1 %h rest %h, cursor gives %h %h %h (mask %h L %h)",
        f_b0,
        f_b1,
        f_rest,
        e_b0,
        e_b1,
        e_rest,
        w_mask,
        w_l
    );

  // ------------------------------------------------------------ row lengths
  // Per group: pos = word of the next segment not yet parsed, left = segments
  // not yet parsed, len = segments + values of the parsed segments (words).
  // Per lane: cg = group of its answers (last restart), arr = line index of
  // its next kept answer. One answer per cycle (one read port).
  int unsigned pos[NGRP];
  int unsigned left[NGRP];
  int unsigned len[NGRP];
  bit lost[NGRP];  // an uncorrectable answer: the rest is unknown
  bit on;  // a stripe was launched since the last clr
  int unsigned ecg;  // expected active group
  int unsigned cg[2];
  int unsigned arr[2];

  function automatic int unsigned segs_of(int unsigned g);
    return (g == int'(ngrp_m1)) ? int'(seg_last) : int'(seg_full);
  endfunction

  // groups of a column in order, then group 0 of the next column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecg <= 0;
    end else if (launch_go) begin
      ecg <= 0;
    end else if (sw) begin
      ecg <= (ecg == int'(ngrp_m1)) ? 0 : ecg + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on <= 1'b0;
      for (int l = 0; l < 2; l++) begin
        cg[l]  <= l;
        arr[l] <= 0;
      end
      for (int g = 0; g < NGRP; g++) lost[g] <= 1'b0;
    end else if (clr) begin
      on <= 1'b0;
    end else if (launch_go) begin
      on <= 1'b1;
      for (int l = 0; l < 2; l++) begin
        cg[l]  <= l;
        arr[l] <= 0;
      end
      for (int g = 0; g < NGRP; g++) begin
        pos[g]  <= 0;
        left[g] <= segs_of(g);
        len[g]  <= segs_of(g);
        lost[g] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (restart[l]) begin
          // the lane's group is set since the switch of the cycle before
          cg[l]  <= int'(lane_grp[3*l+:3]);
          arr[l] <= int'(nf_init[NF_W*l+:NF_W]);
        end else if (on && (ans_ok[l] || ans_ue[l])) begin
          int unsigned c0;
          c0 = cg[l];
          arr[l] <= arr[l] + 1;
          if (ans_ue[l]) lost[c0] <= 1'b1;
          else if (!lost[c0] && left[c0] != 0 && (pos[c0] >> 3) == arr[l]) begin
            int unsigned p, n, c, k0;
            p = pos[c0];
            k0 = left[c0];
            n = len[c0];
            // every segment that starts in this line (at most 8)
            for (int k = 0; k < 8; k++) begin
              if (k0 != 0 && (p >> 3) == arr[l]) begin
                c  = $countones(ans_data[16*(p&7)+:16]);
                if (int8) c = (c + 1) / 2;  // two values per word
                n  = n + c;
                p  = p + 1 + c;
                k0 = k0 - 1;
              end
            end
            pos[c0]  <= p;
            left[c0] <= k0;
            len[c0]  <= n;
          end
        end
      end
    end
  end

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) on |-> int'(g_q) == ecg)
  else $error("lsn_idp_rowfsm: active group %0d, expected %0d", g_q, ecg);

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ans_ok | ans_ue))
  else $error("lsn_idp_rowfsm: answers of both lanes in one cycle");

  // per lane; a request in a restart cycle is already for the new group
  for (genvar l = 0; l < 2; l++) begin : g_lane_chk
    int unsigned ig;
    logic        known;
    logic        iknown;
    int unsigned cur_len;
    int unsigned cur_left;
    int unsigned cur_line;  // line of the next segment not yet parsed
    int unsigned ilen;
    int unsigned ileft;
    int unsigned fline;
    int unsigned lbound;
    assign ig       = (restart[l] && !launch_go) ? int'(lane_grp[3*l+:3]) : cg[l];
    assign known    = on && !lost[cg[l]];
    assign iknown   = on && !lost[ig];
    assign cur_len  = len[cg[l]];
    assign cur_left = left[cg[l]];
    assign cur_line = pos[cg[l]] >> 3;
    assign ilen     = len[ig];
    assign ileft    = left[ig];
    assign fline    = int'(fetch_line[NF_W*l+:NF_W]);
    assign lbound   = int'(la_bound[LB_W*l+:LB_W]);

    a_la_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        known && la_valid[l] |-> lbound <= cur_len)
    else
      $error(
          "lsn_idp_rowfsm: lane %0d look-ahead bound %0d words, row length %0s %0d (group %0d)",
          l,
          lbound,
          (cur_left == 0) ? "is" : "proven so far",
          cur_len,
          cg[l]
      );

    a_fetch_in_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        iknown && fetch_issue[l] |-> 8 * fline < ilen)
    else
      $error(
          "lsn_idp_rowfsm: lane %0d line %0d requested, row length %0s %0d words (group %0d)",
          l,
          fline,
          (ileft == 0) ? "is" : "proven so far",
          ilen,
          ig
      );

    a_answer_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        known && ans_ok[l] && cur_left != 0 |-> arr[l] <= cur_line)
    else
      $error("lsn_idp_rowfsm: lane %0d answer of line %0d, line %0d of the row never came", l,
             arr[l], cur_line);
  end

endmodule

bind lsn_idp_rowfsm lsn_idp_rowfsm_chk #(
    .NGRP(NGRP),
    .NF_W(NF_W),
    .LB_W(LB_W)
) u_lsn_idp_rowfsm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .px_wr        (co_out_valid),
    .px_wr_ready  (ent_count < PXD[$clog2(PXD):0]),
    .line_wr      ({g_lane[1].u_fetch.fifo_wr, g_lane[0].u_fetch.fifo_wr}),
    .line_wr_ready({g_lane[1].u_fetch.unused_fifo_wr_ready,
                    g_lane[0].u_fetch.unused_fifo_wr_ready}),
    .do_emit      (u_fstage.do_emit),
    .do_load      (u_fstage.do_load),
    .do_cend      (u_fstage.do_cend),
    .sw           (u_fstage.sw),
    .ngrp_m1      (ngrp_m1),
    .int8         (int8),
    .w_h          (u_fstage.w_h),
    .co_pv        (fs_pv),
    .co_v0        (fs_v0),
    .co_v1        (fs_v1),
    .running      (running),
    .w_mask       (u_fstage.w_mask),
    .w_l          (u_fstage.w_l),
    .f_b0         (u_fstage.f_b0_q),
    .f_b1         (u_fstage.f_b1_q),
    .f_rest       (u_fstage.f_rest_q),
    .f_has0       (u_fstage.f_has0_q),
    .f_has1       (u_fstage.f_has1_q),
    .f_has3       (u_fstage.f_has3_q),
    .hd_pop       (ln_hd_pop),
    .clr          (clr),
    .launch_go    (launch_go),
    .restart      (ln_restart),
    .nx_restart   (nx_restart),
    .g_q          (grp),
    .lane_grp     (ln_grp),
    .nf_init      ({g_lane[1].nf_init, g_lane[0].nf_init}),
    .seg_full     (seg_full),
    .seg_last     (seg_last),
    .ans_ok       ({g_lane[1].u_fetch.fifo_wr, g_lane[0].u_fetch.fifo_wr}),
    .ans_ue       (ln_ue),
    .ans_data     (pm_rd_data),
    .la_valid     ({g_lane[1].u_fetch.la_lbv_q, g_lane[0].u_fetch.la_lbv_q}),
    .la_bound     ({g_lane[1].u_fetch.la_lb_q, g_lane[0].u_fetch.la_lb_q}),
    .fetch_issue  (ln_take),
    .fetch_line   ({g_lane[1].u_fetch.nf_cur, g_lane[0].u_fetch.nf_cur})
);
