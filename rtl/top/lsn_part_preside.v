// ----------------------------------------------------------------------------
// lsn_part_preside: the PRE side (partitions page, PRE side), no layout and
// no logic of its own: lsn_part_kload, one lsn_part_pcol per slice (slice
// index tied here), lsn_part_pred, lsn_part_pact and lsn_part_penc,
// connected by wires. Its ports are those of the former PRE partition;
// every output leaves a flop of one of the five (mbist_rdata and
// inj_done_pre: lsn_part_pact's).
// Latency and handshakes: those of the five partitions; the host side's
// copies of the control pulses fan out to all of them, its MBIST bus copy to
// lsn_part_kload; the column partitions and lsn_part_pact register their own
// MBIST copies from the block's port (partitions page, MBIST bus copies).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_preside #(
    parameter integer LCW       = 409,                          // LC_W of lsn_defs.vh
    parameter integer PCW       = 140,                          // PC_W of lsn_defs.vh
    parameter integer AXI_DW    = `LSN_AXI_DW,
    parameter integer C         = `LSN_NUM_SLICES,
    parameter integer KB_AW     = $clog2(`LSN_KB_WORDS),
    parameter integer C_W       = (C > 1) ? $clog2(C) : 1,
    // bias-file event address bits that cross: the entry index
    parameter integer BIAS_EA_W = $clog2(`LSN_NUM_SLICES) + 5,
    // PRE SEC-DED event address bits that cross: {slice, unit, RAM, word}
    parameter integer PRE_EA_W  = $clog2(`LSN_NUM_SLICES) + 9
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // control (this partition's copies)
    input  wire [      LCW-1:0] layer_cfg,
    input  wire [      PCW-1:0] pass_cfg,
    input  wire                 layer_start,
    input  wire                 pass_start,
    input  wire                 flush,
    // kernel-pass command (this partition's copy of kp_start, seq's registers)
    input  wire                 kp_start,
    input  wire [          7:0] kp_np_m1,
    input  wire                 kp_half,
    input  wire                 kp_last,
    // kernel stream from the host side
    input  wire                 kd_valid,
    output wire                 kd_ready,
    input  wire [   AXI_DW-1:0] kd_data,
    input  wire                 kd_last,
    input  wire                 kd_gen,
    input  wire                 kd_clr,             // sender's clear (host-side flush copy)
    output wire                 kd_stop,
    // word stream to the host side
    output wire                 wd_valid,
    input  wire                 wd_ready,
    output wire [        127:0] wd_words,
    output wire [          3:0] wd_count,
    output wire                 wd_last,
    // kernel-write bus copies and kernel state, one per slice
    output wire [        C-1:0] slc_kw_valid,
    output wire [    C*C_W-1:0] slc_kw_slice,
    output wire [     C*16-1:0] slc_kw_be,
    output wire [  C*KB_AW-1:0] slc_kw_addr,
    output wire [        C-1:0] slc_kwr_half,
    output wire [    C*256-1:0] slc_kw_data,
    output wire [        C-1:0] slc_kl_pass_done,
    // column hand-off from the slices
    input  wire [        C-1:0] slc_hand_valid,
    input  wire [ C*16*128-1:0] slc_hand_data,      // LSN_HAND_W bits per MAC block
    output wire [        C-1:0] slc_credit_ret,
    // status levels to seq
    output wire                 kl_pass_done,
    output wire                 pre_pass_done,
    output wire [         31:0] kl_kernel_crc,
    output wire [         31:0] kl_kend,
    output wire                 pre_idle,
    // kernel blob format event
    output wire                 kf_ev,
    output wire [         39:0] kf_addr,
    // error event and injection
    output wire                 bias_par_ev,
    output wire [BIAS_EA_W-1:0] bias_par_addr,
    input  wire                 inj_par_bias,
    output wire                 inj_par_done_bias,
    input  wire                 par_once,
    // PRE SEC-DED events and injection (column buffers, chunk FIFO)
    output wire                 pre_ce_ev,
    output wire [ PRE_EA_W-1:0] pre_ce_addr,
    output wire                 pre_ue_ev,
    output wire [ PRE_EA_W-1:0] pre_ue_addr,
    input  wire [          1:0] inj_ecc_pre,
    output wire                 inj_done_pre,
    input  wire                 inj_once,
    // test: PRE's RAMs; the host side's bus copy (the kernel loader's) and the
    // block's MBIST port {wdata, we, addr, id, en} with PORT_ENABLE
    input  wire                 scan_en,
    input  wire [        169:0] mb_port,            // LSN_HB_MB_W
    input  wire                 mb_port_enable,
    input  wire                 mbist_en,
    input  wire [          7:0] mbist_id,
    input  wire [         15:0] mbist_addr,
    input  wire                 mbist_we,
    input  wire [        143:0] mbist_wdata,
    output wire [        143:0] mbist_rdata,
    // performance and progress
    output wire                 stall_output,
    output wire                 stall_kernel,
    output wire                 pre_progress
);

  `include "lsn_defs.vh"

  localparam integer SLC_HW = 16 * LSN_HAND_W;  // column hand-off of one slice

  generate
    if (LCW != LC_W || PCW != PC_W || AXI_DW != LSN_AXI_DW || C != LSN_C ||
        KB_AW != LSN_KB_AW || BIAS_EA_W != LSN_C_W + 5 || PRE_EA_W != LSN_C_W + 9) begin : g_bad
      $error("lsn_part_preside: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // PRE side: links between its partitions (partitions page, PRE side)
  wire                   pre_rc_valid;
  wire [  LSN_C_W+1-1:0] pre_rc_g;
  wire                   pre_rc_row;
  wire [            1:0] pre_rc_ptr;
  wire                   pre_rc_consume;
  wire                   pre_wr_cycle;
  wire [LSN_C*16*32-1:0] pre_col_data;
  wire [    LSN_C*4-1:0] pre_col_ce;
  wire [    LSN_C*4-1:0] pre_col_ue;
  wire [  LSN_C*144-1:0] pre_col_mbist_rdata;
  wire                   pre_br_valid;
  wire [  LSN_C_W+1-1:0] pre_br_grp;
  wire [            4:0] pre_br_cnt;
  wire                   pre_br_bank;
  wire [      16*32-1:0] pre_bias_rd;
  wire [          143:0] kl_mbist_rdata;
  wire                   kl_idle;
  wire                   kl_progress;
  wire                   pre_ux_valid;
  wire [      16*32-1:0] pre_ux_acc;
  wire [LSN_C_W+1+9-1:0] pre_ux_tag;
  wire                   pre_ck_slot_ret;
  wire                   pre_act_ce_ev;
  wire [   PRE_EA_W-1:0] pre_act_ce_addr;
  wire                   pre_act_ue_ev;
  wire [   PRE_EA_W-1:0] pre_act_ue_addr;
  wire                   pact_idle;
  wire                   pre_cx_valid;
  wire                   pre_cx_ready;
  wire [          262:0] pre_cx_data;
  wire                   penc_last_acc;
  wire                   penc_idle;
  wire                   penc_stall;
  wire                   penc_progress;

  // ------------------------------------------------------------------ PRE side
  // The host side's PRE copies of the control pulses and of the MBIST bus
  // fan out to the five kinds (partitions page, PRE side).
  lsn_part_kload #(
      .LCW      (LCW),
      .PCW      (PCW),
      .AXI_DW   (AXI_DW),
      .C        (LSN_C),
      .KB_AW    (KB_AW),
      .BIAS_EA_W(BIAS_EA_W),
      .GW       (LSN_C_W + 1)
  ) u_part_kload (
      .clk              (clk),
      .rst_n            (rst_n),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .layer_start      (layer_start),
      .pass_start       (pass_start),
      .flush            (flush),
      .kp_start         (kp_start),
      .kp_np_m1         (kp_np_m1),
      .kp_half          (kp_half),
      .kp_last          (kp_last),
      .kd_valid         (kd_valid),
      .kd_ready         (kd_ready),
      .kd_data          (kd_data),
      .kd_last          (kd_last),
      .kd_gen           (kd_gen),
      .kd_clr           (kd_clr),
      .kd_stop          (kd_stop),
      .slc_kw_valid     (slc_kw_valid),
      .slc_kw_slice     (slc_kw_slice),
      .slc_kw_be        (slc_kw_be),
      .slc_kw_addr      (slc_kw_addr),
      .slc_kwr_half     (slc_kwr_half),
      .slc_kw_data      (slc_kw_data),
      .slc_kl_pass_done (slc_kl_pass_done),
      .kl_pass_done     (kl_pass_done),
      .kl_kernel_crc    (kl_kernel_crc),
      .kl_kend          (kl_kend),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .br_valid         (pre_br_valid),
      .br_grp           (pre_br_grp),
      .br_cnt           (pre_br_cnt),
      .br_bank          (pre_br_bank),
      .bias_rd          (pre_bias_rd),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
      .par_once         (par_once),
      .scan_en          (scan_en),
      .mbist_en         (mbist_en),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (kl_mbist_rdata),
      .stall_kernel     (stall_kernel),
      .kl_idle_out      (kl_idle),
      .kl_progress      (kl_progress)
  );

  genvar p;
  generate
    for (p = 0; p < LSN_C; p = p + 1) begin : g_pcol
      localparam [LSN_C_W-1:0] PIDX = p;

      lsn_part_pcol #(
          .LCW(LCW),
          .PCW(PCW),
          .C  (LSN_C),
          .SW (LSN_C_W),
          .GW (LSN_C_W + 1)
      ) u_part_pcol (
          .clk           (clk),
          .rst_n         (rst_n),
          .slice_idx     (PIDX),
          .layer_cfg     (layer_cfg),
          .pass_cfg      (pass_cfg),
          .pass_start    (pass_start),
          .flush         (flush),
          .slc_hand_valid(slc_hand_valid),
          .hand_data     (slc_hand_data[p*SLC_HW+:SLC_HW]),
          .rc_valid      (pre_rc_valid),
          .rc_g          (pre_rc_g),
          .rc_row        (pre_rc_row),
          .rc_ptr        (pre_rc_ptr),
          .rc_consume    (pre_rc_consume),
          .wr_cycle      (pre_wr_cycle),
          .col_data      (pre_col_data[p*512+:512]),
          .col_ce        (pre_col_ce[p*4+:4]),
          .col_ue        (pre_col_ue[p*4+:4]),
          .inj_ecc_pre   (inj_ecc_pre),
          .inj_once      (inj_once),
          .scan_en       (scan_en),
          .mb_port       (mb_port),
          .mb_port_enable(mb_port_enable),
          .mbist_rdata   (pre_col_mbist_rdata[p*144+:144])
      );
    end
  endgenerate

  lsn_part_pred #(
      .LCW     (LCW),
      .PCW     (PCW),
      .C       (LSN_C),
      .GW      (LSN_C_W + 1),
      .PRE_EA_W(PRE_EA_W)
  ) u_part_pred (
      .clk           (clk),
      .rst_n         (rst_n),
      .layer_cfg     (layer_cfg),
      .pass_cfg      (pass_cfg),
      .pass_start    (pass_start),
      .flush         (flush),
      .slc_hand_valid(slc_hand_valid),
      .slc_credit_ret(slc_credit_ret),
      .rc_valid      (pre_rc_valid),
      .rc_g          (pre_rc_g),
      .rc_row        (pre_rc_row),
      .rc_ptr        (pre_rc_ptr),
      .rc_consume    (pre_rc_consume),
      .col_data      (pre_col_data),
      .col_ce        (pre_col_ce),
      .col_ue        (pre_col_ue),
      .br_valid      (pre_br_valid),
      .br_grp        (pre_br_grp),
      .br_cnt        (pre_br_cnt),
      .br_bank       (pre_br_bank),
      .bias_rd       (pre_bias_rd),
      .ux_valid      (pre_ux_valid),
      .ux_acc        (pre_ux_acc),
      .ux_tag        (pre_ux_tag),
      .ck_slot_ret   (pre_ck_slot_ret),
      .act_ce_ev     (pre_act_ce_ev),
      .act_ce_addr   (pre_act_ce_addr),
      .act_ue_ev     (pre_act_ue_ev),
      .act_ue_addr   (pre_act_ue_addr),
      .pact_idle     (pact_idle),
      .penc_last_acc (penc_last_acc),
      .penc_idle     (penc_idle),
      .penc_stall    (penc_stall),
      .penc_progress (penc_progress),
      .kl_idle       (kl_idle),
      .kl_progress   (kl_progress),
      .pre_pass_done (pre_pass_done),
      .pre_idle      (pre_idle),
      .pre_ce_ev     (pre_ce_ev),
      .pre_ce_addr   (pre_ce_addr),
      .pre_ue_ev     (pre_ue_ev),
      .pre_ue_addr   (pre_ue_addr),
      .stall_output  (stall_output),
      .pre_progress  (pre_progress)
  );

  lsn_part_pact #(
      .LCW     (LCW),
      .C       (LSN_C),
      .GW      (LSN_C_W + 1),
      .PRE_EA_W(PRE_EA_W)
  ) u_part_pact (
      .clk            (clk),
      .rst_n          (rst_n),
      .layer_cfg      (layer_cfg),
      .flush          (flush),
      .slc_hand_valid (slc_hand_valid),
      .ux_valid       (pre_ux_valid),
      .ux_acc         (pre_ux_acc),
      .ux_tag         (pre_ux_tag),
      .ck_slot_ret    (pre_ck_slot_ret),
      .act_ce_ev      (pre_act_ce_ev),
      .act_ce_addr    (pre_act_ce_addr),
      .act_ue_ev      (pre_act_ue_ev),
      .act_ue_addr    (pre_act_ue_addr),
      .pact_idle      (pact_idle),
      .wr_cycle       (pre_wr_cycle),
      .cx_valid       (pre_cx_valid),
      .cx_ready       (pre_cx_ready),
      .cx_data        (pre_cx_data),
      .inj_ecc_pre    (inj_ecc_pre),
      .inj_done_pre   (inj_done_pre),
      .inj_once       (inj_once),
      .scan_en        (scan_en),
      .mb_port        (mb_port),
      .mb_port_enable (mb_port_enable),
      .col_mbist_rdata(pre_col_mbist_rdata),
      .kl_mbist_rdata (kl_mbist_rdata),
      .mbist_rdata    (mbist_rdata)
  );

  lsn_part_penc #(
      .LCW(LCW)
  ) u_part_penc (
      .clk          (clk),
      .rst_n        (rst_n),
      .layer_cfg    (layer_cfg),
      .flush        (flush),
      .cx_valid     (pre_cx_valid),
      .cx_ready     (pre_cx_ready),
      .cx_data      (pre_cx_data),
      .wd_valid     (wd_valid),
      .wd_ready     (wd_ready),
      .wd_words     (wd_words),
      .wd_count     (wd_count),
      .wd_last      (wd_last),
      .penc_last_acc(penc_last_acc),
      .penc_idle    (penc_idle),
      .penc_stall   (penc_stall),
      .penc_progress(penc_progress)
  );

endmodule
