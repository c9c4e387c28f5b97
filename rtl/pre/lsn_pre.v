// ----------------------------------------------------------------------------
// lsn_pre: PRE, partial-sum reduction, bias, rescale, ReLU, 2x2 max-pool and
// the 16-pixel output encoder (unit 10; the PRE page).
//
// Function: takes one output column per active slice (CREDITS credits per
//           slice; both accumulator sets of each MAC block), sums the K
//           partials of each map, adds the bias, rounds, shifts, saturates
//           (int16, or int8 in INT8 mode), applies ReLU and pooling, and
//           encodes the stored rows (INT8: two values per word) into bundles
//           of up to 8 words. RAMs: lsn_ram_1r1w. A unit is 16 maps of one
//           conv row: unit group g = map group (INT16) or half g & 1 of
//           slice group g >> 1 (INT8).
// Pipeline: s0 schedule and column-buffer read, s1 SRAM and lane select, s2
//           SEC-DED decode, s3..s2+LV reduction (LV = log2(C)), bias add,
//           rounding add, shift/saturate/ReLU, pool -> chunk FIFO, output
//           path. One unit (16 values) per cycle, 8 output words per cycle.
// Handshakes: hand-off with credits; wd_* valid/ready; pre_pass_done from
//           the cycle after the wd_last bundle is accepted and every column
//           is consumed, to pass_start; flush clears all. Events from flops.
// ----------------------------------------------------------------------------
module lsn_pre #(
    parameter integer LCW         = 409,              // LC_W of lsn_defs.vh
    parameter integer PCW         = 140,              // PC_W of lsn_defs.vh
    parameter integer C           = `LSN_NUM_SLICES,
    parameter integer CHUNK_DEPTH = 32,               // chunk FIFO entries
    parameter integer CREDITS     = 4,                // column buffers per slice
    parameter integer CB_DEPTH    = 32,               // column-buffer RAM words
    parameter integer BIAS_DEPTH  = 128               // bias bank words
) (
    input  wire                clk,
    input  wire                rst_n,
    // sequencer
    input  wire                flush,
    input  wire [     LCW-1:0] layer_cfg,
    input  wire [     PCW-1:0] pass_cfg,
    input  wire                pass_start,
    output wire                pre_pass_done,
    output wire                pre_idle,
    // column hand-off from the slices
    input  wire [       C-1:0] hand_valid,
    input  wire [C*16*128-1:0] hand_data,      // LSN_HAND_W bits per MAC block
    output wire [       C-1:0] credit_ret,
    // bias write from lsn_kmem_loader
    input  wire                bias_valid,
    input  wire [         7:0] bias_base,      // entry of bias_data word 0 (up to 2M-1)
    input  wire                bias_bank,      // bias bank written
    input  wire [         3:0] bias_be,
    input  wire [       127:0] bias_data,
    // word bundles to lsn_wdma
    output wire                wd_valid,
    input  wire                wd_ready,
    output wire [       127:0] wd_words,
    output wire [         3:0] wd_count,
    output wire                wd_last,
    // safety
    output wire                par_ev,
    output wire [        39:0] par_addr,
    input  wire                inj_par,
    output wire                inj_par_done,
    output wire                ecc_ce_ev,
    output wire [        39:0] ecc_ce_addr,
    output wire                ecc_ue_ev,
    output wire [        39:0] ecc_ue_addr,
    input  wire [         1:0] inj_ecc,
    output wire                inj_ecc_done,
    output wire                stall_output,
    // test
    input  wire                scan_en,
    input  wire                mbist_en,
    input  wire [         7:0] mbist_id,
    input  wire [        15:0] mbist_addr,
    input  wire                mbist_we,
    input  wire [       143:0] mbist_wdata,
    output wire [       143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer QW = $clog2(C);  // slice-group index width
  localparam integer GW = QW + 1;  // unit-group index width (2C groups in INT8 mode)
  localparam integer NV = 16;  // values per unit
  // unit tag through reduce and rescale: {pass_end, row_end, cnt, last, first, g}
  localparam integer TG_G = 0;
  localparam integer TG_FIRST = GW;
  localparam integer TG_LAST = GW + 1;
  localparam integer TG_CNT = GW + 2;
  localparam integer TG_ROWEND = GW + 7;
  localparam integer TG_PASSEND = GW + 8;
  localparam integer TAG_W = GW + 9;
  // chunk FIFO entry: {pass_end, row_end, cnt, 16 pixels}
  localparam integer CK_VAL = 0;
  localparam integer CK_CNT = NV * 16;
  localparam integer CK_ROWEND = CK_CNT + 5;
  localparam integer CK_PASSEND = CK_ROWEND + 1;
  localparam integer CK_W = CK_PASSEND + 1;
  localparam integer LV = $clog2(C);  // tree levels
  localparam integer PW = $clog2(CREDITS);  // column-buffer pointer width
  localparam integer EA_W = 9 + LSN_C_W;  // SEC-DED event address bits

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0) begin : g_bad_c
      $error("lsn_pre: C must be 2, 4 or 8");
    end
    if (C != LSN_C) begin : g_bad_cfg
      $error("lsn_pre: C must equal LSN_NUM_SLICES");
    end
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_pre: LCW/PCW differ from LC_W/PC_W");
    end
    if (LSN_HAND_W != 128) begin : g_bad_hand
      $error("lsn_pre: the hand-off must carry 128 bits per MAC block");
    end
    if (CK_W != 263) begin : g_bad_ck
      $error("lsn_pre: the chunk FIFO word must be 263 bits");
    end
    // lsn_ctrl starts every slice with CRED_MAX = 4 credits
    if (CREDITS != LSN_PRE_CREDITS) begin : g_bad_credits
      $error("lsn_pre: CREDITS must equal the controllers' CRED_MAX (4)");
    end
  endgenerate

  // ------------------------------------------------------------ configuration
  wire    [           1:0] cfg_clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire    [           4:0] cfg_shift = layer_cfg[LC_SHIFT+:LC_SHIFT_W];
  wire                     cfg_relu = layer_cfg[LC_RELU];
  wire                     cfg_pool = layer_cfg[LC_POOL];
  wire                     cfg_int8 = layer_cfg[LC_INT8];
  wire    [           9:0] cfg_hcv_m1 = layer_cfg[LC_HCV_M1+:LC_HCV_M1_W];
  wire    [           9:0] cfg_wcv_m1 = layer_cfg[LC_WCV_M1+:LC_WCV_M1_W];
  wire    [           9:0] cfg_ho_m1 = layer_cfg[LC_HO_M1+:LC_HO_M1_W];
  wire    [           9:0] cfg_wo_m1 = layer_cfg[LC_WO_M1+:LC_WO_M1_W];
  wire    [           9:0] cfg_nstr_m1 = layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W];
  wire    [LC_NP_M1_W-1:0] cfg_np_m1 = pass_cfg[PC_NP_M1+:PC_NP_M1_W];

  // the other fields of the buses are for other units; NP_M1 bits above
  // 4+QW (INT16) or 4+GW (INT8) are zero once the descriptor passed
  // validation (Np' <= M/K or 2M/K) and are not used
  wire                     unused_cfg = &{1'b0, layer_cfg, pass_cfg, cfg_np_m1};

  // pass-derived values, registered at pass_start (pass_cfg is valid then)
  reg     [        GW-1:0] g_last_q;
  reg     [           4:0] cnt_last_q;
  reg     [         C-1:0] active_q;
  reg     [         C-1:0] active_d;

  integer                  s;

  // slice s is active iff its slice group q = s >> CLUSTER_LOG2 holds a map
  // of the pass: 16q < Np' (INT16) or 32q < Np' (INT8)
  always @(*) begin
    for (s = 0; s < C; s = s + 1) begin
      active_d[s] = ((s[QW-1:0] >> cfg_clog2) <= (cfg_int8 ? cfg_np_m1[5+:QW] : cfg_np_m1[4+:QW]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_last_q   <= {GW{1'b0}};
      cnt_last_q <= 5'd0;
      active_q   <= {C{1'b0}};
    end else if (flush) begin
      active_q <= {C{1'b0}};
    end else if (pass_start) begin
      g_last_q   <= cfg_int8 ? cfg_np_m1[4+:GW] : {1'b0, cfg_np_m1[4+:QW]};
      cnt_last_q <= {1'b0, cfg_np_m1[3:0]} + 5'd1;
      active_q   <= active_d;
    end
  end

  // bias bank of the pass (next-pass prefetch writes the other one)
  reg khalf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      khalf_q <= 1'b0;
    end else if (flush) begin
      khalf_q <= 1'b0;
    end else if (pass_start) begin
      khalf_q <= pass_cfg[PC_KHALF];
    end
  end

  // ------------------------------------------------------------ s0: schedule, read
  wire               col_ready;
  wire               col_partial;
  wire               colbuf_empty;
  wire               consume;
  wire               chunk_pop;
  wire               iss_valid;
  wire [     GW-1:0] iss_g;
  wire               iss_row;
  wire               iss_first;
  wire               iss_last;
  wire [        4:0] iss_cnt;
  wire               iss_row_end;
  wire               iss_pass_end;
  wire               sched_running;
  wire               sched_ending;
  wire [C*NV*32-1:0] lane_data_s3;

  lsn_pre_sched #(
      .QW   (GW),
      .SLOTS(CHUNK_DEPTH)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .pass_start  (pass_start),
      .pool        (cfg_pool),
      .hcv_m1      (cfg_hcv_m1),
      .wcv_m1      (cfg_wcv_m1),
      .ho_m1       (cfg_ho_m1),
      .wo_m1       (cfg_wo_m1),
      .nstr_m1     (cfg_nstr_m1),
      .q_last      (g_last_q),
      .cnt_last    (cnt_last_q),
      .col_ready   (col_ready),
      .consume     (consume),
      .chunk_pop   (chunk_pop),
      .iss_valid   (iss_valid),
      .iss_q       (iss_g),
      .iss_row     (iss_row),
      .iss_first   (iss_first),
      .iss_last    (iss_last),
      .iss_cnt     (iss_cnt),
      .iss_row_end (iss_row_end),
      .iss_pass_end(iss_pass_end),
      .running     (sched_running),
      .ending      (sched_ending)
  );

  wire [      PW-1:0] cb_ptr;
  wire [C*16*137-1:0] cb_rdata;
  wire                cb_inj_done;
  wire [       143:0] cb_mbist_rdata;

  lsn_pre_colbuf #(
      .C  (C),
      .GW (GW),
      .NCB(CREDITS),
      .CBD(CB_DEPTH)
  ) u_colbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush || pass_start),
      .flush      (flush),
      .clog2      (cfg_clog2),
      .int8       (cfg_int8),
      .active     (active_q),
      .hand_valid (hand_valid),
      .hand_data  (hand_data),
      .credit_ret (credit_ret),
      .rd_en      (iss_valid),
      .rd_g       (iss_g),
      .rd_row     (iss_row),
      .consume    (consume),
      .rd_ptr     (cb_ptr),
      .ram_rdata  (cb_rdata),
      .col_ready  (col_ready),
      .col_partial(col_partial),
      .empty      (colbuf_empty),
      .inj_ecc    (inj_ecc),
      .inj_done   (cb_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(cb_mbist_rdata)
  );

  // ------------------------------------------------------------ s1, s2: lane select, decode
  wire             valid_s3;
  wire [TAG_W-1:0] tag_s3;
  wire             cb_ce_ev;
  wire [ EA_W-1:0] cb_ce_addr;
  wire             cb_ue_ev;
  wire [ EA_W-1:0] cb_ue_addr;
  wire             cb_busy;

  lsn_pre_coldec #(
      .C    (C),
      .GW   (GW),
      .PW   (PW),
      .TAG_W(TAG_W),
      .EA_W (EA_W)
  ) u_coldec (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .clog2    (cfg_clog2),
      .int8     (cfg_int8),
      .in_valid (iss_valid),
      .in_g     (iss_g),
      .in_row   (iss_row),
      .in_ptr   (cb_ptr),
      .in_tag   ({iss_pass_end, iss_row_end, iss_cnt, iss_last, iss_first, iss_g}),
      .ram_rdata(cb_rdata),
      .out_valid(valid_s3),
      .out_data (lane_data_s3),
      .out_tag  (tag_s3),
      .ce_ev    (cb_ce_ev),
      .ce_addr  (cb_ce_addr),
      .ue_ev    (cb_ue_ev),
      .ue_addr  (cb_ue_addr),
      .busy     (cb_busy)
  );

  // ------------------------------------------------------------ s3..s2+LV: reduction
  wire             red_pre_valid;
  wire [TAG_W-1:0] red_pre_tag;
  wire             red_valid;
  wire [NV*32-1:0] red_sum;
  wire [TAG_W-1:0] red_tag;
  wire             red_busy;

  lsn_pre_reduce #(
      .C    (C),
      .TAG_W(TAG_W)
  ) u_reduce (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .in_valid (valid_s3),
      .in_data  (lane_data_s3),
      .in_tag   (tag_s3),
      .pre_valid(red_pre_valid),
      .pre_tag  (red_pre_tag),
      .out_valid(red_valid),
      .out_sum  (red_sum),
      .out_tag  (red_tag),
      .busy     (red_busy)
  );

  // biases of group q: requested with the unit in s0, registered so that
  // they line up with red_sum in the bias-add stage s3+LV
  wire [NV*32-1:0] bias_rd;
  wire [    143:0] bias_mbist_rdata;

  lsn_pre_biasrf #(
      .M    (2 * LSN_M),
      .GW   (GW),
      .DEPTH(BIAS_DEPTH),
      .LEAD (LV + 3)
  ) u_biasrf (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (flush),
      .bias_valid  (bias_valid),
      .bias_base   (bias_base),
      .bias_bank   (bias_bank),
      .bias_be     (bias_be),
      .bias_data   (bias_data),
      .inj_par     (inj_par),
      .inj_par_done(inj_par_done),
      .req_valid   (iss_valid),
      .req_grp     (iss_g),
      .req_cnt     (iss_cnt),
      .req_bank    (khalf_q),
      .rd_data     (bias_rd),
      .par_ev      (par_ev),
      .par_addr    (par_addr),
      .scan_en     (scan_en),
      .mbist_en    (mbist_en),
      .mbist_id    (mbist_id),
      .mbist_addr  (mbist_addr),
      .mbist_we    (mbist_we),
      .mbist_wdata (mbist_wdata),
      .mbist_rdata (bias_mbist_rdata)
  );

  // ------------------------------------------------------------ rescale
  wire             rsc_valid;
  wire [NV*16-1:0] rsc_val;
  wire [TAG_W-1:0] rsc_tag;
  wire             rsc_busy;

  lsn_pre_rescale #(
      .TAG_W(TAG_W)
  ) u_rescale (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .shift    (cfg_shift),
      .relu     (cfg_relu),
      .int8     (cfg_int8),
      .in_valid (red_valid),
      .in_sum   (red_sum),
      .in_bias  (bias_rd),
      .in_tag   (red_tag),
      .out_valid(rsc_valid),
      .out_val  (rsc_val),
      .out_tag  (rsc_tag),
      .busy     (rsc_busy)
  );

  // ------------------------------------------------------------ pool, chunk FIFO
  wire            ck_wr_valid;
  wire [CK_W-1:0] ck_wr_data;
  wire            ck_wr_ready;
  wire            ck_rd_valid;
  wire            ck_rd_ready;
  wire [CK_W-1:0] ck_rd_data;

  lsn_pre_pool #(
      .QW(GW)
  ) u_pool (
      .clk           (clk),
      .in_valid      (rsc_valid && !flush),
      .in_val        (rsc_val),
      .in_q          (rsc_tag[TG_G+:GW]),
      .in_first      (rsc_tag[TG_FIRST]),
      .in_last       (rsc_tag[TG_LAST]),
      .in_cnt        (rsc_tag[TG_CNT+:5]),
      .in_row_end    (rsc_tag[TG_ROWEND]),
      .in_pass_end   (rsc_tag[TG_PASSEND]),
      .chunk_valid   (ck_wr_valid),
      .chunk_val     (ck_wr_data[CK_VAL+:NV*16]),
      .chunk_cnt     (ck_wr_data[CK_CNT+:5]),
      .chunk_row_end (ck_wr_data[CK_ROWEND]),
      .chunk_pass_end(ck_wr_data[CK_PASSEND])
  );

  // never full on a write: the scheduler reserved the slot at issue
  wire            ck_idle;
  wire            ck_ce_ev;
  wire [EA_W-1:0] ck_ce_addr;
  wire            ck_ue_ev;
  wire [EA_W-1:0] ck_ue_addr;
  wire            ck_inj_done;
  wire [   143:0] ck_mbist_rdata;

  lsn_pre_ckfifo #(
      .DEPTH(CHUNK_DEPTH),
      .EA_W (EA_W)
  ) u_ckfifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush),
      .wr_valid   (ck_wr_valid),
      .wr_data    (ck_wr_data),
      .wr_ready   (ck_wr_ready),
      .rd_valid   (ck_rd_valid),
      .rd_ready   (ck_rd_ready),
      .rd_data    (ck_rd_data),
      .ce_ev      (ck_ce_ev),
      .ce_addr    (ck_ce_addr),
      .ue_ev      (ck_ue_ev),
      .ue_addr    (ck_ue_addr),
      .idle       (ck_idle),
      .inj_ecc    (inj_ecc),
      .inj_done   (ck_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(ck_mbist_rdata)
  );

  assign chunk_pop = ck_rd_valid && ck_rd_ready;

  // ------------------------------------------------------------ output path
  wire out_idle;

  lsn_pre_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush),
      .int8       (cfg_int8),
      .in_valid   (ck_rd_valid),
      .in_ready   (ck_rd_ready),
      .in_val     (ck_rd_data[CK_VAL+:NV*16]),
      .in_cnt     (ck_rd_data[CK_CNT+:5]),
      .in_row_end (ck_rd_data[CK_ROWEND]),
      .in_pass_end(ck_rd_data[CK_PASSEND]),
      .wd_valid   (wd_valid),
      .wd_ready   (wd_ready),
      .wd_words   (wd_words),
      .wd_count   (wd_count),
      .wd_last    (wd_last),
      .idle       (out_idle)
  );

  // ------------------------------------------------------------ status
  reg  last_sent_q;
  reg  pass_done_q;
  reg  stall_q;
  wire last_sent;

  // the pass is done when its last bundle is accepted and every column is
  // consumed: columns that feed no stored pixel (cut stripe or column
  // without POOL_CEIL) may still arrive after the last word
  assign last_sent = last_sent_q || (wd_valid && wd_ready && wd_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sent_q <= 1'b0;
      pass_done_q <= 1'b0;
      stall_q     <= 1'b0;
    end else begin
      if (flush || pass_start) begin
        last_sent_q <= 1'b0;
        pass_done_q <= 1'b0;
      end else begin
        last_sent_q <= last_sent;
        // done in the cycle of the last column's credit_ret at the latest
        if (last_sent && (!sched_running || sched_ending)) begin
          pass_done_q <= 1'b1;
        end
      end
      // a column waits for its partner lanes, or a bundle waits for wdma
      stall_q <= (sched_running && col_partial) || (wd_valid && !wd_ready);
    end
  end

  assign pre_pass_done = pass_done_q;
  assign stall_output = stall_q;
  assign pre_idle      = !sched_running && colbuf_empty && !cb_busy && !valid_s3 && !red_busy
                       && !rsc_busy && ck_idle && out_idle;

  // ------------------------------------------------------------ SEC-DED events
  // one event per class and cycle; the column buffers' address before the
  // chunk FIFO's when both report in one cycle
  reg            ce_q;
  reg            ue_q;
  reg [EA_W-1:0] ce_addr_q;
  reg [EA_W-1:0] ue_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ce_q <= (cb_ce_ev || ck_ce_ev) && !flush;
      ue_q <= (cb_ue_ev || ck_ue_ev) && !flush;
    end
  end

  always @(posedge clk) begin
    if (cb_ce_ev || ck_ce_ev) ce_addr_q <= cb_ce_ev ? cb_ce_addr : ck_ce_addr;
    if (cb_ue_ev || ck_ue_ev) ue_addr_q <= cb_ue_ev ? cb_ue_addr : ck_ue_addr;
  end

  assign ecc_ce_ev    = ce_q;
  assign ecc_ce_addr  = {{(40 - EA_W) {1'b0}}, ce_addr_q};
  assign ecc_ue_ev    = ue_q;
  assign ecc_ue_addr  = {{(40 - EA_W) {1'b0}}, ue_addr_q};
  assign inj_ecc_done = cb_inj_done || ck_inj_done;
  assign mbist_rdata  = cb_mbist_rdata | ck_mbist_rdata | bias_mbist_rdata;

  // wr_ready is covered by the slot counter (checker: no write while full)
  wire unused_fifo = &{1'b0, ck_wr_ready};
  // the bias read has its own request line from s0
  wire unused_tag = &{1'b0, red_pre_valid, red_pre_tag};

endmodule
