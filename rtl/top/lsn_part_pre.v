// ----------------------------------------------------------------------------
// lsn_part_pre: the PRE partition (partitions page).
//
// lsn_pre and lsn_kmem_loader; the receiving skid buffer of the kernel
// stream ({kd_gen, kd_last, kd_data}) and the sending skid buffer of the word
// stream; one registered copy of the kernel-write bus (with its half) and of
// kl_pass_done per slice, in the same stage; kl_kend, kd_stop and the kernel
// format event from one flop each; the bias parity and SEC-DED injection filters.
// Latency: kernel stream in -> loader one cycle (skid); PRE -> word stream
// out one cycle (skid); loader kernel write -> slice one cycle; status
// levels, events, MBIST read data and performance bits one output flop.
// credit_ret leaves PRE's column buffers from their own flop, one per slice
// (cleared by flush), and goes to the port with no logic: no cycle is added
// to the credit loop, which the output rate of 1x1 layers depends on.
// Handshakes: kd_* and wd_* are valid/ready, every link output from a flop
// (lsn_skid_buf drives valid, payload and ready from flops); the column
// hand-off is credit based.
// Clear: the skid buffers and kernel-write copies by this partition's window
// (LSN_BND_CLR_LEN from its flush); the kernel stream's receiver also by the
// window of kd_clr, the host-side flush that clears the sender a cycle earlier.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_pre #(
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
    // test: PRE's RAMs
    input  wire                 scan_en,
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

  localparam integer AW = 40;  // event address width
  localparam integer KD_W = AXI_DW + 2;  // {kd_gen, kd_last, kd_data}
  localparam integer WD_W = 128 + 4 + 1;  // {wd_last, wd_count, wd_words}

  generate
    if (LCW != LC_W || PCW != PC_W || AXI_DW != LSN_AXI_DW || C != LSN_C ||
        KB_AW != LSN_KB_AW) begin : g_bad_param
      $error("lsn_part_pre: parameters differ from lsn_defs.vh");
    end
    if (BIAS_EA_W != $clog2(LSN_C) + 5) begin : g_bad_ea
      $error("lsn_part_pre: the bias-file entry index differs from PRE's");
    end
    if (LSN_HAND_W != 128) begin : g_bad_hand
      $error("lsn_part_pre: the hand-off must carry 128 bits per MAC block");
    end
    if (PRE_EA_W != $clog2(LSN_C) + 9) begin : g_bad_pre_ea
      $error("lsn_part_pre: the PRE SEC-DED event address differs from PRE's");
    end
  endgenerate

  // ------------------------------------------------------------------ clear window
  wire clr_win;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(flush),
      .clr_win  (clr_win)
  );

  // The kernel stream's sender (host side) is cleared from the host-side
  // flush, one cycle before this partition's flush: its valid may fall one
  // cycle after kd_clr without a handshake. The receiver is cleared by the
  // window of kd_clr as well, so both ends of the link open their windows in
  // the same cycle; this partition's own window keeps the receiver empty up
  // to the end of the loader's flush.
  wire kd_clr_win;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_kd_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(kd_clr),
      .clr_win  (kd_clr_win)
  );

  // ------------------------------------------------------------------ kernel stream receiver
  wire              kl_kd_valid;
  wire              kl_kd_ready;
  wire [AXI_DW-1:0] kl_kd_data;
  wire              kl_kd_last;
  wire              kl_kd_gen;

  lsn_skid_buf #(
      .WIDTH(KD_W)
  ) u_kd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win | kd_clr_win),
      .in_valid (kd_valid),
      .in_ready (kd_ready),
      .in_data  ({kd_gen, kd_last, kd_data}),
      .out_valid(kl_kd_valid),
      .out_ready(kl_kd_ready),
      .out_data ({kl_kd_gen, kl_kd_last, kl_kd_data})
  );

  // ------------------------------------------------------------------ bias parity injection filter
  wire pre_inj_par;
  wire pre_inj_par_done;

  lsn_bnd_inj #(
      .W(1)
  ) u_inj_bias (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_par_bias),
      .once     (par_once),
      .done_out (inj_par_done_bias),
      .req_unit (pre_inj_par),
      .done_unit(pre_inj_par_done)
  );

  // ------------------------------------------------------------------ PRE SEC-DED injection filter
  wire [1:0] pre_inj_ecc;
  wire       pre_inj_ecc_done;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj_ecc (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_pre),
      .once     (inj_once),
      .done_out (inj_done_pre),
      .req_unit (pre_inj_ecc),
      .done_unit(pre_inj_ecc_done)
  );

  // ------------------------------------------------------------------ kernel loader
  wire             kw_valid;
  wire [  C_W-1:0] kw_slice;
  wire [     15:0] kw_be;
  wire [KB_AW-1:0] kw_addr;
  wire             kw_half;
  wire [    255:0] kw_data;
  wire             bias_valid;
  wire [      7:0] bias_base;
  wire [      3:0] bias_be;
  wire             bias_bank;
  wire [    127:0] bias_data;
  wire             kl_done;
  wire [     31:0] kl_crc;
  wire             kl_idle;
  wire             kl_stall;
  wire             kl_kd_stop;
  wire [     31:0] kl_kend_u;
  wire             kl_kf_ev;
  wire [     39:0] kl_kf_addr;

  lsn_kmem_loader #(
      .LCW   (LCW),
      .PCW   (PCW),
      .AXI_DW(AXI_DW),
      .C     (C),
      .KB_AW (KB_AW)
  ) u_kl (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .layer_start  (layer_start),
      .pass_start   (pass_start),
      .kp_start     (kp_start),
      .kp_np_m1     (kp_np_m1),
      .kp_half      (kp_half),
      .kp_last      (kp_last),
      .kd_valid     (kl_kd_valid),
      .kd_ready     (kl_kd_ready),
      .kd_data      (kl_kd_data),
      .kd_last      (kl_kd_last),
      .kd_gen       (kl_kd_gen),
      .kd_stop      (kl_kd_stop),
      .kw_valid     (kw_valid),
      .kw_slice     (kw_slice),
      .kw_be        (kw_be),
      .kw_addr      (kw_addr),
      .kw_half      (kw_half),
      .kw_data      (kw_data),
      .bias_valid   (bias_valid),
      .bias_base    (bias_base),
      .bias_be      (bias_be),
      .bias_bank    (bias_bank),
      .bias_data    (bias_data),
      .kl_pass_done (kl_done),
      .kl_kend      (kl_kend_u),
      .kl_kernel_crc(kl_crc),
      .kl_idle      (kl_idle),
      .stall_kernel (kl_stall),
      .kf_ev        (kl_kf_ev),
      .kf_addr      (kl_kf_addr)
  );

  // ------------------------------------------------------------------ PRE
  wire [ C-1:0] pre_credit_ret;
  wire          pre_wd_valid;
  wire          pre_wd_ready;
  wire [ 127:0] pre_wd_words;
  wire [   3:0] pre_wd_count;
  wire          pre_wd_last;
  wire          pre_done;
  wire          pre_unit_idle;
  wire          pre_par;
  wire [AW-1:0] pre_par_addr;
  wire          pre_stall;
  wire          pre_ce;
  wire [AW-1:0] pre_ce_addr_u;
  wire          pre_ue;
  wire [AW-1:0] pre_ue_addr_u;
  wire [ 143:0] pre_mbist_rdata;

  lsn_pre #(
      .LCW(LCW),
      .PCW(PCW),
      .C  (C)
  ) u_pre (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (pass_start),
      .pre_pass_done(pre_done),
      .pre_idle     (pre_unit_idle),
      .hand_valid   (slc_hand_valid),
      .hand_data    (slc_hand_data),
      .credit_ret   (pre_credit_ret),
      .bias_valid   (bias_valid),
      .bias_base    (bias_base),
      .bias_bank    (bias_bank),
      .bias_be      (bias_be),
      .bias_data    (bias_data),
      .wd_valid     (pre_wd_valid),
      .wd_ready     (pre_wd_ready),
      .wd_words     (pre_wd_words),
      .wd_count     (pre_wd_count),
      .wd_last      (pre_wd_last),
      .par_ev       (pre_par),
      .par_addr     (pre_par_addr),
      .inj_par      (pre_inj_par),
      .inj_par_done (pre_inj_par_done),
      .ecc_ce_ev    (pre_ce),
      .ecc_ce_addr  (pre_ce_addr_u),
      .ecc_ue_ev    (pre_ue),
      .ecc_ue_addr  (pre_ue_addr_u),
      .inj_ecc      (pre_inj_ecc),
      .inj_ecc_done (pre_inj_ecc_done),
      .stall_output (pre_stall),
      .scan_en      (scan_en),
      .mbist_en     (mbist_en),
      .mbist_id     (mbist_id),
      .mbist_addr   (mbist_addr),
      .mbist_we     (mbist_we),
      .mbist_wdata  (mbist_wdata),
      .mbist_rdata  (pre_mbist_rdata)
  );

  // ------------------------------------------------------------------ word stream sender
  lsn_skid_buf #(
      .WIDTH(WD_W)
  ) u_wd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (pre_wd_valid),
      .in_ready (pre_wd_ready),
      .in_data  ({pre_wd_last, pre_wd_count, pre_wd_words}),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data ({wd_last, wd_count, wd_words})
  );

  // ------------------------------------------------------------------ per-slice copies
  // The kernel-write bus and kl_pass_done are registered in the same stage,
  // so that a slice never sees the pass's kernels done before its last write.
  // A copy carries only the writes of its own slice.
  wire [C-1:0] kw_hit;
  reg  [C-1:0] kw_valid_q;
  reg  [C-1:0] kl_done_sl_q;

  genvar s;
  generate
    for (s = 0; s < C; s = s + 1) begin : g_copy
      localparam [C_W-1:0] SIDX = s[C_W-1:0];
      reg [  C_W-1:0] slice_q;
      reg [     15:0] be_q;
      reg [KB_AW-1:0] addr_q;
      reg             half_q;
      reg [    255:0] data_q;

      assign kw_hit[s] = kw_valid && (kw_slice == SIDX);

      always @(posedge clk) begin
        if (kw_hit[s]) begin
          slice_q <= kw_slice;
          be_q    <= kw_be;
          addr_q  <= kw_addr;
          half_q  <= kw_half;
          data_q  <= kw_data;
        end
      end

      assign slc_kw_slice[s*C_W+:C_W]    = slice_q;
      assign slc_kw_be[s*16+:16]         = be_q;
      assign slc_kw_addr[s*KB_AW+:KB_AW] = addr_q;
      assign slc_kwr_half[s]             = half_q;
      assign slc_kw_data[s*256+:256]     = data_q;
    end
  endgenerate

  // A clear window drops kernel writes on their way out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kw_valid_q   <= {C{1'b0}};
      kl_done_sl_q <= {C{1'b0}};
    end else begin
      kw_valid_q   <= kw_hit & {C{~clr_win}};
      kl_done_sl_q <= {C{kl_done}};
    end
  end

  assign slc_kw_valid     = kw_valid_q;
  assign slc_kl_pass_done = kl_done_sl_q;
  assign slc_credit_ret   = pre_credit_ret;

  // ------------------------------------------------------------------ output register
  reg kl_done_q;
  reg pre_done_q;
  reg [31:0] crc_q;
  reg [31:0] kend_q;
  reg kd_stop_q;
  reg kf_q;
  reg [39:0] kf_addr_q;
  reg idle_q;
  reg par_q;
  reg [BIAS_EA_W-1:0] par_addr_q;
  reg stall_output_q;
  reg stall_kernel_q;
  reg progress_q;

  wire          idle_d = pre_unit_idle && kl_idle && !kd_valid && !kl_kd_valid && !wd_valid &&
      !(|kw_valid_q);
  wire progress_d = (kl_kd_valid && kl_kd_ready) || (pre_wd_valid && pre_wd_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kl_done_q      <= 1'b0;
      pre_done_q     <= 1'b0;
      crc_q          <= 32'd0;
      kend_q         <= 32'd0;
      kd_stop_q      <= 1'b0;
      kf_q           <= 1'b0;
      idle_q         <= 1'b1;
      par_q          <= 1'b0;
      stall_output_q <= 1'b0;
      stall_kernel_q <= 1'b0;
      progress_q     <= 1'b0;
    end else begin
      kl_done_q      <= kl_done;
      pre_done_q     <= pre_done;
      crc_q          <= kl_crc;
      kend_q         <= kl_kend_u;
      kd_stop_q      <= kl_kd_stop;
      kf_q           <= kl_kf_ev;
      idle_q         <= idle_d;
      par_q          <= pre_par;
      stall_output_q <= pre_stall;
      stall_kernel_q <= kl_stall;
      progress_q     <= progress_d;
    end
  end

  // Event address, valid with its event: only the entry index crosses (the
  // host side zero-extends it), so that no port bit is a constant.
  wire unused_ea_bits = ^pre_par_addr[AW-1:BIAS_EA_W];

  always @(posedge clk) begin
    if (pre_par) par_addr_q <= pre_par_addr[BIAS_EA_W-1:0];
    if (kl_kf_ev) kf_addr_q <= kl_kf_addr;
  end

  // PRE SEC-DED events, their addresses (only the meaningful bits cross; the
  // host side zero-extends them) and the MBIST read data: one flop each
  reg pre_ce_q;
  reg pre_ue_q;
  reg [PRE_EA_W-1:0] pre_ce_addr_q;
  reg [PRE_EA_W-1:0] pre_ue_addr_q;
  reg [143:0] mbist_rdata_q;

  wire unused_pre_ea_bits = ^{pre_ce_addr_u[AW-1:PRE_EA_W], pre_ue_addr_u[AW-1:PRE_EA_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ce_q      <= 1'b0;
      pre_ue_q      <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      pre_ce_q      <= pre_ce;
      pre_ue_q      <= pre_ue;
      mbist_rdata_q <= pre_mbist_rdata;
    end
  end

  always @(posedge clk) begin
    if (pre_ce) pre_ce_addr_q <= pre_ce_addr_u[PRE_EA_W-1:0];
    if (pre_ue) pre_ue_addr_q <= pre_ue_addr_u[PRE_EA_W-1:0];
  end

  assign pre_ce_ev     = pre_ce_q;
  assign pre_ce_addr   = pre_ce_addr_q;
  assign pre_ue_ev     = pre_ue_q;
  assign pre_ue_addr   = pre_ue_addr_q;
  assign mbist_rdata   = mbist_rdata_q;

  assign kl_pass_done  = kl_done_q;
  assign pre_pass_done = pre_done_q;
  assign kl_kernel_crc = crc_q;
  assign kl_kend       = kend_q;
  assign kd_stop       = kd_stop_q;
  assign kf_ev         = kf_q;
  assign kf_addr       = kf_addr_q;
  assign pre_idle      = idle_q;
  assign bias_par_ev   = par_q;
  assign bias_par_addr = par_addr_q;
  assign stall_output  = stall_output_q;
  assign stall_kernel  = stall_kernel_q;
  assign pre_progress  = progress_q;

endmodule
