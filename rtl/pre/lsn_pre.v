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
//           slice group g >> 1 (INT8). The blocks are the ones the PRE-side
//           partitions hold: lsn_pre_colslice per slice, lsn_pre_red,
//           lsn_pre_act, lsn_pre_biasrf, lsn_pre_out (partitions page, PRE
//           side), with the partitions' registers between them.
// Pipeline: s0 schedule, s1 read command, s2 SRAM and decoder order, s3
//           SEC-DED decode, s4 lane select, s5..s4+LV reduction (LV =
//           log2(C)), bias add, the activation stage's receiving register,
//           rounding add, shift/saturate/ReLU, pool -> chunk FIFO, output
//           path. One unit (16 values) per cycle, 8 output words per cycle.
// Handshakes: hand-off with credits; wd_* valid/ready; pre_pass_done from
//           the cycle after the wd_last bundle is accepted and every column
//           is consumed, to pass_start; flush clears all. Events from two
//           flops each (the column RAMs' register, the activation stage's).
// ----------------------------------------------------------------------------
module lsn_pre #(
    parameter integer LCW         = 409,              // LC_W of lsn_defs.vh
    parameter integer PCW         = 140,              // PC_W of lsn_defs.vh
    parameter integer C           = `LSN_NUM_SLICES,
    parameter integer CHUNK_DEPTH = 32,               // chunk FIFO entries
    parameter integer CREDITS     = 4,                // column buffers per slice
    parameter integer CB_DEPTH    = 32,               // column-buffer RAM words
    parameter integer BIAS_DEPTH  = 128,              // bias bank words
    parameter integer POOL_DEPTH  = 32                // pool-state RAM words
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
  localparam integer LV = $clog2(C);  // tree levels
  localparam integer PW = $clog2(CREDITS);  // column-buffer pointer width
  localparam integer EA_W = 9 + LSN_C_W;  // SEC-DED event address bits
  localparam integer TAG_W = GW + 9;  // unit tag of lsn_pre_red
  localparam integer SLICE_W = 16 * LSN_HAND_W;  // one slice's hand-off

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
  endgenerate

  wire [           1:0] cfg_clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire                  cfg_int8 = layer_cfg[LC_INT8];
  wire [LC_NP_M1_W-1:0] cfg_np_m1 = pass_cfg[PC_NP_M1+:PC_NP_M1_W];

  // ------------------------------------------------------------ scheduler to chunk FIFO
  wire                  rc_valid;
  wire [        GW-1:0] rc_g;
  wire                  rc_row;
  wire [        PW-1:0] rc_ptr;
  wire                  rc_consume;
  wire [   C*16*32-1:0] col_data;
  wire [       C*4-1:0] col_ce;
  wire [       C*4-1:0] col_ue;
  wire                  br_valid;
  wire [        GW-1:0] br_grp;
  wire [           4:0] br_cnt;
  wire                  br_bank;
  wire [     16*32-1:0] bias_rd;
  wire                  ux_valid;
  wire [     16*32-1:0] ux_acc;
  wire [     TAG_W-1:0] ux_tag;
  wire                  ck_slot_ret;
  wire                  act_ce_ev;
  wire [      EA_W-1:0] act_ce_addr;
  wire                  act_ue_ev;
  wire [      EA_W-1:0] act_ue_addr;
  wire                  act_idle;
  wire                  ck_valid;
  wire                  ck_ready;
  wire [         262:0] ck_data;
  wire                  last_acc;
  wire                  red_idle;
  wire                  act_inj_wr;
  wire                  act_wr_cycle;
  wire                  col_stall;
  wire [      EA_W-1:0] ce_addr_u;
  wire [      EA_W-1:0] ue_addr_u;
  wire [         143:0] act_mbist_rdata;

  lsn_pre_red #(
      .LCW        (LCW),
      .PCW        (PCW),
      .C          (C),
      .CHUNK_DEPTH(CHUNK_DEPTH),
      .CREDITS    (CREDITS)
  ) u_red (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .layer_cfg  (layer_cfg),
      .pass_cfg   (pass_cfg),
      .pass_start (pass_start),
      .pass_done  (pre_pass_done),
      .idle       (red_idle),
      .hand_valid (hand_valid),
      .credit_ret (credit_ret),
      .rc_valid   (rc_valid),
      .rc_g       (rc_g),
      .rc_row     (rc_row),
      .rc_ptr     (rc_ptr),
      .rc_consume (rc_consume),
      .col_data   (col_data),
      .col_ce     (col_ce),
      .col_ue     (col_ue),
      .br_valid   (br_valid),
      .br_grp     (br_grp),
      .br_cnt     (br_cnt),
      .br_bank    (br_bank),
      .bias_rd    (bias_rd),
      .ux_valid   (ux_valid),
      .ux_acc     (ux_acc),
      .ux_tag     (ux_tag),
      .ck_slot_ret(ck_slot_ret),
      .last_acc   (last_acc),
      .act_ce_ev  (act_ce_ev),
      .act_ce_addr(act_ce_addr),
      .act_ue_ev  (act_ue_ev),
      .act_ue_addr(act_ue_addr),
      .ecc_ce_ev  (ecc_ce_ev),
      .ecc_ce_addr(ce_addr_u),
      .ecc_ue_ev  (ecc_ue_ev),
      .ecc_ue_addr(ue_addr_u),
      .col_stall  (col_stall)
  );

  // ------------------------------------------------------------ rescale, pool, chunk FIFO
  lsn_pre_act #(
      .LCW        (LCW),
      .C          (C),
      .TAG_W      (TAG_W),
      .CHUNK_DEPTH(CHUNK_DEPTH),
      .POOL_DEPTH (POOL_DEPTH)
  ) u_act (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .layer_cfg  (layer_cfg),
      .in_valid   (ux_valid),
      .in_acc     (ux_acc),
      .in_tag     (ux_tag),
      .ck_valid   (ck_valid),
      .ck_ready   (ck_ready),
      .ck_data    (ck_data),
      .ck_slot_ret(ck_slot_ret),
      .ecc_ce_ev  (act_ce_ev),
      .ecc_ce_addr(act_ce_addr),
      .ecc_ue_ev  (act_ue_ev),
      .ecc_ue_addr(act_ue_addr),
      .inj_ecc    (inj_ecc),
      .inj_wr     (act_inj_wr),
      .wr_cycle   (act_wr_cycle),
      .idle       (act_idle),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(act_mbist_rdata)
  );

  // ------------------------------------------------------------ column RAMs, one per slice
  wire [C*144-1:0] col_mbist_rdata;

  genvar gs;
  generate
    for (gs = 0; gs < C; gs = gs + 1) begin : g_col
      localparam [QW-1:0] SIDX = gs;

      lsn_pre_colslice #(
          .C  (C),
          .GW (GW),
          .NCB(CREDITS),
          .CBD(CB_DEPTH)
      ) u_col (
          .clk        (clk),
          .rst_n      (rst_n),
          .slice_idx  (SIDX),
          .flush      (flush),
          .pass_start (pass_start),
          .clog2      (cfg_clog2),
          .int8       (cfg_int8),
          .np_m1      (cfg_np_m1),
          .hand_valid (hand_valid[gs]),
          .hand_data  (hand_data[gs*SLICE_W+:SLICE_W]),
          .rc_valid   (rc_valid),
          .rc_g       (rc_g),
          .rc_row     (rc_row),
          .rc_ptr     (rc_ptr),
          .rc_consume (rc_consume),
          .col_data   (col_data[gs*512+:512]),
          .col_ce     (col_ce[gs*4+:4]),
          .col_ue     (col_ue[gs*4+:4]),
          .inj_ecc    (inj_ecc),
          .scan_en    (scan_en),
          .mbist_en   (mbist_en),
          .mbist_id   (mbist_id),
          .mbist_addr (mbist_addr),
          .mbist_we   (mbist_we),
          .mbist_wdata(mbist_wdata),
          .mbist_rdata(col_mbist_rdata[gs*144+:144])
      );
    end
  endgenerate

  // ------------------------------------------------------------ bias file
  wire [143:0] bias_mbist_rdata;

  lsn_pre_biasrf #(
      .M    (2 * LSN_M),
      .GW   (GW),
      .DEPTH(BIAS_DEPTH),
      .LEAD (LV + 4)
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
      .req_valid   (br_valid),
      .req_grp     (br_grp),
      .req_cnt     (br_cnt),
      .req_bank    (br_bank),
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

  // ------------------------------------------------------------ output path
  wire out_idle;

  lsn_pre_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush),
      .int8       (cfg_int8),
      .in_valid   (ck_valid),
      .in_ready   (ck_ready),
      .in_val     (ck_data[0+:256]),
      .in_cnt     (ck_data[256+:5]),
      .in_row_end (ck_data[261]),
      .in_pass_end(ck_data[262]),
      .wd_valid   (wd_valid),
      .wd_ready   (wd_ready),
      .wd_words   (wd_words),
      .wd_count   (wd_count),
      .wd_last    (wd_last),
      .idle       (out_idle)
  );

  assign last_acc = wd_valid && wd_ready && wd_last;

  // ------------------------------------------------------------ status, events
  reg stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      // a column waits for its partner lanes, or a bundle waits for wdma
      stall_q <= col_stall || (wd_valid && !wd_ready);
    end
  end

  reg     [143:0] mb_or;
  integer         m;

  always @(*) begin
    mb_or = act_mbist_rdata | bias_mbist_rdata;
    for (m = 0; m < C; m = m + 1) begin
      mb_or = mb_or | col_mbist_rdata[m*144+:144];
    end
  end

  assign stall_output = stall_q;
  assign pre_idle     = red_idle && act_idle && out_idle;
  assign ecc_ce_addr  = {{(40 - EA_W) {1'b0}}, ce_addr_u};
  assign ecc_ue_addr  = {{(40 - EA_W) {1'b0}}, ue_addr_u};
  // every SEC-DED write cycle of PRE: a hand-off of any slice, a chunk or a
  // pool-state write (the partitions compute the same term)
  assign inj_ecc_done = ((|hand_valid) || act_inj_wr) && (|inj_ecc) && !scan_en;
  assign mbist_rdata  = mb_or;

  // the pool stage's valid is for the partitions' injection filters
  wire unused_wr_cycle = &{1'b0, act_wr_cycle};

endmodule
