// ----------------------------------------------------------------------------
// lsn_part_kload: the kernel-loader partition of the PRE side (partitions
// page, PRE side).
//
// lsn_kmem_loader and PRE's bias file (lsn_pre_biasrf, written by the loader
// here, read by lsn_part_pred's registered requests); the kernel stream's
// receiving skid buffer; one registered copy of the kernel-write bus (with
// its half) and of kl_pass_done per slice, in the same stage; kl_kend,
// kd_stop, the kernel format event and the bias parity event from one flop
// each; the bias parity injection filter.
// Latency: kernel stream in -> loader one cycle (skid); loader kernel write
// -> slice one cycle; bias request -> bias words LEAD = LV + 4 cycles (the
// bias file's register); status levels, events and performance bits one
// output flop. mbist_rdata is the bias file's raw MBIST read data,
// unregistered (lsn_part_pact registers it; exempt from the
// registered-boundary rule).
// Handshakes: kd_* valid/ready, every link output from a flop (lsn_skid_buf);
// the bias request is a pipelined valid.
// Clear: the skid buffer and kernel-write copies by this partition's window;
// the kernel stream's receiver also by the window of kd_clr.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_kload #(
    parameter integer LCW       = 409,                          // LC_W of lsn_defs.vh
    parameter integer PCW       = 140,                          // PC_W of lsn_defs.vh
    parameter integer AXI_DW    = `LSN_AXI_DW,
    parameter integer C         = `LSN_NUM_SLICES,
    parameter integer KB_AW     = $clog2(`LSN_KB_WORDS),
    parameter integer C_W       = (C > 1) ? $clog2(C) : 1,
    // bias-file event address bits that cross: the entry index
    parameter integer BIAS_EA_W = $clog2(`LSN_NUM_SLICES) + 5,
    parameter integer GW        = $clog2(`LSN_NUM_SLICES) + 1   // PRE unit-group index width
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
    // kernel-write bus copies and kernel state, one per slice
    output wire [        C-1:0] slc_kw_valid,
    output wire [    C*C_W-1:0] slc_kw_slice,
    output wire [     C*16-1:0] slc_kw_be,
    output wire [  C*KB_AW-1:0] slc_kw_addr,
    output wire [        C-1:0] slc_kwr_half,
    output wire [    C*256-1:0] slc_kw_data,
    output wire [        C-1:0] slc_kl_pass_done,
    // status levels to seq
    output wire                 kl_pass_done,
    output wire [         31:0] kl_kernel_crc,
    output wire [         31:0] kl_kend,
    // kernel blob format event
    output wire                 kf_ev,
    output wire [         39:0] kf_addr,
    // bias file: requests of lsn_part_pred and the biases LEAD cycles later
    input  wire                 br_valid,
    input  wire [       GW-1:0] br_grp,
    input  wire [          4:0] br_cnt,
    input  wire                 br_bank,
    output wire [    16*32-1:0] bias_rd,
    // bias parity event and injection
    output wire                 bias_par_ev,
    output wire [BIAS_EA_W-1:0] bias_par_addr,
    input  wire                 inj_par_bias,
    output wire                 inj_par_done_bias,
    input  wire                 par_once,
    // test: the bias file's RAMs
    input  wire                 scan_en,
    input  wire                 mbist_en,
    input  wire [          7:0] mbist_id,
    input  wire [         15:0] mbist_addr,
    input  wire                 mbist_we,
    input  wire [        143:0] mbist_wdata,
    output wire [        143:0] mbist_rdata,        // raw (exempt)
    // performance and progress; levels to lsn_part_pred
    output wire                 stall_kernel,
    output wire                 kl_idle_out,        // nothing held, no load running
    output wire                 kl_progress         // a kernel beat taken
);
  `include "lsn_defs.vh"

  localparam integer KD_W = AXI_DW + 2;  // {kd_gen, kd_last, kd_data}
  localparam integer LV = $clog2(C);  // PRE's tree levels

  generate
    if (LCW != LC_W || PCW != PC_W || AXI_DW != LSN_AXI_DW || C != LSN_C ||
        KB_AW != LSN_KB_AW) begin : g_bad_param
      $error("lsn_part_kload: parameters differ from lsn_defs.vh");
    end
    if (BIAS_EA_W != $clog2(LSN_C) + 5 || GW != $clog2(LSN_C) + 1) begin : g_bad_ea
      $error("lsn_part_kload: the bias-file entry index or group width differs from PRE's");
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
  wire bf_inj_par;
  wire bf_inj_par_done;

  lsn_bnd_inj #(
      .W(1)
  ) u_inj_bias (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_par_bias),
      .once     (par_once),
      .done_out (inj_par_done_bias),
      .req_unit (bf_inj_par),
      .done_unit(bf_inj_par_done)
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

  // ------------------------------------------------------------------ bias file
  // The loader writes a pass's biases before kl_pass_done; the read requests
  // arrive registered from lsn_part_pred (its stage s1), so the file reads
  // LV + 4 cycles after the request to meet PRE's bias add (PRE page).
  wire        bf_par_ev;
  wire [39:0] bf_par_addr;

  lsn_pre_biasrf #(
      .M    (2 * LSN_M),
      .GW   (GW),
      .DEPTH(128),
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
      .inj_par     (bf_inj_par),
      .inj_par_done(bf_inj_par_done),
      .req_valid   (br_valid),
      .req_grp     (br_grp),
      .req_cnt     (br_cnt),
      .req_bank    (br_bank),
      .rd_data     (bias_rd),
      .par_ev      (bf_par_ev),
      .par_addr    (bf_par_addr),
      .scan_en     (scan_en),
      .mbist_en    (mbist_en),
      .mbist_id    (mbist_id),
      .mbist_addr  (mbist_addr),
      .mbist_we    (mbist_we),
      .mbist_wdata (mbist_wdata),
      .mbist_rdata (mbist_rdata)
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

  // ------------------------------------------------------------------ output register
  reg                  kl_done_q;
  reg  [         31:0] crc_q;
  reg  [         31:0] kend_q;
  reg                  kd_stop_q;
  reg                  kf_q;
  reg  [         39:0] kf_addr_q;
  reg                  idle_q;
  reg                  par_q;
  reg  [BIAS_EA_W-1:0] par_addr_q;
  reg                  stall_kernel_q;
  reg                  progress_q;

  // nothing held: the loader idle, no beat on the link or in the skid
  // buffer, no kernel write on its way to a slice
  wire                 idle_d = kl_idle && !kd_valid && !kl_kd_valid && !(|kw_valid_q);
  wire                 progress_d = kl_kd_valid && kl_kd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kl_done_q      <= 1'b0;
      crc_q          <= 32'd0;
      kend_q         <= 32'd0;
      kd_stop_q      <= 1'b0;
      kf_q           <= 1'b0;
      idle_q         <= 1'b1;
      par_q          <= 1'b0;
      stall_kernel_q <= 1'b0;
      progress_q     <= 1'b0;
    end else begin
      kl_done_q      <= kl_done;
      crc_q          <= kl_crc;
      kend_q         <= kl_kend_u;
      kd_stop_q      <= kl_kd_stop;
      kf_q           <= kl_kf_ev;
      idle_q         <= idle_d;
      par_q          <= bf_par_ev;
      stall_kernel_q <= kl_stall;
      progress_q     <= progress_d;
    end
  end

  // Event address, valid with its event: only the entry index crosses (the
  // host side zero-extends it), so that no port bit is a constant.
  wire unused_ea_bits = ^bf_par_addr[39:BIAS_EA_W];

  always @(posedge clk) begin
    if (bf_par_ev) par_addr_q <= bf_par_addr[BIAS_EA_W-1:0];
    if (kl_kf_ev) kf_addr_q <= kl_kf_addr;
  end

  assign kl_pass_done  = kl_done_q;
  assign kl_kernel_crc = crc_q;
  assign kl_kend       = kend_q;
  assign kd_stop       = kd_stop_q;
  assign kf_ev         = kf_q;
  assign kf_addr       = kf_addr_q;
  assign kl_idle_out   = idle_q;
  assign bias_par_ev   = par_q;
  assign bias_par_addr = par_addr_q;
  assign stall_kernel  = stall_kernel_q;
  assign kl_progress   = progress_q;

endmodule
