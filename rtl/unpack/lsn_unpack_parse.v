// ----------------------------------------------------------------------------
// lsn_unpack_parse: beat register, segment parse, group switching, checks.
//
// Function: S1 holds one beat of group in_sel (from the read DMA or from the
//           group's holding register) with its next-segment positions. S2
//           (combinational on S1 and the loop state) finds the row end with
//           lsn_unpack_chain and one select on the start offset, and emits
//           one chunk (S1 words o..e-1 of one (row, group) pair) per cycle
//           into the c_* register. At a row end with several groups the rest
//           of the beat goes to the group's holding register and S1 takes
//           the next group's holding register (same cycle) or head beat.
// Handshake: in_valid/in_ready with in_sel (a register, a kept copy of grp_q);
//           everything moves only with adv (from lsn_unpack_pack).
// Errors:   set padding bit, INT8 non-zero pad byte, beat with in_end used
//           up before H rows, zero IN_STR (empty regions: at the first beat
//           needed, address IN_BASE): fmt_ev two cycles after the cycle that
//           finds it (the lowest faulty byte address), then state ERR.
// INT8:     a segment's list is ceil(k/2) words (lsn_unpack_nx); the pad
//           byte of an odd count is checked in the beat that holds it.
// ----------------------------------------------------------------------------
module lsn_unpack_parse #(
    parameter integer BW  = 8,    // words per beat
    parameter integer LCW = 409,  // LC_W of lsn_defs.vh
    parameter integer PCW = 140   // PC_W of lsn_defs.vh
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // control
    input  wire                    flush,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [         LCW-1:0] layer_cfg,
    input  wire [         PCW-1:0] pass_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                    pass_start,
    input  wire                    ovf_stop,     // overflow found by the packer
    // read DMA group streams
    output wire [             2:0] in_sel,
    input  wire                    in_valid,
    output wire                    in_ready,
    input  wire [       BW*16-1:0] in_data,
    input  wire                    in_end,
    output wire [             7:0] in_grp_done,
    // chunk to the packer
    input  wire                    adv,          // the pipeline advances
    output wire                    c_valid,
    output wire [       BW*16-1:0] c_words,      // the S1 beat
    output wire [  $clog2(BW)-1:0] c_off,        // first word of the chunk
    output wire [$clog2(BW+1)-1:0] c_end,        // word after the chunk (<= BW)
    output wire                    c_first,      // first chunk of its pair
    output wire                    c_last,       // the row ends with this chunk
    output wire [             9:0] c_row,
    output wire [             2:0] c_grp,
    output wire [            39:0] c_addr,       // byte address of the beat
    // status
    output wire                    run,          // parsing a pass
    output wire                    err_state,    // stopped by an error
    output wire                    fmt_ev,
    output wire [            39:0] fmt_addr
);
  `include "lsn_defs.vh"

  localparam integer PW = $clog2(BW);  // word position in a beat
  localparam integer EW = $clog2(BW + 1);  // chunk end 0..BW
  localparam integer NX_W = 5;
  localparam integer SG_W = LSN_SEGS_W;  // segments per row
  localparam integer NG = LSN_MAX_GROUPS;
  localparam integer BB = BW * 2;  // bytes per beat
  localparam [39:0] BB40 = {8'd0, BB[31:0]};
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;
  localparam [1:0] ST_ERR = 2'd3;

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_unpack_parse: LCW/PCW differ from LC_W/PC_W");
    end
    if (BW != 4 && BW != 8) begin : g_bad_bw
      $error("lsn_unpack_parse: BW must be 4 or 8");
    end
  endgenerate

  // ---------------------------------------------------------------- layer fields
  wire [        9:0] h_m1 = layer_cfg[LC_H_M1+:LC_H_M1_W];
  // only the low 4 bits of W-1 and of the channel counts set the padding
  wire [        3:0] w_m1 = layer_cfg[LC_W_M1+:4];
  wire [        3:0] cpg_m1 = layer_cfg[LC_CPG_M1+:4];
  wire [        3:0] cpgl_m1 = layer_cfg[LC_CPGL_M1+:4];
  wire [        2:0] ngrp_m1 = layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W];
  wire [   SG_W-1:0] segf = layer_cfg[LC_SEGF+:LC_SEGF_W];
  wire [   SG_W-1:0] segl = layer_cfg[LC_SEGL+:LC_SEGL_W];
  wire [       39:0] in_base = layer_cfg[LC_IN_BASE+:LC_IN_BASE_W];
  wire [       31:0] in_str = layer_cfg[LC_IN_STR+:LC_IN_STR_W];
  wire               int8 = layer_cfg[LC_INT8];
  wire               start = pass_start & ~pass_cfg[PC_RESID];
  wire               single = (ngrp_m1 == 3'd0);

  // ---------------------------------------------------------------- state
  reg  [        1:0] st_q;
  reg                r1_v_q;  // S1 holds a beat
  reg  [  BW*16-1:0] r1_w_q;
  reg  [BW*NX_W-1:0] r1_nx_q;
  reg  [  BW*BW-1:0] r1_nxoh_q;
  reg  [     BW-1:0] r1_odd_q;  // INT8: the list of word j ends in a pad byte
  reg  [     BW-1:0] r1_pbad_q;  // INT8: ... and that pad byte, in the beat, is not zero
  reg                r1_end_q;  // the beat is the last of the group's stride
  reg  [       39:0] r1_addr_q;
  reg  [     PW-1:0] o_q;  // first unused word of S1
  reg  [   NX_W-1:0] owed_q;  // values still owed by the last segment
  reg                owed_odd_q;  // INT8: their last word has a pad byte
  reg  [   SG_W-1:0] segs_q;  // segments of the row not yet seen
  reg  [        9:0] row_q;
  reg  [        2:0] grp_q;  // group parsed = in_sel
  reg  [        2:0] sel_q;  // in_sel: a copy of grp_q
  reg                fresh_q;  // next chunk is the first of its pair
  reg  [       15:0] padf_q;  // padding mask of a full group's last segment
  reg  [       15:0] padl_q;  // and of the last group's
  reg                zstr_q;  // IN_STR is zero: every group region is empty
  // holding registers, one per group
  reg  [     NG-1:0] hv_q;
  reg  [  BW*16-1:0] hw_q                                                                [0:NG-1];
  reg  [     PW-1:0] hoff_q                                                              [0:NG-1];
  reg  [     NG-1:0] hend_q;
  reg  [       39:0] haddr_q                                                             [0:NG-1];
  // next beat address of each group, and the base of the next new group
  reg  [       39:0] nba_q                                                               [0:NG-1];
  reg  [       39:0] nbase_q;
  // chunk register (S2)
  reg                c_v_q;
  reg  [  BW*16-1:0] c_w_q;
  reg  [     PW-1:0] c_off_q;
  reg  [     EW-1:0] c_end_q;
  reg                c_first_q;
  reg                c_last_q;
  reg  [        9:0] c_row_q;
  reg  [        2:0] c_grp_q;
  reg  [       39:0] c_addr_q;
  // error pipeline and group-done pulses
  reg                err_v_q;
  reg  [       39:0] err_base_q;
  reg                err_zs_q;  // read past an empty region (address err_base_q)
  reg                err_cpad_q;  // pad byte of an owed list (word owed-1)
  reg  [     PW-1:0] err_owed_q;
  reg  [     BW-1:0] err_pbv_q;  // chunk segments with a bad pad byte (k order)
  reg  [BW*NX_W-1:0] err_nxe_q;  // their list ends
  reg                err_pbit_q;  // padding bit of the row's last segment
  reg  [     PW-1:0] err_phit_q;
  reg                fmt_ev_q;
  reg  [       39:0] fmt_addr_q;
  reg  [        7:0] gdone_q;

  // ---------------------------------------------------------------- S1 candidates
  // The two possible new S1 beats are prepared in parallel: the head beat of
  // the read DMA (group grp_q) and the holding register of the next group.
  wire [        2:0] gnx = (grp_q == ngrp_m1) ? 3'd0 : grp_q + 3'd1;
  wire [  BW*16-1:0] hold_w = hw_q[gnx];
  wire [BW*NX_W-1:0] a_nx;
  wire [  BW*BW-1:0] a_nxoh;
  wire [     BW-1:0] a_odd;
  wire [     BW-1:0] a_pbad;
  wire [BW*NX_W-1:0] b_nx;
  wire [  BW*BW-1:0] b_nxoh;
  wire [     BW-1:0] b_odd;
  wire [     BW-1:0] b_pbad;

  lsn_unpack_nx #(
      .BW(BW)
  ) u_nx_in (
      .int8 (int8),
      .words(in_data),
      .nx   (a_nx),
      .nxoh (a_nxoh),
      .odd  (a_odd),
      .pbad (a_pbad)
  );

  lsn_unpack_nx #(
      .BW(BW)
  ) u_nx_hold (
      .int8 (int8),
      .words(hold_w),
      .nx   (b_nx),
      .nxoh (b_nxoh),
      .odd  (b_odd),
      .pbad (b_pbad)
  );

  // ---------------------------------------------------------------- S2: chains
  reg     [BW-1:0] padbad;
  reg     [BW-1:0] hbnz;  // high byte of word j not zero
  wire    [  15:0] padm = (grp_q == ngrp_m1) ? padl_q : padf_q;
  integer          j;

  always @(*) begin
    for (j = 0; j < BW; j = j + 1) begin
      padbad[j] = |(r1_w_q[16*j+:16] & padm);
      hbnz[j]   = |r1_w_q[16*j+8+:8];
    end
  end

  wire [     BW*BW-1:0] ch_vld;
  wire [BW*BW*NX_W-1:0] ch_nxe;
  wire [  BW*BW*PW-1:0] ch_pos;
  wire [     BW*BW-1:0] ch_pb;
  wire [     BW*BW-1:0] ch_nseg;
  wire [   BW*NX_W-1:0] ch_owed;
  wire [     BW*BW-1:0] ch_od;
  wire [     BW*BW-1:0] ch_pbk;
  wire [     BW*BW-1:0] ch_pbp;
  wire [        BW-1:0] ch_odl;

  lsn_unpack_chain #(
      .BW(BW),
      .PW(PW)
  ) u_chain (
      .nxoh   (r1_nxoh_q),
      .nx     (r1_nx_q),
      .padbad (padbad),
      .odd    (r1_odd_q),
      .pbyte  (r1_pbad_q),
      .vld    (ch_vld),
      .nxe    (ch_nxe),
      .pos    (ch_pos),
      .pb     (ch_pb),
      .od     (ch_od),
      .pbk    (ch_pbk),
      .pbp    (ch_pbp),
      .nseg_oh(ch_nseg),
      .owed   (ch_owed),
      .odl    (ch_odl)
  );

  // ---------------------------------------------------------------- S2: select
  // After a row end owed is 0, so the start offset is o | owed (one of them
  // is zero); every select below is an AND-OR over one-hot registered terms.
  wire                  all_vals = (owed_q >= BW[NX_W-1:0]);
  wire    [     PW-1:0] s_pos = o_q | owed_q[PW-1:0];
  wire                  lk_zero = (segs_q == {SG_W{1'b0}});
  reg     [     BW-1:0] lkoh;  // segs_q == k+1
  reg     [SG_W*BW-1:0] sl_minus;  // segs_q - (k+1)
  reg                   hit;  // the row's last segment starts in this beat
  reg     [   NX_W-1:0] e_hit;
  reg     [     PW-1:0] p_hit;
  reg                   pb_hit;
  reg     [   SG_W-1:0] sl_after;  // segs_q minus the segments of the beat
  reg     [   NX_W-1:0] owed_after;
  reg                   odd_hit;  // INT8: the row's last segment has an odd count
  reg                   pbp_hit;  // INT8: a bad pad byte up to that segment
  reg                   odd_after;  // INT8: the beat's last segment has an odd count
  reg                   pbp_all;  // INT8: a bad pad byte among the beat's segments
  reg     [     BW-1:0] pbk_sel;  // pad-byte flags of the segments from s_pos
  reg     [BW*NX_W-1:0] nxe_sel;  // their list ends
  reg     [     BW-1:0] tk;  // k <= segs_q - 1: segment k+1 is in the row
  integer               k;
  integer               s;

  always @(*) begin
    for (k = 0; k < BW; k = k + 1) begin
      lkoh[k] = (segs_q == (k[SG_W-1:0] + 1'b1));
      sl_minus[k*SG_W+:SG_W] = segs_q - (k[SG_W-1:0] + 1'b1);
    end
    for (k = 0; k < BW; k = k + 1) begin
      tk[k] = 1'b0;
      for (s = k; s < BW; s = s + 1) tk[k] = tk[k] | lkoh[s];
    end
  end

  always @(*) begin
    hit        = 1'b0;
    e_hit      = {NX_W{1'b0}};
    p_hit      = {PW{1'b0}};
    pb_hit     = 1'b0;
    sl_after   = {SG_W{1'b0}};
    owed_after = {NX_W{1'b0}};
    odd_hit    = 1'b0;
    pbp_hit    = 1'b0;
    odd_after  = 1'b0;
    pbp_all    = 1'b0;
    pbk_sel    = {BW{1'b0}};
    nxe_sel    = {BW * NX_W{1'b0}};
    for (s = 0; s < BW; s = s + 1) begin
      if (s_pos == s[PW-1:0]) begin
        owed_after = owed_after | ch_owed[s*NX_W+:NX_W];
        odd_after  = odd_after | ch_odl[s];
        pbk_sel    = pbk_sel | ch_pbk[s*BW+:BW];
        nxe_sel    = nxe_sel | ch_nxe[s*BW*NX_W+:BW*NX_W];
        for (k = 0; k < BW; k = k + 1) begin
          if (lkoh[k] && ch_vld[s*BW+k]) begin
            hit     = 1'b1;
            e_hit   = e_hit | ch_nxe[(s*BW+k)*NX_W+:NX_W];
            p_hit   = p_hit | ch_pos[(s*BW+k)*PW+:PW];
            pb_hit  = pb_hit | ch_pb[s*BW+k];
            odd_hit = odd_hit | ch_od[s*BW+k];
            pbp_hit = pbp_hit | ch_pbp[s*BW+k];
          end
          if (ch_nseg[s*BW+k]) begin
            sl_after = sl_after | sl_minus[k*SG_W+:SG_W];
            pbp_all  = pbp_all | ch_pbp[s*BW+k];
          end
        end
      end
    end
  end

  // INT8: the pad byte of a list owed from an earlier beat is the high byte
  // of word owed-1, when the owed words end in this beat (owed 1..BW)
  reg cpad_bad;
  always @(*) begin
    cpad_bad = 1'b0;
    for (j = 0; j < BW; j = j + 1) begin
      if (owed_q == (j[NX_W-1:0] + 1'b1)) cpad_bad = owed_odd_q & hbnz[j];
    end
  end

  // ---------------------------------------------------------------- S2: decision
  reg            row_end;  // the pair ends at word e_pos
  reg [  EW-1:0] e_pos;  // word after the chunk
  reg [NX_W-1:0] owed_n;
  reg            owed_odd_n;
  reg [SG_W-1:0] segs_n;
  reg            pad_err;
  reg            pbyte_err;  // INT8: a non-zero pad byte
  reg            chunk_segs;  // the chunk holds segments (pad-byte flags of the chain)

  always @(*) begin
    row_end    = 1'b0;
    e_pos      = BW[EW-1:0];
    owed_n     = owed_q - BW[NX_W-1:0];
    owed_odd_n = owed_odd_q & (owed_q > BW[NX_W-1:0]);
    segs_n     = segs_q;
    pad_err    = 1'b0;
    pbyte_err  = cpad_bad;
    chunk_segs = 1'b0;
    if (lk_zero) begin
      // all segments seen: the row ends after the owed values
      if (owed_q <= BW[NX_W-1:0]) begin
        row_end = 1'b1;
        e_pos   = owed_q[EW-1:0];
      end
    end else if (all_vals) begin
      // the whole beat is values of the last segment
    end else if (hit) begin
      pad_err    = pb_hit;
      pbyte_err  = cpad_bad | pbp_hit;
      chunk_segs = 1'b1;
      if (e_hit <= BW[NX_W-1:0]) begin
        row_end = 1'b1;
        e_pos   = e_hit[EW-1:0];
      end else begin
        segs_n     = {SG_W{1'b0}};
        owed_n     = e_hit - BW[NX_W-1:0];
        owed_odd_n = odd_hit;
      end
    end else begin
      segs_n     = sl_after;
      owed_n     = owed_after;
      owed_odd_n = odd_after & (owed_after != {NX_W{1'b0}});
      pbyte_err  = cpad_bad | pbp_all;
      chunk_segs = 1'b1;
    end
  end

  wire used_all = (e_pos == BW[EW-1:0]);
  wire last_row = (row_q == h_m1);
  wire last_grp = (grp_q == ngrp_m1);
  wire map_end = row_end & last_row & last_grp;
  wire stride_err = r1_end_q & used_all & ~(row_end & last_row);
  wire running = (st_q == ST_RUN);
  // Zero stride: S1 waits for a beat that never comes. From flops only and
  // merged with ovf_stop, so the S2 error path (fmt_err) is not deepened.
  wire zs_err = running & ~r1_v_q & adv & ~ovf_stop & zstr_q;
  wire halt = ovf_stop | zs_err;  // stop without an S2 format error
  wire step = running & r1_v_q & adv & ~ovf_stop;  // S2 acts on S1
  wire fmt_err = step & (pad_err | pbyte_err | stride_err);
  wire step_ok = step & ~fmt_err;
  wire rend = step_ok & row_end;
  wire [2:0] grp_n = last_grp ? 3'd0 : grp_q + 3'd1;
  wire [SG_W-1:0] seg_of_n = (grp_n == ngrp_m1) ? segl : segf;
  // S1 after this cycle
  wire keep_r1 = rend & single & ~used_all & ~last_row;
  wire save_hold = rend & ~single & ~used_all & ~last_row;
  wire load_hold = rend & ~single & ~map_end & hv_q[grp_n];
  wire            take_in = running & adv & ~halt & ~fmt_err &
                            (~r1_v_q | (used_all & (~row_end | (single & ~map_end))));
  wire load_in = take_in & in_valid;

  assign in_ready = take_in;
  assign in_sel   = sel_q;

  // ---------------------------------------------------------------- padding masks
  // valid bits of the last segment: (N*W) mod 16 = (N mod 16)(W mod 16) mod 16
  wire [ 3:0] cpg_lo = cpg_m1 + 4'd1;
  wire [ 3:0] cpgl_lo = cpgl_m1 + 4'd1;
  wire [ 3:0] w_lo = w_m1 + 4'd1;
  wire [ 3:0] remf = cpg_lo * w_lo;
  wire [ 3:0] reml = cpgl_lo * w_lo;
  wire [15:0] padf_d = (remf == 4'd0) ? 16'h0000 : (16'hFFFF << remf);
  wire [15:0] padl_d = (reml == 4'd0) ? 16'h0000 : (16'hFFFF << reml);

  // ---------------------------------------------------------------- control registers
  reg  [ 1:0] st_d;

  always @(*) begin
    st_d = st_q;
    if (flush) begin
      st_d = ST_IDLE;
    end else if (start) begin
      st_d = ST_RUN;
    end else if (running && (fmt_err || halt)) begin
      st_d = ST_ERR;
    end else if (rend && map_end) begin
      st_d = ST_DONE;
    end
  end

  wire clr = flush | start;  // clears the parse state

  // in_sel: a copy of grp_q, loaded like it, that selects the receiver's
  // head beat only; grp_q keeps its own loads (holding registers, bases,
  // pad masks), which before sat in series with the select's (timing).
  // keep: equal by construction, synthesis must not merge it with grp_q.
  generate
    if (1) begin : g_sel
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sel_q <= 3'd0;
        end else if (clr || (running && (fmt_err || halt))) begin
          sel_q <= 3'd0;
        end else if (adv && step_ok && rend) begin
          sel_q <= grp_n;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q       <= ST_IDLE;
      zstr_q     <= 1'b0;
      r1_v_q     <= 1'b0;
      owed_q     <= {NX_W{1'b0}};
      owed_odd_q <= 1'b0;
      segs_q     <= {SG_W{1'b0}};
      row_q      <= 10'd0;
      grp_q      <= 3'd0;
      fresh_q    <= 1'b0;
      o_q        <= {PW{1'b0}};
      hv_q       <= {NG{1'b0}};
      c_v_q      <= 1'b0;
      err_v_q    <= 1'b0;
      fmt_ev_q   <= 1'b0;
      gdone_q    <= 8'd0;
    end else begin
      st_q     <= st_d;
      err_v_q  <= (fmt_err | zs_err) & ~clr;
      fmt_ev_q <= err_v_q & ~clr;
      gdone_q  <= (rend & last_row & ~clr) ? (8'd1 << grp_q) : 8'd0;
      if (start) begin
        zstr_q <= (in_str == 32'd0);
      end
      if (clr || (running && (fmt_err || halt))) begin
        r1_v_q     <= 1'b0;
        hv_q       <= {NG{1'b0}};
        c_v_q      <= 1'b0;
        owed_q     <= {NX_W{1'b0}};
        owed_odd_q <= 1'b0;
        o_q        <= {PW{1'b0}};
        segs_q     <= single ? segl : segf;
        row_q      <= 10'd0;
        grp_q      <= 3'd0;
        fresh_q    <= 1'b1;
      end else if (adv) begin
        c_v_q <= step_ok;
        if (step_ok) begin
          fresh_q <= row_end;
          owed_q <= row_end ? {NX_W{1'b0}} : owed_n;
          owed_odd_q <= ~row_end & owed_odd_n;
          segs_q <= row_end ? seg_of_n : segs_n;
          if (rend) begin
            grp_q <= grp_n;
            if (last_grp) begin
              row_q <= row_q + 10'd1;
            end
          end
        end
        // S1 valid and start offset
        if (keep_r1) begin
          o_q <= e_pos[PW-1:0];
        end else if (load_hold) begin
          r1_v_q <= 1'b1;
          o_q    <= hoff_q[grp_n];
        end else if (load_in) begin
          r1_v_q <= 1'b1;
          o_q    <= {PW{1'b0}};
        end else if (step_ok || (running && !r1_v_q)) begin
          r1_v_q <= 1'b0;
        end
        // holding registers
        if (save_hold) begin
          hv_q[grp_q] <= 1'b1;
        end
        if (load_hold) begin
          hv_q[grp_n] <= 1'b0;
        end
      end
    end
  end

  // the first chunk segment with a bad pad byte (segments in stream order)
  // and the byte offset in the beat of the first faulty byte
  reg     [PW-1:0] pbw;  // word of that pad byte
  reg              pbv_any;
  reg     [  PW:0] err_off;
  reg              err_in_beat;
  integer          q;
  always @(*) begin
    pbw     = {PW{1'b0}};
    pbv_any = 1'b0;
    for (q = BW - 1; q >= 0; q = q - 1) begin
      if (err_pbv_q[q]) begin
        pbv_any = 1'b1;
        pbw     = err_nxe_q[q*NX_W+:PW] - 1'b1;  // nx - 1 < BW here
      end
    end
    err_in_beat = 1'b1;
    if (err_cpad_q) err_off = {err_owed_q[PW-1:0] - 1'b1, 1'b1};
    else if (err_pbit_q && (!pbv_any || (err_phit_q <= pbw))) err_off = {err_phit_q, 1'b0};
    else if (pbv_any) err_off = {pbw, 1'b1};
    else begin
      err_off     = {(PW + 1) {1'b0}};
      err_in_beat = 1'b0;
    end
  end

  // ---------------------------------------------------------------- datapath registers
  always @(posedge clk) begin
    if (start) begin
      padf_q   <= padf_d;
      padl_q   <= padl_d;
      nba_q[0] <= in_base;
      nbase_q  <= in_base + {8'd0, in_str};
    end else if (adv && !flush) begin
      // a group entered for the first time takes the next base
      if (rend && !last_grp && (row_q == 10'd0)) begin
        nba_q[grp_n] <= nbase_q;
        nbase_q      <= nbase_q + {8'd0, in_str};
      end
      if (load_in) begin
        nba_q[grp_q] <= nba_q[grp_q] + BB40;
      end
    end
    if (adv) begin
      if (load_hold) begin
        r1_w_q    <= hold_w;
        r1_nx_q   <= b_nx;
        r1_nxoh_q <= b_nxoh;
        r1_odd_q  <= b_odd;
        r1_pbad_q <= b_pbad;
        r1_end_q  <= hend_q[grp_n];
        r1_addr_q <= haddr_q[grp_n];
      end else if (load_in) begin
        r1_w_q    <= in_data;
        r1_nx_q   <= a_nx;
        r1_nxoh_q <= a_nxoh;
        r1_odd_q  <= a_odd;
        r1_pbad_q <= a_pbad;
        r1_end_q  <= in_end;
        r1_addr_q <= nba_q[grp_q];
      end
      if (save_hold) begin
        hw_q[grp_q]    <= r1_w_q;
        hoff_q[grp_q]  <= e_pos[PW-1:0];
        hend_q[grp_q]  <= r1_end_q;
        haddr_q[grp_q] <= r1_addr_q;
      end
      if (step_ok) begin
        c_w_q     <= r1_w_q;
        c_off_q   <= o_q;
        c_end_q   <= e_pos;
        c_first_q <= fresh_q;
        c_last_q  <= row_end;
        c_row_q   <= row_q;
        c_grp_q   <= grp_q;
        c_addr_q  <= r1_addr_q;
      end
    end
    // error address, formed in the next cycle: the lowest faulty byte of
    // the beat, the byte after the end beat, or for an empty region its
    // start (the byte after it; S1 is empty, so the group's next beat)
    if (fmt_err || zs_err) begin
      err_base_q <= zs_err ? nba_q[grp_q] : r1_addr_q;
      err_zs_q   <= zs_err;
      err_cpad_q <= cpad_bad;
      err_owed_q <= owed_q[PW-1:0];
      err_pbv_q  <= chunk_segs ? (pbk_sel & (hit ? tk : {BW{1'b1}})) : {BW{1'b0}};
      err_nxe_q  <= nxe_sel;
      err_pbit_q <= pad_err;
      err_phit_q <= p_hit;
    end
    if (err_v_q) begin
      if (err_zs_q) begin
        fmt_addr_q <= err_base_q;
      end else if (err_in_beat) begin
        fmt_addr_q <= {err_base_q[39:PW+1], err_off};
      end else begin
        fmt_addr_q <= err_base_q + BB40;
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  assign in_grp_done = gdone_q;
  assign c_valid     = c_v_q;
  assign c_words     = c_w_q;
  assign c_off       = c_off_q;
  assign c_end       = c_end_q;
  assign c_first     = c_first_q;
  assign c_last      = c_last_q;
  assign c_row       = c_row_q;
  assign c_grp       = c_grp_q;
  assign c_addr      = c_addr_q;
  assign run         = running;
  assign err_state   = (st_q == ST_ERR);
  assign fmt_ev      = fmt_ev_q;
  assign fmt_addr    = fmt_addr_q;

endmodule
