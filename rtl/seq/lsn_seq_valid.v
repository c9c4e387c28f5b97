// ----------------------------------------------------------------------------
// lsn_seq_valid: descriptor validation and derived layer fields.
//
// load starts the copy of a descriptor slot (NE entries of WPB words with
// parity, ld_valid per entry) into the current-descriptor registers, which
// drive the raw fields of layer_cfg. Then one check step per cycle (V_PAR,
// V_FMT, V_ADDR, V_RANGE, V_SHAPE, V_GRP once per group, V_CAP, V_SEGL) and
// the region checks (V_RGN, lsn_seq_region); the first failing step ends the
// check. Derived fields use shifts, subtraction loops and small multiplies,
// each multiply in its own stage; no divider.
// Result: done is high for one cycle (state V_END) NE + 27 + NGRP cycles
// after load on a pass, earlier on a failure, with par_fail / desc_fail,
// rule (first failing rule, numbered as on the descriptor page) and
// par_addr ({slot, word} of the first parity mismatch). The VERSION of the
// loaded descriptor selects the reserved masks and the VERSION 0x02 rules.
// layer_cfg changes only between load and done; every bit of it is a
// register output with no logic after it.
// ----------------------------------------------------------------------------
module lsn_seq_valid #(
    parameter integer C        = `LSN_NUM_SLICES,
    parameter integer M        = `LSN_NUM_SLICES * `LSN_MACS_PER_SLICE,
    parameter integer KB_WORDS = `LSN_KB_WORDS,
    parameter integer WPB      = `LSN_AXI_DW / 32,                       // words per slot entry
    parameter integer LCW      = 409                                     // LC_W of lsn_defs.vh
) (
    input  wire              clk,
    input  wire              rst_n,
    // load: copy of a descriptor slot
    input  wire              load,
    input  wire [       1:0] ld_slot,
    input  wire              ld_valid,
    input  wire [       3:0] ld_idx,
    input  wire              ld_last,
    input  wire [WPB*33-1:0] ld_entry,
    // result
    output wire              done,        // one cycle
    output reg               par_fail,
    output reg               desc_fail,
    output reg  [       5:0] rule,        // first failing rule (1..41), 0 on a pass
    output reg  [       6:0] par_addr,    // {slot, word} of the first parity mismatch
    // fields of the loaded descriptor
    output wire              d_last,
    output wire              d_irq,
    output wire              d_no_fence,
    output wire [      15:0] d_tag,
    output wire [      39:7] d_next,
    output wire [   LCW-1:0] layer_cfg
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W) begin : g_bad_cfg_w
      $error("lsn_seq_valid: LCW differs from LC_W");
    end
    if (C != 1 && C != 2 && C != 4 && C != 8) begin : g_bad_c
      $error("lsn_seq_valid: C must be 1, 2, 4 or 8");
    end
    if (M < 16 || M > 128) begin : g_bad_m
      $error("lsn_seq_valid: M must be 16..128");
    end
    if (KB_WORDS < 64 || KB_WORDS > 32768) begin : g_bad_kb
      $error("lsn_seq_valid: KB_WORDS must be 64..32768");
    end
    if (WPB != 2 && WPB != 4) begin : g_bad_wpb
      $error("lsn_seq_valid: WPB must be 2 or 4");
    end
  endgenerate

  // ------------------------------------------------------------ rule numbers
  localparam [5:0] R_FETCH = 6'd1;
  localparam [5:0] R_MAGIC = 6'd2;
  localparam [5:0] R_VERSION = 6'd3;
  localparam [5:0] R_RSVD_MAGIC = 6'd4;
  localparam [5:0] R_RSVD_CTRL = 6'd5;
  localparam [5:0] R_RSVD_SHAPE = 6'd6;
  localparam [5:0] R_RSVD_GROUP = 6'd7;
  localparam [5:0] R_RSVD_KERNEL = 6'd8;
  localparam [5:0] R_RSVD_OUTCFG = 6'd9;
  localparam [5:0] R_RSVD_AREA = 6'd10;
  localparam [5:0] R_CRC = 6'd11;
  localparam [5:0] R_NEXT_RANGE = 6'd12;
  localparam [5:0] R_NEXT_ALIGN = 6'd13;
  localparam [5:0] R_IN_RANGE = 6'd14;
  localparam [5:0] R_IN_ALIGN = 6'd15;
  localparam [5:0] R_KB_RANGE = 6'd16;
  localparam [5:0] R_KB_ALIGN = 6'd17;
  localparam [5:0] R_OUT_RANGE = 6'd18;
  localparam [5:0] R_OUT_ALIGN = 6'd19;
  localparam [5:0] R_IN_STR = 6'd20;
  localparam [5:0] R_OUT_STR = 6'd21;
  localparam [5:0] R_H_MAX = 6'd22;
  localparam [5:0] R_W_MAX = 6'd23;
  localparam [5:0] R_KH_MAX = 6'd24;
  localparam [5:0] R_KW_MAX = 6'd25;
  localparam [5:0] R_PAD_TOP = 6'd26;
  localparam [5:0] R_PAD_BOTTOM = 6'd27;
  localparam [5:0] R_PAD_LEFT = 6'd28;
  localparam [5:0] R_PAD_RIGHT = 6'd29;
  localparam [5:0] R_CLUSTER = 6'd30;
  localparam [5:0] R_NP_LANES = 6'd31;
  localparam [5:0] R_NP_NOUT = 6'd32;
  localparam [5:0] R_HCV_MIN = 6'd33;
  localparam [5:0] R_WCV_MIN = 6'd34;
  localparam [5:0] R_GROUPS = 6'd35;
  localparam [5:0] R_CAPACITY = 6'd36;
  localparam [5:0] R_IN_REGION = 6'd37;
  localparam [5:0] R_KB_REGION = 6'd38;
  localparam [5:0] R_OUT_REGION = 6'd39;
  localparam [5:0] R_KBYTES_ZERO = 6'd40;  // VERSION 0x02 only
  localparam [5:0] R_KBYTES_REGION = 6'd41;  // VERSION 0x02 only
  localparam integer NW = 19;  // words of a slot (descriptor page: 16, flag, address, KERNEL_BYTES)
  localparam integer KBW = 18;  // word index of KERNEL_BYTES in the slot
  // OUT_CFG reserved bits of VERSION 0x02: NP-1 bit 7 (bit 17) is a field
  localparam [31:0] OCFG_RSVD2 = LSN_DO_RSVD_MASK & ~(32'd1 << (LSN_DO_NP_LSB + 7));

  // ------------------------------------------------------------ states
  localparam [3:0] V_IDLE = 4'd0;
  localparam [3:0] V_PAR = 4'd1;
  localparam [3:0] V_FMT = 4'd2;
  localparam [3:0] V_ADDR = 4'd3;
  localparam [3:0] V_RANGE = 4'd4;
  localparam [3:0] V_SHAPE = 4'd5;
  localparam [3:0] V_GRP = 4'd6;
  localparam [3:0] V_CAP = 4'd7;
  localparam [3:0] V_SEGL = 4'd8;
  localparam [3:0] V_END = 4'd9;
  localparam [3:0] V_LOAD = 4'd10;
  localparam [3:0] V_RGN = 4'd11;

  localparam [7:0] M_LIM = M[7:0];
  localparam [16:0] KB_LIM = KB_WORDS[16:0];
  localparam [4:0] C_LIM = C[4:0];

  reg  [      3:0] vst_q;
  reg  [      3:0] vst_d;

  // ------------------------------------------------------------ current descriptor
  // One flat register (not an array), so that every layer_cfg bit taken from
  // it is plainly a flop output; cw[i] names word i. Word i arrives in lane
  // i mod WPB of slot entry i / WPB, with its parity bit (pb_q); the parity
  // of every word is checked from these registers in V_PAR.
  reg  [NW*32-1:0] cw_q;
  wire [     31:0] cw                                             [0:NW-1];
  reg  [   NW-1:0] pb_q;
  wire [   NW-1:0] perr;
  reg  [      1:0] slot_q;  // slot the descriptor was copied from
  genvar gw;
  generate
    for (gw = 0; gw < NW; gw = gw + 1) begin : g_cw
      localparam integer LANE = gw % WPB;
      localparam integer ENT_I = gw / WPB;
      localparam [3:0] ENT = ENT_I[3:0];
      always @(posedge clk) begin
        if (ld_valid && (ld_idx == ENT)) begin
          cw_q[32*gw+:32] <= ld_entry[33*LANE+:32];
          pb_q[gw]        <= ld_entry[33*LANE+32];
        end
      end
      assign cw[gw]   = cw_q[32*gw+:32];
      assign perr[gw] = ^{pb_q[gw], cw_q[32*gw+:32]};
    end
  endgenerate
  always @(posedge clk) begin
    if (load) slot_q <= ld_slot;
  end

  wire [31:0] w_ctrl = cw[LSN_DO_CTRL/4];
  wire [31:0] w_magic = cw[LSN_DO_MAGIC/4];
  wire [31:0] w_shape = cw[LSN_DO_IN_SHAPE/4];
  wire [31:0] w_group = cw[LSN_DO_IN_GROUP/4];
  wire [31:0] w_kern = cw[LSN_DO_KERNEL/4];
  wire [31:0] w_ocfg = cw[LSN_DO_OUT_CFG/4];
  // Flag word {address 31:7, 4'b0, CRC_BAD, RSVD_NZ, FETCH_ERR}: only the
  // three flags are used; the address bits, the zero bits and the address
  // word (word 17) are covered by parity only (lsn_seq takes the address of
  // the descriptor from its own register).
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] w_flag = cw[16];
  // verilator lint_on UNUSEDSIGNAL

  wire [ 9:0] h_m1 = w_shape[LSN_DS_H_LSB+:10];
  wire [ 9:0] w_m1 = w_shape[LSN_DS_W_LSB+:10];
  wire [ 9:0] nin_m1 = w_shape[LSN_DS_NIN_LSB+:10];
  wire [ 6:0] cpg_m1 = w_group[6:0];
  wire [ 2:0] kh_m1 = w_kern[LSN_DK_KH_LSB+:3];
  wire [ 2:0] kw_m1 = w_kern[LSN_DK_KW_LSB+:3];
  wire [ 2:0] pad_t = w_kern[LSN_DK_PT_LSB+:3];
  wire [ 2:0] pad_b = w_kern[LSN_DK_PB_LSB+:3];
  wire [ 2:0] pad_l = w_kern[LSN_DK_PL_LSB+:3];
  wire [ 2:0] pad_r = w_kern[LSN_DK_PR_LSB+:3];
  wire [ 9:0] nout_m1 = w_ocfg[LSN_DO_NOUT_LSB+:10];
  // NP-1 has 8 bits in VERSION 0x02; bit 7 is reserved (RSVD_OUTCFG) in 0x01
  wire [ 7:0] np_m1 = w_ocfg[LSN_DO_NP_LSB+:8];
  wire [31:0] kbytes = cw[KBW];
  wire        ver2 = (w_magic[LSN_DM_VER_LSB+:8] == LSN_DESC_VERSION2[7:0]);
  wire        c_int8 = w_ctrl[LSN_DC_INT8];
  wire [ 1:0] clog2 = w_ocfg[LSN_DO_CLOG2_LSB+:2];
  wire [ 4:0] shift = w_ocfg[LSN_DO_SHIFT_LSB+:5];
  wire        c_pool = w_ctrl[LSN_DC_POOL];
  wire        c_pceil = w_ctrl[LSN_DC_POOL_CEIL];
  wire        floor_pool = c_pool && !c_pceil;

  assign d_last     = w_ctrl[LSN_DC_LAST];
  assign d_irq      = w_ctrl[LSN_DC_IRQ];
  assign d_no_fence = w_ctrl[LSN_DC_NO_FENCE];
  assign d_tag      = w_ctrl[LSN_DC_TAG_LSB+:16];
  assign d_next     = {cw[1][7:0], cw[0][31:7]};

  // ------------------------------------------------------------ step V_FMT
  // Reserved fields by version: VERSION 0x01 has CTRL 15:7 and OUT_CFG bit
  // 17 reserved, VERSION 0x02 CTRL 15:9 (INT8 and WCOMP are fields); the
  // reserved bytes (RSVD_NZ) were checked by the fetch for the same version.
  wire ver1 = (w_magic[LSN_DM_VER_LSB+:8] == LSN_DESC_VERSION[7:0]);
  wire ctrl_rsvd = ver2 ? (w_ctrl[15:LSN_DC_RSVD_LSB] != 7'd0) : (w_ctrl[15:LSN_DC_INT8] != 9'd0);
  wire [31:0] ocfg_mask = ver2 ? OCFG_RSVD2 : LSN_DO_RSVD_MASK;
  reg [5:0] fmt_rule;
  always @(*) begin
    fmt_rule = 6'd0;
    if (w_flag[0]) fmt_rule = R_FETCH;
    else if (w_magic[15:0] != LSN_DESC_MAGIC[15:0]) fmt_rule = R_MAGIC;
    else if (!ver1 && !ver2) fmt_rule = R_VERSION;
    else if (w_magic[31:24] != 8'd0) fmt_rule = R_RSVD_MAGIC;
    else if (ctrl_rsvd) fmt_rule = R_RSVD_CTRL;
    else if (w_shape[31:30] != 2'd0) fmt_rule = R_RSVD_SHAPE;
    else if (w_group[31:7] != 25'd0) fmt_rule = R_RSVD_GROUP;
    else if ((w_kern & LSN_DK_RSVD_MASK) != 32'd0) fmt_rule = R_RSVD_KERNEL;
    else if ((w_ocfg & ocfg_mask) != 32'd0) fmt_rule = R_RSVD_OUTCFG;
    else if (w_flag[1]) fmt_rule = R_RSVD_AREA;
    else if (w_ctrl[LSN_DC_CRC_CHECK] && w_flag[2]) fmt_rule = R_CRC;
  end

  // ------------------------------------------------------------ step V_ADDR
  reg [5:0] addr_rule;
  always @(*) begin
    addr_rule = 6'd0;
    if (!d_last && (cw[1][31:8] != 24'd0)) addr_rule = R_NEXT_RANGE;
    else if (!d_last && (cw[0][6:0] != 7'd0)) addr_rule = R_NEXT_ALIGN;
    else if (cw[5][31:8] != 24'd0) addr_rule = R_IN_RANGE;
    else if (cw[4][3:0] != 4'd0) addr_rule = R_IN_ALIGN;
    else if (cw[11][31:8] != 24'd0) addr_rule = R_KB_RANGE;
    else if (cw[10][3:0] != 4'd0) addr_rule = R_KB_ALIGN;
    else if (cw[13][31:8] != 24'd0) addr_rule = R_OUT_RANGE;
    else if (cw[12][3:0] != 4'd0) addr_rule = R_OUT_ALIGN;
    else if (cw[6][3:0] != 4'd0) addr_rule = R_IN_STR;
    else if (cw[14][3:0] != 4'd0) addr_rule = R_OUT_STR;
    else if (ver2 && (kbytes == 32'd0)) addr_rule = R_KBYTES_ZERO;
  end

  // ------------------------------------------------------------ step V_RANGE
  // K > C  <=>  CLUSTER_LOG2 > log2(C); NP > M/K  <=>  NP-1 >= M >> CLUSTER_LOG2;
  // an INT8 layer (VERSION 0x02) carries two maps per MAC block: 2*M/K.
  wire [3:0] k_val = 4'd1 << clog2;
  wire [7:0] lanes = M_LIM >> clog2;
  wire [8:0] np_lim = (ver2 && c_int8) ? {lanes, 1'b0} : {1'b0, lanes};
  reg  [5:0] range_rule;
  always @(*) begin
    range_rule = 6'd0;
    if (h_m1[9]) range_rule = R_H_MAX;
    else if (w_m1[9]) range_rule = R_W_MAX;
    else if (kh_m1 == 3'd7) range_rule = R_KH_MAX;
    else if (kw_m1 == 3'd7) range_rule = R_KW_MAX;
    else if (pad_t > kh_m1) range_rule = R_PAD_TOP;
    else if (pad_b > kh_m1) range_rule = R_PAD_BOTTOM;
    else if (pad_l > kw_m1) range_rule = R_PAD_LEFT;
    else if (pad_r > kw_m1) range_rule = R_PAD_RIGHT;
    else if ({1'b0, k_val} > C_LIM) range_rule = R_CLUSTER;
    else if ({1'b0, np_m1} >= np_lim) range_rule = R_NP_LANES;
    else if ({2'd0, np_m1} > nout_m1) range_rule = R_NP_NOUT;
  end

  // ------------------------------------------------------------ derived registers
  reg signed [10:0] hcv_m1_q;  // H-1+PT+PB-(KH-1); negative: no output row
  reg signed [10:0] wcv_m1_q;
  reg        [ 5:0] khkw_q;
  reg        [ 9:0] q_m1_q;  // ceil(NIN/K)-1 = (NIN-1) >> CLUSTER_LOG2
  reg        [ 9:0] ho_m1_q;
  reg        [ 9:0] wo_m1_q;
  reg        [15:0] capm_q;  // (Q-1)*KHKW
  reg        [16:0] segfm_q;  // CPG*W <= 2^16
  reg        [16:0] cap_q;  // Q*KHKW
  reg        [12:0] segf_q;
  reg        [10:0] rem_q;  // group loop: channels not yet in a group
  reg        [ 2:0] grp_q;
  reg        [ 7:0] cpgl_q;  // channels of the last group, 1..128
  reg        [ 6:0] cpgl_m1_q;  // CPGL-1 (layer field)
  reg               poolc_q;  // POOL and POOL_CEIL (layer field)
  reg        [16:0] seglm_q;  // CPGL*W
  reg        [12:0] segl_q;

  wire       [ 7:0] cpg = {1'b0, cpg_m1} + 8'd1;
  wire       [ 9:0] w_val = w_m1 + 10'd1;  // W <= 512 once V_RANGE passed
  wire       [16:0] cpg17 = {9'd0, cpg};
  wire       [16:0] cpgl17 = {9'd0, cpgl_q};
  wire       [16:0] w17 = {7'd0, w_val};
  wire              grp_end = (rem_q <= {3'd0, cpg});
  wire              hcv_bad = floor_pool ? (hcv_m1_q < 11'sd1) : (hcv_m1_q < 11'sd0);
  wire              wcv_bad = floor_pool ? (wcv_m1_q < 11'sd1) : (wcv_m1_q < 11'sd0);

  // ceil(x/16) of a product below 2^17 (CPG*W <= 128*512)
  wire       [12:0] segf_val = segfm_q[16:4] + {12'd0, (segfm_q[3:0] != 4'd0)};
  wire       [12:0] segl_val = seglm_q[16:4] + {12'd0, (seglm_q[3:0] != 4'd0)};

  // region-check results (lsn_seq_region, below)
  wire              rg_done;
  wire              rg_in_bad;
  wire              rg_kb_bad;
  wire              rg_out_bad;

  // ------------------------------------------------------------ step sequence
  reg               fail_d;
  reg        [ 5:0] rule_d;
  always @(*) begin
    vst_d  = vst_q;
    fail_d = 1'b0;
    rule_d = 6'd0;
    case (vst_q)
      V_IDLE:  ;
      V_LOAD:  if (ld_valid && ld_last) vst_d = V_PAR;
      V_PAR:   vst_d = (|perr) ? V_END : V_FMT;
      V_FMT: begin
        rule_d = fmt_rule;
        fail_d = (fmt_rule != 6'd0);
        vst_d  = fail_d ? V_END : V_ADDR;
      end
      V_ADDR: begin
        rule_d = addr_rule;
        fail_d = (addr_rule != 6'd0);
        vst_d  = fail_d ? V_END : V_RANGE;
      end
      V_RANGE: begin
        rule_d = range_rule;
        fail_d = (range_rule != 6'd0);
        vst_d  = fail_d ? V_END : V_SHAPE;
      end
      V_SHAPE: begin
        rule_d = hcv_bad ? R_HCV_MIN : (wcv_bad ? R_WCV_MIN : 6'd0);
        fail_d = hcv_bad || wcv_bad;
        vst_d  = fail_d ? V_END : V_GRP;
      end
      V_GRP: begin
        if (grp_end) begin
          vst_d = V_CAP;
        end else if (grp_q == 3'd7) begin
          rule_d = R_GROUPS;
          fail_d = 1'b1;
          vst_d  = V_END;
        end
      end
      V_CAP: begin
        rule_d = (cap_q > KB_LIM) ? R_CAPACITY : 6'd0;
        fail_d = (cap_q > KB_LIM);
        vst_d  = fail_d ? V_END : V_SEGL;
      end
      V_SEGL:  vst_d = V_RGN;
      V_RGN: begin
        if (rg_done) begin
          rule_d = rg_in_bad ? R_IN_REGION : (rg_kb_bad ? (ver2 ? R_KBYTES_REGION : R_KB_REGION) :
              (rg_out_bad ? R_OUT_REGION : 6'd0));
          fail_d = rg_in_bad || rg_kb_bad || rg_out_bad;
          vst_d = V_END;
        end
      end
      default: vst_d = V_IDLE;
    endcase
    if (load) vst_d = V_LOAD;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vst_q     <= V_IDLE;
      par_fail  <= 1'b0;
      desc_fail <= 1'b0;
      rule      <= 6'd0;
      par_addr  <= 7'd0;
    end else begin
      vst_q <= vst_d;
      if (load) begin
        par_fail  <= 1'b0;
        desc_fail <= 1'b0;
        rule      <= 6'd0;
      end else if (vst_q == V_PAR && (|perr)) begin
        par_fail <= 1'b1;
      end else if (fail_d) begin
        desc_fail <= 1'b1;
        rule      <= rule_d;
      end
      if (vst_q == V_PAR) par_addr <= {slot_q, first_set(perr)};
    end
  end

  function [4:0] first_set;
    input [NW-1:0] v;
    integer j;
    begin
      first_set = 5'd0;
      for (j = NW - 1; j >= 0; j = j - 1) if (v[j]) first_set = j[4:0];
    end
  endfunction

  assign done = (vst_q == V_END);

  // HCV-1 and WCV-1 as 11-bit two's complement: with H, W <= 512 (checked
  // in the same step) they lie in -6..525.
  wire signed [10:0] hcv_sum = $signed(
      {1'b0, h_m1} + {8'd0, pad_t} + {8'd0, pad_b} - {8'd0, kh_m1}
  );
  wire signed [10:0] wcv_sum = $signed(
      {1'b0, w_m1} + {8'd0, pad_l} + {8'd0, pad_r} - {8'd0, kw_m1}
  );
  // pooled sizes minus one: ceil (HCV-1) >> 1, floor (HCV-2) >> 1
  wire [9:0] hcv_half = {1'b0, hcv_m1_q[9:1]};
  wire [9:0] wcv_half = {1'b0, wcv_m1_q[9:1]};
  // (x-1) >> 1 is x >> 1 for odd x and (x >> 1) - 1 for even x (x >= 1 here)
  wire [9:0] hcv_half_fl = hcv_half - {9'd0, !hcv_m1_q[0]};
  wire [9:0] wcv_half_fl = wcv_half - {9'd0, !wcv_m1_q[0]};

  // Derived fields: each register is written in one step only, so it holds
  // its value from that step until the next load.
  always @(posedge clk) begin
    if (vst_q == V_PAR) poolc_q <= c_pool & c_pceil;
    if (vst_q == V_RANGE) begin
      hcv_m1_q <= hcv_sum;
      wcv_m1_q <= wcv_sum;
      khkw_q   <= ({3'd0, kh_m1} + 6'd1) * ({3'd0, kw_m1} + 6'd1);  // 3x3 bits
      q_m1_q   <= nin_m1 >> clog2;
    end
    if (vst_q == V_SHAPE) begin
      ho_m1_q <= !c_pool ? hcv_m1_q[9:0] : (c_pceil ? hcv_half : hcv_half_fl);
      wo_m1_q <= !c_pool ? wcv_m1_q[9:0] : (c_pceil ? wcv_half : wcv_half_fl);
      capm_q  <= {6'd0, q_m1_q} * {10'd0, khkw_q};
      segfm_q <= cpg17 * w17;
    end
    if (vst_q == V_GRP) begin
      cap_q  <= {1'b0, capm_q} + {11'd0, khkw_q};
      segf_q <= segf_val;
    end
    if (vst_q == V_CAP) seglm_q <= cpgl17 * w17;
    if (vst_q == V_SEGL) segl_q <= segl_val;
  end

  // group loop: REM <= CPG ends it; otherwise subtract one group
  always @(posedge clk) begin
    if (vst_q == V_RANGE) begin
      rem_q <= {1'b0, nin_m1} + 11'd1;
      grp_q <= 3'd0;
    end else if (vst_q == V_GRP) begin
      if (grp_end) begin
        cpgl_q    <= rem_q[7:0];
        cpgl_m1_q <= rem_q[6:0] - 7'd1;  // REM 1..128 here: 128 gives 127
      end else begin
        rem_q <= rem_q - {3'd0, cpg};
        grp_q <= grp_q + 3'd1;
      end
    end
  end

  // ------------------------------------------------------------ region checks
  // Started in V_SEGL, after every earlier rule passed; its inputs are the
  // current-descriptor registers and registers written in V_RANGE and V_GRP,
  // stable until the next load.
  lsn_seq_region u_region (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (vst_q == V_SEGL),
      .nout_m1 (nout_m1),
      .np_m1   (np_m1),
      .nin_m1  (nin_m1),
      .khkw    (khkw_q),
      .ngrp_m1 (grp_q),
      .in_base ({cw[5][7:0], cw[4]}),
      .in_str  (cw[6]),
      .kbase   ({cw[11][7:0], cw[10]}),
      .kbytes  (kbytes),
      .ksz_v2  (ver2),
      .out_base({cw[13][7:0], cw[12]}),
      .out_str (cw[14]),
      .done    (rg_done),
      .in_bad  (rg_in_bad),
      .kb_bad  (rg_kb_bad),
      .out_bad (rg_out_bad)
  );

  // ------------------------------------------------------------ layer_cfg
  assign layer_cfg[LC_H_M1+:LC_H_M1_W]         = h_m1;
  assign layer_cfg[LC_W_M1+:LC_W_M1_W]         = w_m1;
  assign layer_cfg[LC_NIN_M1+:LC_NIN_M1_W]     = nin_m1;
  assign layer_cfg[LC_CPG_M1+:LC_CPG_M1_W]     = cpg_m1;
  assign layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W]   = grp_q;
  assign layer_cfg[LC_CPGL_M1+:LC_CPGL_M1_W]   = cpgl_m1_q;
  assign layer_cfg[LC_KH_M1+:LC_KH_M1_W]       = kh_m1;
  assign layer_cfg[LC_KW_M1+:LC_KW_M1_W]       = kw_m1;
  assign layer_cfg[LC_PADT+:LC_PADT_W]         = pad_t;
  assign layer_cfg[LC_PADB+:LC_PADB_W]         = pad_b;
  assign layer_cfg[LC_PADL+:LC_PADL_W]         = pad_l;
  assign layer_cfg[LC_PADR+:LC_PADR_W]         = pad_r;
  assign layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W]   = nout_m1;
  assign layer_cfg[LC_NP_M1+:LC_NP_M1_W]       = np_m1;
  assign layer_cfg[LC_CLOG2+:LC_CLOG2_W]       = clog2;
  assign layer_cfg[LC_SHIFT+:LC_SHIFT_W]       = shift;
  assign layer_cfg[LC_RELU+:LC_RELU_W]         = w_ctrl[LSN_DC_RELU];
  assign layer_cfg[LC_POOL+:LC_POOL_W]         = c_pool;
  assign layer_cfg[LC_POOLC+:LC_POOLC_W]       = poolc_q;
  // VERSION 0x02 fields: zero in a VERSION 0x01 descriptor that passed
  assign layer_cfg[LC_INT8+:LC_INT8_W]         = c_int8;
  assign layer_cfg[LC_WCOMP+:LC_WCOMP_W]       = w_ctrl[LSN_DC_WCOMP];
  assign layer_cfg[LC_HCV_M1+:LC_HCV_M1_W]     = hcv_m1_q[9:0];
  assign layer_cfg[LC_WCV_M1+:LC_WCV_M1_W]     = wcv_m1_q[9:0];
  assign layer_cfg[LC_HO_M1+:LC_HO_M1_W]       = ho_m1_q;
  assign layer_cfg[LC_WO_M1+:LC_WO_M1_W]       = wo_m1_q;
  assign layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W]   = ho_m1_q;
  assign layer_cfg[LC_KHKW+:LC_KHKW_W]         = khkw_q;
  assign layer_cfg[LC_SEGF+:LC_SEGF_W]         = segf_q;
  assign layer_cfg[LC_SEGL+:LC_SEGL_W]         = segl_q;
  assign layer_cfg[LC_IN_BASE+:LC_IN_BASE_W]   = {cw[5][7:0], cw[4]};
  assign layer_cfg[LC_IN_STR+:LC_IN_STR_W]     = cw[6];
  assign layer_cfg[LC_KBASE+:LC_KBASE_W]       = {cw[11][7:0], cw[10]};
  assign layer_cfg[LC_OUT_BASE+:LC_OUT_BASE_W] = {cw[13][7:0], cw[12]};
  assign layer_cfg[LC_OUT_STR+:LC_OUT_STR_W]   = cw[14];
  assign layer_cfg[LC_TAG+:LC_TAG_W]           = d_tag;
  assign layer_cfg[LC_KBYTES+:LC_KBYTES_W]     = kbytes;

endmodule
