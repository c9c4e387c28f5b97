// ----------------------------------------------------------------------------
// lsn_idp_fstage: stage F of a row FSM (the decode loop).
//
// Function: the cursors of the FSM's groups and one action per cycle: EMIT
//           (the two lowest eligible bits), LOAD (next segment, skipping the
//           zero segments of W0) or COLUMN END (marker, next column or
//           group). The find state of the active cursor is a register: the
//           action is decided from flops, and the find state of each
//           possible next cursor (after EMIT, LOAD, column end, group switch)
//           is computed in the same cycle and selected by the action. The
//           window (lsn_idp_window) fills from the active lane's FIFO head; a
//           group switch copies the next window (lsn_idp_nxwin) into it.
//           INT8: the value pointer is the byte 2p + h; an EMIT that ends a
//           segment rounds it up to a word (the pad byte of an odd count).
// Latency:  one action per cycle; an EMIT leaves for the channel pipeline in
//           its cycle. After a group switch the lane that was active
//           restarts one cycle later (nx_restart, nx_lw, nx_lb from flops).
// Handshake: co_push only with credit; hd_pop (from flops) only with a free
//           window slot. See the IDP manager page.
// ----------------------------------------------------------------------------
module lsn_idp_fstage #(
    parameter integer NGRP = 8,   // groups (cursors)
    parameter integer NF_W = 15,  // line index within a row
    parameter integer LB_W = 17   // words of a row
) (
    input  wire            clk,
    input  wire            rst_n,
    // control from the row FSM
    input  wire            clr,         // flush or pass start
    input  wire            launch_go,   // a stripe starts: every cursor at word 0
    input  wire            running,     // state RUN
    input  wire            credit,      // a pixel-FIFO entry is free for this cycle
    // layer constants
    input  wire            int8,        // INT8 layer: values are bytes
    input  wire [     2:0] ngrp_m1,
    input  wire [     7:0] n_full,      // CPG
    input  wire [     7:0] n_last,      // CPGL
    input  wire [    12:0] seg_full,    // segments per row, groups 0..NGRP-2
    input  wire [    12:0] seg_last,    // segments per row, last group
    // line FIFO head of the active lane; next window (lsn_idp_nxwin) after
    // this cycle's fill, copied into the window at a switch
    input  wire            hd_valid,
    input  wire [   127:0] hd_data,
    input  wire [     7:0] hd_zero,
    output wire            hd_pop,
    input  wire            an0_valid,
    input  wire            an1_valid,
    input  wire [   127:0] an0_data,
    input  wire [   127:0] an1_data,
    input  wire [     7:0] an0_zero,
    input  wire [     7:0] an1_zero,
    // lane control (from flops, except grp_sw)
    output wire            nx_restart,  // the next lane restarts (cycle after a switch)
    output wire [NF_W-1:0] nx_lw,       // W0 line index of the next group's cursor
    output wire [LB_W-1:0] nx_lb,       // its lower bound on the row length in words
    output wire [LB_W-1:0] lb,          // bound of the active cursor
    output wire [     2:0] grp,         // active group
    output wire [     2:0] grp_nx,      // the group after it (the next lane's)
    output wire            grp_sw,      // a group switch at this edge
    output wire            w0_valid,
    // to the channel pipeline (stage S2)
    output wire            co_push,     // pixels or a marker leave this cycle
    output wire [     1:0] co_pv,
    output wire            co_eoc,
    output wire            co_eor,
    output wire [     3:0] co_b0,
    output wire [     3:0] co_b1,
    output wire [    15:0] co_v0,
    output wire [    15:0] co_v1,
    output wire [     8:0] co_e,
    // status
    output wire            row_end,     // every group has ended the row
    output wire            zero_skip
);

  localparam integer SG_W = 13;
  localparam integer E_W = 9;
  localparam integer LWORDS = 8;
  localparam [E_W-1:0] E_INIT = -9'sd16;
  localparam [E_W-1:0] SIXTEEN = 9'd16;

  generate
    if (NGRP < 1 || NGRP > 8) begin : g_bad_ngrp
      $error("lsn_idp_fstage: NGRP must be 1..8");
    end
    if (NF_W < 4 || LB_W < SG_W) begin : g_bad_w
      $error("lsn_idp_fstage: NF_W must be at least 4 and LB_W at least 13");
    end
  endgenerate

  // ------------------------------------------------------------ state
  reg  [     2:0] g_q;  // active group
  reg  [NGRP-1:0] c_done;
  reg             sw_q;  // a group switch in the last cycle
  // copy of the saved cursor of the group after the active one (the next
  // lane's): line of W0 and bound, set at a launch and at each switch
  reg  [NF_W-1:0] nx_lw_q;
  reg  [LB_W-1:0] nx_lb_q;
  // working cursor of the active group
  reg  [NF_W-1:0] w_lw;
  reg  [     2:0] w_p;
  reg             w_h;  // INT8: the next value is the high byte of word w_p
  reg  [    15:0] w_mask;
  reg  [SG_W-1:0] w_segs;
  reg  [ E_W-1:0] w_e;
  reg  [ E_W-1:0] w_l;
  reg  [LB_W-1:0] w_lb;
  reg  [     4:0] lbp_q;  // popcount of the last segment, not yet in w_lb
  // find state of w_mask & (bits b < w_l)
  reg  [    15:0] f_b0_q;
  reg  [    15:0] f_b1_q;
  reg  [    15:0] f_rest_q;
  reg             f_has0_q;
  reg             f_has1_q;
  reg             f_has3_q;
  // saved cursors
  reg  [NF_W-1:0] c_lw                                                      [0:NGRP-1];
  reg  [     2:0] c_p                                                       [0:NGRP-1];
  reg             c_h                                                       [0:NGRP-1];
  reg  [    15:0] c_mask                                                    [0:NGRP-1];
  reg  [SG_W-1:0] c_segs                                                    [0:NGRP-1];
  reg  [ E_W-1:0] c_e                                                       [0:NGRP-1];
  reg  [ E_W-1:0] c_l                                                       [0:NGRP-1];
  reg  [LB_W-1:0] c_lb                                                      [0:NGRP-1];
  // window {W1, W0} (lsn_idp_window)
  wire [   127:0] w0_q;
  wire [     7:0] z0_q;
  wire            w0v_q;
  wire            w1v_q;

  wire            last_grp;
  wire [     2:0] g_next;
  wire [ E_W-1:0] n_e;
  wire [SG_W-1:0] seg0;

  // last_grp (g_q == ngrp_m1) and g_next (the group after g_q) are flops of
  // u_grpnx, g_nn (the group after g_next, the next lane's after a switch)
  // its logic: the cursor selects do not wait for a compare and an add
  wire [     2:0] g_nn;
  assign n_e  = {1'b0, (last_grp ? n_last : n_full)};
  assign seg0 = (ngrp_m1 == 3'd0) ? seg_last : seg_full;

  // bit b set when b < x (x signed): the bits of a segment in the column
  function [15:0] therm16;
    input [8:0] x;
    integer b;
    begin
      for (b = 0; b < 16; b = b + 1) therm16[b] = ($signed(x) > $signed(b[8:0]));
    end
  endfunction

  function [3:0] enc16;
    input [15:0] oh;
    integer k;
    begin
      enc16 = 4'd0;
      for (k = 0; k < 16; k = k + 1) begin
        if (oh[k]) enc16 = enc16 | k[3:0];
      end
    end
  endfunction

  function [4:0] popcount16;
    input [15:0] w;
    integer k;
    begin
      popcount16 = 5'd0;
      for (k = 0; k < 16; k = k + 1) popcount16 = popcount16 + {4'd0, w[k]};
    end
  endfunction

  // ------------------------------------------------------------ decision
  // From flops only: the find state, the cursor and the window valid bits.
  wire [15:0] t_cur;
  wire [15:0] mask_hi;  // bits of later columns
  wire        mhi;
  wire        segs_zero;
  wire        mask_zero;
  wire        l_le16;
  wire        two_ok;
  wire        take2;
  wire        left0;  // nothing eligible after the EMIT
  wire        emit_cend;
  wire        do_emit;
  wire        do_load;
  wire        do_cend_try;
  wire        grp_done_after;
  reg         others_done;
  wire        all_done_after;
  wire        push_marker;
  wire        do_cend;
  wire        cend;
  wire        sw;

  assign t_cur          = therm16(w_l);
  assign mask_hi        = w_mask & ~t_cur;
  assign mhi            = |mask_hi;
  assign segs_zero      = (w_segs == {SG_W{1'b0}});
  assign mask_zero      = (w_mask == 16'h0000);
  assign l_le16         = ($signed(w_l) <= $signed(SIXTEEN));
  // two values need word p+1 unless they are the two bytes of word p (INT8)
  assign two_ok         = w1v_q | (w_p != 3'd7) | (int8 & ~w_h);
  assign take2          = f_has1_q & two_ok;
  assign left0          = take2 ? ~f_has3_q : ~f_has1_q;
  // once nothing is eligible, the mask left is mask_hi
  assign emit_cend      = left0 & (mhi | l_le16 | segs_zero);
  assign do_emit        = running & f_has0_q & w0v_q & credit;
  assign do_load        = running & ~f_has0_q & mask_zero & ~l_le16 & ~segs_zero & w0v_q;
  assign do_cend_try    = running & ~f_has0_q & (~mask_zero | l_le16 | segs_zero);
  assign grp_done_after = segs_zero & (do_emit ? (left0 & ~mhi) : mask_zero);

  always @(*) begin : p_others_done
    integer g;
    others_done = 1'b1;
    for (g = 0; g < NGRP; g = g + 1) begin
      if (g[2:0] != g_q && g[2:0] <= ngrp_m1 && !c_done[g]) others_done = 1'b0;
    end
  end

  assign all_done_after = others_done & grp_done_after;
  assign push_marker = all_done_after | last_grp;
  assign do_cend = do_cend_try & (~push_marker | credit);
  assign cend = do_cend | (do_emit & emit_cend);
  assign sw = cend & ~all_done_after & (ngrp_m1 != 3'd0);

  // ------------------------------------------------------------ EMIT
  // INT8: the byte pointer 2p + h moves by the pixels sent; an EMIT that
  // leaves the mask empty (nothing eligible left, no bit of a later column:
  // from flops) rounds it up to the next word, past the pad byte of an odd
  // count, so that a LOAD always starts on a word.
  wire [15:0] mask_em;
  wire [ 3:0] p_em;
  wire        h_em;
  wire        seg_end_em;
  wire [ 1:0] bsum;  // h + pixels sent
  wire [ 3:0] adv8;  // words advanced in INT8 mode

  assign mask_em    = w_mask & ~f_b0_q & ~(take2 ? f_b1_q : 16'h0000);
  assign seg_end_em = left0 & ~mhi;
  assign bsum       = {1'b0, w_h} + (take2 ? 2'd2 : 2'd1);
  assign adv8       = {3'd0, bsum[1]} + {3'd0, seg_end_em & bsum[0]};
  assign p_em       = {1'b0, w_p} + (int8 ? adv8 : (take2 ? 4'd2 : 4'd1));
  assign h_em       = int8 & bsum[0] & ~seg_end_em;

  // ------------------------------------------------------------ LOAD
  // Words p .. lim_end-1 of W0 (at most segs of them) are segments; the zero
  // ones are skipped and the first non-zero one becomes the mask.
  wire        segs_ge8;
  wire [ 3:0] p_seg;
  wire [ 3:0] lim_end;
  reg  [ 7:0] ld_win;
  wire [ 7:0] nzc;
  reg  [ 7:0] ld_sel;  // first non-zero segment word (one-hot)
  wire        found;
  reg  [ 2:0] ld_j;
  reg  [15:0] ld_word;
  reg  [15:0] ld_elig;
  wire [ 3:0] p_ld;
  wire [ 3:0] ld_take;

  assign segs_ge8 = |w_segs[SG_W-1:3];
  assign p_seg    = {1'b0, w_p} + {1'b0, w_segs[2:0]};
  assign lim_end  = (segs_ge8 | p_seg[3]) ? 4'd8 : p_seg;

  always @(*) begin : p_ld_win
    integer j;
    for (j = 0; j < LWORDS; j = j + 1) begin
      ld_win[j] = (j[3:0] >= {1'b0, w_p}) & (j[3:0] < lim_end);
    end
  end

  assign nzc   = ld_win & ~z0_q;
  assign found = |nzc;

  // the word at j as the new segment: L' = L - 16 * (j + 1 - p), and its bits
  // in the column are those below L' (precomputed per word from flops)
  always @(*) begin : p_ld_sel
    integer j;
    reg [3:0] k;
    reg [4:0] lh;
    ld_sel  = 8'd0;
    ld_j    = 3'd0;
    ld_word = 16'h0000;
    ld_elig = 16'h0000;
    for (j = 0; j < LWORDS; j = j + 1) begin
      ld_sel[j] = nzc[j] & ~|(nzc & ((8'd1 << j) - 8'd1));
    end
    for (j = 0; j < LWORDS; j = j + 1) begin
      k  = j[3:0] + 4'd1 - {1'b0, w_p};
      lh = w_l[E_W-1:4] - {1'b0, k};
      if (ld_sel[j]) begin
        ld_j    = ld_j | j[2:0];
        ld_word = ld_word | w0_q[16*j+:16];
        ld_elig = ld_elig | (w0_q[16*j+:16] & therm16({lh, w_l[3:0]}));
      end
    end
  end

  assign p_ld    = found ? {1'b0, ld_j} + 4'd1 : lim_end;
  assign ld_take = p_ld - {1'b0, w_p};

  // ------------------------------------------------------------ next find state
  // Candidates, each from flops: after an EMIT (the bits above b0, or above
  // b1), after a LOAD, after a column end (mask_hi in the next column: L + N),
  // and the saved cursor of the next group.
  wire [E_W-1:0] l_cend;
  wire [E_W-1:0] e_cend;
  wire [   15:0] r_b0;
  wire [   15:0] r_b1;
  wire [   15:0] r_rest;
  wire           r_has0;
  wire           r_has1;
  wire           r_has3;
  wire [   15:0] ld_b0;
  wire [   15:0] ld_b1;
  wire [   15:0] ld_rest;
  wire           ld_has0;
  wire           ld_has1;
  wire           ld_has3;
  wire [   15:0] cd_b0;
  wire [   15:0] cd_b1;
  wire [   15:0] cd_rest;
  wire           cd_has0;
  wire           cd_has1;
  wire           cd_has3;
  wire [   15:0] sw_b0;
  wire [   15:0] sw_b1;
  wire [   15:0] sw_rest;
  wire           sw_has0;
  wire           sw_has1;
  wire           sw_has3;
  wire           unused_r_has0;  // equals f_has3_q

  assign l_cend = w_l + n_e;
  assign e_cend = w_e - n_e;

  lsn_idp_find2 u_find_em (
      .elig (f_rest_q),
      .b0_oh(r_b0),
      .b1_oh(r_b1),
      .rest (r_rest),
      .has0 (unused_r_has0),
      .has1 (r_has1),
      .has3 (r_has3)
  );

  lsn_idp_find2 u_find_ld (
      .elig (ld_elig),
      .b0_oh(ld_b0),
      .b1_oh(ld_b1),
      .rest (ld_rest),
      .has0 (ld_has0),
      .has1 (ld_has1),
      .has3 (ld_has3)
  );

  lsn_idp_find2 u_find_cd (
      .elig (mask_hi & therm16(l_cend)),
      .b0_oh(cd_b0),
      .b1_oh(cd_b1),
      .rest (cd_rest),
      .has0 (cd_has0),
      .has1 (cd_has1),
      .has3 (cd_has3)
  );

  lsn_idp_find2 u_find_sw (
      .elig (c_mask[g_next] & therm16(c_l[g_next])),
      .b0_oh(sw_b0),
      .b1_oh(sw_b1),
      .rest (sw_rest),
      .has0 (sw_has0),
      .has1 (sw_has1),
      .has3 (sw_has3)
  );

  assign r_has0 = f_has3_q;

  always @(posedge clk) begin : p_find_state
    if (launch_go) begin
      f_b0_q   <= 16'h0000;
      f_b1_q   <= 16'h0000;
      f_rest_q <= 16'h0000;
      f_has0_q <= 1'b0;
      f_has1_q <= 1'b0;
      f_has3_q <= 1'b0;
    end else if (sw) begin
      f_b0_q   <= sw_b0;
      f_b1_q   <= sw_b1;
      f_rest_q <= sw_rest;
      f_has0_q <= sw_has0;
      f_has1_q <= sw_has1;
      f_has3_q <= sw_has3;
    end else if (cend) begin
      f_b0_q   <= cd_b0;
      f_b1_q   <= cd_b1;
      f_rest_q <= cd_rest;
      f_has0_q <= cd_has0;
      f_has1_q <= cd_has1;
      f_has3_q <= cd_has3;
    end else if (do_emit && take2) begin
      f_b0_q   <= r_b0;
      f_b1_q   <= r_b1;
      f_rest_q <= r_rest;
      f_has0_q <= r_has0;
      f_has1_q <= r_has1;
      f_has3_q <= r_has3;
    end else if (do_emit) begin
      // one pixel left: b1 becomes the lowest bit
      f_b0_q   <= f_b1_q;
      f_b1_q   <= r_b0;
      f_rest_q <= r_b1 | r_rest;
      f_has0_q <= f_has1_q;
      f_has1_q <= f_has3_q;
      f_has3_q <= r_has1;
    end else if (do_load) begin
      f_b0_q   <= ld_b0;
      f_b1_q   <= ld_b1;
      f_rest_q <= ld_rest;
      f_has0_q <= ld_has0;
      f_has1_q <= ld_has1;
      f_has3_q <= ld_has3;
    end
  end

  // ------------------------------------------------------------ next cursor
  reg  [     3:0] p_new;
  reg             h_d;
  reg  [    15:0] mask_d;
  reg  [SG_W-1:0] segs_d;
  reg  [ E_W-1:0] e_d;
  reg  [ E_W-1:0] l_d;
  reg  [     4:0] lbp_d;
  wire [LB_W-1:0] lb_d;
  wire [     2:0] p_d;
  wire [NF_W-1:0] lw_d;
  wire            shift;
  wire [ E_W-1:0] skip16;

  assign skip16 = {1'b0, ld_take, 4'b0000};

  always @(*) begin : p_next_cursor
    p_new  = {1'b0, w_p};
    h_d    = w_h;
    mask_d = w_mask;
    segs_d = w_segs;
    e_d    = w_e;
    l_d    = w_l;
    lbp_d  = 5'd0;
    if (do_emit) begin
      p_new  = p_em;
      h_d    = h_em;
      mask_d = mask_em;
    end
    if (do_load) begin
      p_new  = p_ld;
      h_d    = 1'b0;
      mask_d = ld_word;
      segs_d = w_segs - {{(SG_W - 4) {1'b0}}, ld_take};
      e_d    = w_e + skip16;
      l_d    = w_l - skip16;
      lbp_d  = popcount16(ld_word);
    end
    if (cend) begin
      mask_d = mask_hi;
      e_d    = e_cend;
      l_d    = l_cend;
    end
  end

  assign shift = p_new[3];
  assign p_d   = p_new[2:0];
  assign lw_d  = w_lw + {{(NF_W - 1) {1'b0}}, shift};
  // LB grows by the list length of the segment loaded last: pc (INT16) or
  // ceil(pc/2) = (pc >> 1) + pc[0] (INT8), pc[0] as the carry of the add
  wire [4:0] lbp_v = int8 ? {1'b0, lbp_q[4:1]} : lbp_q;
  assign lb_d = w_lb + {{(LB_W - 5) {1'b0}}, lbp_v} + {{(LB_W - 1) {1'b0}}, int8 & lbp_q[0]};

  // ------------------------------------------------------------ groups
  lsn_idp_grpnx u_grpnx (
      .clk    (clk),
      .rst_n  (rst_n),
      .init   (clr | launch_go),
      .sw     (sw),
      .g_q    (g_q),
      .ngrp_m1(ngrp_m1),
      .last   (last_grp),
      .nx     (g_next),
      .nn     (g_nn)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_q    <= 3'd0;
      c_done <= {NGRP{1'b0}};
      lbp_q  <= 5'd0;
      sw_q   <= 1'b0;
    end else if (clr || launch_go) begin
      g_q    <= 3'd0;
      c_done <= {NGRP{1'b0}};
      lbp_q  <= 5'd0;
      sw_q   <= 1'b0;
    end else begin
      sw_q <= sw;
      if (sw) begin
        g_q         <= g_next;
        c_done[g_q] <= grp_done_after;
        lbp_q       <= 5'd0;
      end else begin
        lbp_q <= lbp_d;
      end
    end
  end

  // cursor registers (datapath: no reset; launch initialises them). A switch
  // saves the cursor as it is after the column end (no LOAD in that cycle).
  always @(posedge clk) begin : p_cursor
    integer g;
    if (launch_go) begin
      w_lw   <= {NF_W{1'b0}};
      w_p    <= 3'd0;
      w_h    <= 1'b0;
      w_mask <= 16'h0000;
      w_segs <= seg0;
      w_e    <= E_INIT;
      w_l    <= {1'b0, ((ngrp_m1 == 3'd0) ? n_last : n_full)} + SIXTEEN;
      w_lb   <= {{(LB_W - SG_W) {1'b0}}, seg0};
      for (g = 0; g < NGRP; g = g + 1) begin
        c_lw[g]   <= {NF_W{1'b0}};
        c_p[g]    <= 3'd0;
        c_h[g]    <= 1'b0;
        c_mask[g] <= 16'h0000;
        c_segs[g] <= (g[2:0] == ngrp_m1) ? seg_last : seg_full;
        c_e[g]    <= E_INIT;
        c_l[g]    <= {1'b0, ((g[2:0] == ngrp_m1) ? n_last : n_full)} + SIXTEEN;
        c_lb[g]   <= {{(LB_W - SG_W) {1'b0}}, ((g[2:0] == ngrp_m1) ? seg_last : seg_full)};
      end
    end else if (sw) begin
      c_lw[g_q]   <= lw_d;
      c_p[g_q]    <= p_d;
      c_h[g_q]    <= h_d;
      c_mask[g_q] <= mask_hi;
      c_segs[g_q] <= w_segs;
      c_e[g_q]    <= e_cend;
      c_l[g_q]    <= l_cend;
      c_lb[g_q]   <= lb_d;
      w_lw        <= c_lw[g_next];
      w_p         <= c_p[g_next];
      w_h         <= c_h[g_next];
      w_mask      <= c_mask[g_next];
      w_segs      <= c_segs[g_next];
      w_e         <= c_e[g_next];
      w_l         <= c_l[g_next];
      w_lb        <= c_lb[g_next];
    end else if (running) begin
      w_lw   <= lw_d;
      w_p    <= p_d;
      w_h    <= h_d;
      w_mask <= mask_d;
      w_segs <= segs_d;
      w_e    <= e_d;
      w_l    <= l_d;
      w_lb   <= lb_d;
    end
  end

  // next lane's cursor copy: with two groups the group after the new one is
  // the one that the switch saves (lw_d, lb_d), else a saved cursor
  always @(posedge clk) begin
    if (launch_go) begin
      nx_lw_q <= {NF_W{1'b0}};
      nx_lb_q <= {{(LB_W - SG_W) {1'b0}}, ((ngrp_m1 == 3'd1) ? seg_last : seg_full)};
    end else if (sw) begin
      nx_lw_q <= (g_nn == g_q) ? lw_d : c_lw[g_nn];
      nx_lb_q <= (g_nn == g_q) ? lb_d : c_lb[g_nn];
    end
  end

  // ------------------------------------------------------------ window
  lsn_idp_window u_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .launch_go(launch_go),
      .sw       (sw),
      .shift    (shift),
      .int8     (int8),
      .p        (w_p),
      .h        (w_h),
      .hd_valid (hd_valid),
      .hd_data  (hd_data),
      .hd_zero  (hd_zero),
      .hd_pop   (hd_pop),
      .an0_valid(an0_valid),
      .an1_valid(an1_valid),
      .an0_data (an0_data),
      .an1_data (an1_data),
      .an0_zero (an0_zero),
      .an1_zero (an1_zero),
      .w0_valid (w0v_q),
      .w1_valid (w1v_q),
      .w0       (w0_q),
      .z0       (z0_q),
      .v0       (co_v0),
      .v1       (co_v1)
  );
  // ------------------------------------------------------------ outputs
  assign nx_restart = sw_q;
  assign nx_lw = nx_lw_q;
  assign nx_lb = nx_lb_q;
  assign lb = w_lb;
  assign grp = g_q;
  assign grp_nx = g_next;
  assign grp_sw = sw;
  assign w0_valid = w0v_q;

  assign co_push = do_emit | (do_cend & push_marker);
  assign co_pv = do_emit ? {take2, 1'b1} : 2'b00;
  assign co_eoc = cend & ~all_done_after & last_grp;
  assign co_eor = cend & all_done_after;
  assign co_b0 = enc16(f_b0_q);
  assign co_b1 = enc16(f_b1_q);
  assign co_e = w_e;

  assign row_end = cend & all_done_after;
  assign zero_skip = do_load & z0_q[w_p];

endmodule
