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
// Handshake: in_valid/in_ready with in_sel (a register); everything moves
//           only with adv (from lsn_unpack_pack).
// Errors:   set padding bit, beat with in_end used up before the group's H
//           rows: fmt_ev two cycles after the S2 cycle, then state ERR.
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
  wire               start = pass_start & ~pass_cfg[PC_RESID];
  wire               single = (ngrp_m1 == 3'd0);

  // ---------------------------------------------------------------- state
  reg  [        1:0] st_q;
  reg                r1_v_q;  // S1 holds a beat
  reg  [  BW*16-1:0] r1_w_q;
  reg  [BW*NX_W-1:0] r1_nx_q;
  reg  [  BW*BW-1:0] r1_nxoh_q;
  reg                r1_end_q;  // the beat is the last of the group's stride
  reg  [       39:0] r1_addr_q;
  reg  [     PW-1:0] o_q;  // first unused word of S1
  reg  [   NX_W-1:0] owed_q;  // values still owed by the last segment
  reg  [   SG_W-1:0] segs_q;  // segments of the row not yet seen
  reg  [        9:0] row_q;
  reg  [        2:0] grp_q;  // group parsed = in_sel
  reg                fresh_q;  // next chunk is the first of its pair
  reg  [       15:0] padf_q;  // padding mask of a full group's last segment
  reg  [       15:0] padl_q;  // and of the last group's
  // holding registers, one per group
  reg  [     NG-1:0] hv_q;
  reg  [  BW*16-1:0] hw_q                                                    [0:NG-1];
  reg  [     PW-1:0] hoff_q                                                  [0:NG-1];
  reg  [     NG-1:0] hend_q;
  reg  [       39:0] haddr_q                                                 [0:NG-1];
  // next beat address of each group, and the base of the next new group
  reg  [       39:0] nba_q                                                   [0:NG-1];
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
  reg  [        5:0] err_off_q;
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
  wire [BW*NX_W-1:0] b_nx;
  wire [  BW*BW-1:0] b_nxoh;

  lsn_unpack_nx #(
      .BW(BW)
  ) u_nx_in (
      .words(in_data),
      .nx   (a_nx),
      .nxoh (a_nxoh)
  );

  lsn_unpack_nx #(
      .BW(BW)
  ) u_nx_hold (
      .words(hold_w),
      .nx   (b_nx),
      .nxoh (b_nxoh)
  );

  // ---------------------------------------------------------------- S2: chains
  reg     [BW-1:0] padbad;
  wire    [  15:0] padm = (grp_q == ngrp_m1) ? padl_q : padf_q;
  integer          j;

  always @(*) begin
    for (j = 0; j < BW; j = j + 1) begin
      padbad[j] = |(r1_w_q[16*j+:16] & padm);
    end
  end

  wire [     BW*BW-1:0] ch_vld;
  wire [BW*BW*NX_W-1:0] ch_nxe;
  wire [  BW*BW*PW-1:0] ch_pos;
  wire [     BW*BW-1:0] ch_pb;
  wire [     BW*BW-1:0] ch_nseg;
  wire [   BW*NX_W-1:0] ch_owed;

  lsn_unpack_chain #(
      .BW(BW),
      .PW(PW)
  ) u_chain (
      .nxoh   (r1_nxoh_q),
      .nx     (r1_nx_q),
      .padbad (padbad),
      .vld    (ch_vld),
      .nxe    (ch_nxe),
      .pos    (ch_pos),
      .pb     (ch_pb),
      .nseg_oh(ch_nseg),
      .owed   (ch_owed)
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
  integer               k;
  integer               s;

  always @(*) begin
    for (k = 0; k < BW; k = k + 1) begin
      lkoh[k] = (segs_q == (k[SG_W-1:0] + 1'b1));
      sl_minus[k*SG_W+:SG_W] = segs_q - (k[SG_W-1:0] + 1'b1);
    end
  end

  always @(*) begin
    hit        = 1'b0;
    e_hit      = {NX_W{1'b0}};
    p_hit      = {PW{1'b0}};
    pb_hit     = 1'b0;
    sl_after   = {SG_W{1'b0}};
    owed_after = {NX_W{1'b0}};
    for (s = 0; s < BW; s = s + 1) begin
      if (s_pos == s[PW-1:0]) begin
        owed_after = owed_after | ch_owed[s*NX_W+:NX_W];
        for (k = 0; k < BW; k = k + 1) begin
          if (lkoh[k] && ch_vld[s*BW+k]) begin
            hit    = 1'b1;
            e_hit  = e_hit | ch_nxe[(s*BW+k)*NX_W+:NX_W];
            p_hit  = p_hit | ch_pos[(s*BW+k)*PW+:PW];
            pb_hit = pb_hit | ch_pb[s*BW+k];
          end
          if (ch_nseg[s*BW+k]) begin
            sl_after = sl_after | sl_minus[k*SG_W+:SG_W];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- S2: decision
  reg            row_end;  // the pair ends at word e_pos
  reg [  EW-1:0] e_pos;  // word after the chunk
  reg [NX_W-1:0] owed_n;
  reg [SG_W-1:0] segs_n;
  reg            pad_err;

  always @(*) begin
    row_end = 1'b0;
    e_pos   = BW[EW-1:0];
    owed_n  = owed_q - BW[NX_W-1:0];
    segs_n  = segs_q;
    pad_err = 1'b0;
    if (lk_zero) begin
      // all segments seen: the row ends after the owed values
      if (owed_q <= BW[NX_W-1:0]) begin
        row_end = 1'b1;
        e_pos   = owed_q[EW-1:0];
      end
    end else if (all_vals) begin
      // the whole beat is values of the last segment
    end else if (hit) begin
      pad_err = pb_hit;
      if (e_hit <= BW[NX_W-1:0]) begin
        row_end = 1'b1;
        e_pos   = e_hit[EW-1:0];
      end else begin
        segs_n = {SG_W{1'b0}};
        owed_n = e_hit - BW[NX_W-1:0];
      end
    end else begin
      segs_n = sl_after;
      owed_n = owed_after;
    end
  end

  wire used_all = (e_pos == BW[EW-1:0]);
  wire last_row = (row_q == h_m1);
  wire last_grp = (grp_q == ngrp_m1);
  wire map_end = row_end & last_row & last_grp;
  wire stride_err = r1_end_q & used_all & ~(row_end & last_row);
  wire running = (st_q == ST_RUN);
  wire step = running & r1_v_q & adv & ~ovf_stop;  // S2 acts on S1
  wire fmt_err = step & (pad_err | stride_err);
  wire step_ok = step & ~fmt_err;
  wire rend = step_ok & row_end;
  wire [2:0] grp_n = last_grp ? 3'd0 : grp_q + 3'd1;
  wire [SG_W-1:0] seg_of_n = (grp_n == ngrp_m1) ? segl : segf;
  // S1 after this cycle
  wire keep_r1 = rend & single & ~used_all & ~last_row;
  wire save_hold = rend & ~single & ~used_all & ~last_row;
  wire load_hold = rend & ~single & ~map_end & hv_q[grp_n];
  wire            take_in = running & adv & ~ovf_stop & ~fmt_err &
                            (~r1_v_q | (used_all & (~row_end | (single & ~map_end))));
  wire load_in = take_in & in_valid;

  assign in_ready = take_in;
  assign in_sel   = grp_q;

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
    end else if (running && (fmt_err || ovf_stop)) begin
      st_d = ST_ERR;
    end else if (rend && map_end) begin
      st_d = ST_DONE;
    end
  end

  wire clr = flush | start;  // clears the parse state

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q     <= ST_IDLE;
      r1_v_q   <= 1'b0;
      owed_q   <= {NX_W{1'b0}};
      segs_q   <= {SG_W{1'b0}};
      row_q    <= 10'd0;
      grp_q    <= 3'd0;
      fresh_q  <= 1'b0;
      o_q      <= {PW{1'b0}};
      hv_q     <= {NG{1'b0}};
      c_v_q    <= 1'b0;
      err_v_q  <= 1'b0;
      fmt_ev_q <= 1'b0;
      gdone_q  <= 8'd0;
    end else begin
      st_q     <= st_d;
      err_v_q  <= fmt_err & ~clr;
      fmt_ev_q <= err_v_q & ~clr;
      gdone_q  <= (rend & last_row & ~clr) ? (8'd1 << grp_q) : 8'd0;
      if (clr || (running && (fmt_err || ovf_stop))) begin
        r1_v_q  <= 1'b0;
        hv_q    <= {NG{1'b0}};
        c_v_q   <= 1'b0;
        owed_q  <= {NX_W{1'b0}};
        o_q     <= {PW{1'b0}};
        segs_q  <= single ? segl : segf;
        row_q   <= 10'd0;
        grp_q   <= 3'd0;
        fresh_q <= 1'b1;
      end else if (adv) begin
        c_v_q <= step_ok;
        if (step_ok) begin
          fresh_q <= row_end;
          owed_q  <= row_end ? {NX_W{1'b0}} : owed_n;
          segs_q  <= row_end ? seg_of_n : segs_n;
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
        r1_end_q  <= hend_q[grp_n];
        r1_addr_q <= haddr_q[grp_n];
      end else if (load_in) begin
        r1_w_q    <= in_data;
        r1_nx_q   <= a_nx;
        r1_nxoh_q <= a_nxoh;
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
    // error address: the segment, or the byte after the end beat
    if (fmt_err) begin
      err_base_q <= r1_addr_q;
      err_off_q  <= pad_err ? {{(5 - PW) {1'b0}}, p_hit, 1'b0} : BB[5:0];
    end
    if (err_v_q) begin
      fmt_addr_q <= err_base_q + {34'd0, err_off_q};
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
