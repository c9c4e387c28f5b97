// ----------------------------------------------------------------------------
// lsn_part_seq: the sequencer partition of the host side (partitions page,
// Host side).
//
// lsn_seq, the layer-error code (the datapath's format, overflow and kernel
// format events registered once, the write DMA's bound event), the copies of
// layer_start / pass_start / flush and kp_start for every datapath partition
// (N_INP for the input side, N_PRE for PRE, one per slice), the descriptor
// slots' injection filter, the skid buffers of the descriptor request and
// beats (toward the read DMA) and of the write-back (toward the write DMA),
// and the idle level of the whole block.
// Latency: the datapath copies are one flop behind the host-side units'
// (LSN_BND_CTL_LAT); job_full, seq_busy and units_idle reach the bus
// partition one cycle late (registered); every other output is a flop of
// lsn_seq, crossing with no further stage.
// Handshakes: valid/ready through skid buffers on the descriptor and
// write-back links, each cleared by this partition's window of seq's flush.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_seq #(
    parameter integer LCW   = 409,              // LC_W of lsn_defs.vh
    parameter integer PCW   = 140,              // PC_W of lsn_defs.vh
    parameter integer DW    = `LSN_AXI_DW,
    parameter integer C     = `LSN_NUM_SLICES,
    parameter integer N_INP = 1,                // input-side copies of each pulse
    parameter integer N_PRE = 1                 // PRE-side copies of each pulse
) (
    input  wire             clk,
    input  wire             rst_n,
    // register block (bus partition): job queue, status, interrupt events
    input  wire             job_push,
    input  wire [     39:7] job_head,
    output wire             job_full,           // registered
    output wire [      2:0] job_count,
    input  wire             sw_abort,
    input  wire             qch_hold,
    input  wire [     31:0] drain_limit,
    output wire             seq_busy,           // registered
    output wire             seq_chain_active,
    output wire             seq_drain_tmo,
    output wire             irq_layer_ev,
    output wire             irq_chain_ev,
    output wire             irq_abort_ev,
    output wire             irq_error_ev,
    output wire             last_ev,
    output wire [     31:0] last_status,
    output wire [     39:0] last_desc,
    output wire [     31:0] last_out_bytes,
    output wire [     31:0] last_out_crc,
    output wire [     31:0] last_kernel_crc,
    output wire             units_idle,         // registered
    // safety (bus partition)
    input  wire             fault_abort,
    output wire             layer_active,
    output wire             desc_err_ev,
    output wire [     39:0] desc_err_addr,
    output wire             desc_par_ev,
    output wire [     39:0] desc_par_addr,
    input  wire             inj_par_desc,
    input  wire             par_once,
    output wire             inj_par_done_desc,  // filter flop
    // configuration to every partition
    output wire [  LCW-1:0] layer_cfg,
    output wire [  PCW-1:0] pass_cfg,
    // read DMA partition: control, kernel-pass command, descriptor links, idle
    output wire             rd_flush,
    output wire             rd_pass_start,
    output wire             rd_kp_start,
    output wire [     31:0] kp_koff,
    output wire [     31:0] kp_kbytes,
    output wire             bnd_flush,          // host-side boundary cells, kd_clr
    output wire             dsc_req_valid,
    input  wire             dsc_req_ready,
    output wire [     39:7] dsc_req_addr,
    input  wire             dsc_valid,
    output wire             dsc_ready,
    input  wire [   DW-1:0] dsc_data,
    input  wire             dsc_last,
    input  wire             dsc_err,
    input  wire             rdma_idle,          // the read DMA partition's idle flop
    // write DMA partition: control, write-back link, status
    output wire             wr_flush,
    output wire             wr_layer_start,
    output wire             wr_pass_start,
    output wire             wb_valid,
    input  wire             wb_ready,
    output wire [     39:7] wb_addr,
    output wire [   127:16] wb_data_hi,         // CRCs, byte count, status tag
    output wire [      7:0] wb_data_lo,         // status code
    input  wire             wb_done,
    input  wire             wd_pass_done,
    input  wire [     31:0] wd_out_bytes,
    input  wire [     31:0] wd_out_crc,
    input  wire             bound_ev,
    input  wire             wdma_idle,          // the write DMA partition's idle flop
    // input side: control copies, status, layer errors
    output wire [N_INP-1:0] inp_pass_start,
    output wire [N_INP-1:0] inp_flush,
    input  wire             idp_pass_done,
    input  wire             trk_resident,
    input  wire             inp_idle,
    input  wire             fmt_ev,
    input  wire             ovf_ev,
    // PRE: control copies, kernel-pass command, status, layer errors
    output wire [N_PRE-1:0] pre_layer_start,
    output wire [N_PRE-1:0] pre_pass_start,
    output wire [N_PRE-1:0] pre_flush,
    output wire [N_PRE-1:0] pre_kp_start,
    output wire [      7:0] kp_np_m1,
    output wire             kp_half,
    output wire             kp_last,
    input  wire             kl_pass_done,
    input  wire             pre_pass_done,
    input  wire [     31:0] kl_kernel_crc,
    input  wire [     31:0] kl_kend,
    input  wire             kf_ev,
    input  wire             pre_idle,
    // slices: control copies, idle
    output wire [    C-1:0] slc_layer_start,
    output wire [    C-1:0] slc_pass_start,
    output wire [    C-1:0] slc_flush,
    input  wire [    C-1:0] slc_idle,
    // test: this partition's copy of the MBIST bus, read data from a flop
    input  wire             scan_en,
    input  wire             mbist_en,
    input  wire [      7:0] mbist_id,
    input  wire [     15:0] mbist_addr,
    input  wire             mbist_we,
    input  wire [    143:0] mbist_wdata,
    output wire [    143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer NCP = LSN_CP_NUM;
  localparam integer DR_W = 33;  // descriptor request: address [39:7]
  localparam integer DD_W = DW + 2;  // descriptor beat: {err, last, data}
  localparam integer WB_W = 33 + 112 + 8;  // write-back: {addr [39:7], data [127:16], data [7:0]}

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || C != LSN_C) begin : g_bad_param
      $error("lsn_part_seq: parameters differ from lsn_defs.vh");
    end
    if (N_INP < 1 || N_PRE < 1 || LSN_BND_CTL_LAT != 1) begin : g_bad_copies
      $error("lsn_part_seq: at least one copy per partition kind, one copy stage");
    end
  endgenerate

  // ------------------------------------------------------------------ sequencer
  wire [NCP-1:0] seq_layer_start;
  wire [NCP-1:0] seq_pass_start;
  wire [NCP-1:0] seq_flush;
  wire [NCP-1:0] seq_kp_start;
  wire           s_dsc_req_valid;
  wire           s_dsc_req_ready;
  wire [   39:0] s_dsc_req_addr;
  wire           s_dsc_valid;
  wire           s_dsc_ready;
  wire [ DW-1:0] s_dsc_data;
  wire           s_dsc_last;
  wire           s_dsc_err;
  wire           s_wb_valid;
  wire           s_wb_ready;
  wire [   39:0] s_wb_addr;
  wire [  127:0] s_wb_data;
  wire           s_job_full;
  wire           s_seq_busy;
  wire           s_inj_par;
  wire           s_inj_par_done;
  wire [  143:0] s_mbist_rdata;
  wire           seq_units_idle;
  wire           layer_err_ev;
  reg  [    7:0] layer_err_code;
  // seq's own pulse ports stay inside seq's checker; every load takes a copy
  wire           seq_layer_start1;
  wire           seq_pass_start1;
  wire           seq_flush1;
  wire           seq_kp_start1;

  lsn_seq #(
      .AXI_DW  (DW),
      .LCW     (LCW),
      .PCW     (PCW),
      .NCP     (NCP),
      .PREFETCH(1)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_push        (job_push),
      .job_head        ({job_head, 7'd0}),
      .job_full        (s_job_full),
      .job_count       (job_count),
      .sw_abort        (sw_abort),
      .qch_hold        (qch_hold),
      .drain_limit     (drain_limit),
      .seq_busy        (s_seq_busy),
      .seq_chain_active(seq_chain_active),
      .seq_drain_tmo   (seq_drain_tmo),
      .irq_layer_ev    (irq_layer_ev),
      .irq_chain_ev    (irq_chain_ev),
      .irq_abort_ev    (irq_abort_ev),
      .irq_error_ev    (irq_error_ev),
      .last_ev         (last_ev),
      .last_status     (last_status),
      .last_desc       (last_desc),
      .last_out_bytes  (last_out_bytes),
      .last_out_crc    (last_out_crc),
      .last_kernel_crc (last_kernel_crc),
      .dsc_req_valid   (s_dsc_req_valid),
      .dsc_req_ready   (s_dsc_req_ready),
      .dsc_req_addr    (s_dsc_req_addr),
      .dsc_valid       (s_dsc_valid),
      .dsc_ready       (s_dsc_ready),
      .dsc_data        (s_dsc_data),
      .dsc_last        (s_dsc_last),
      .dsc_err         (s_dsc_err),
      .layer_cfg       (layer_cfg),
      .pass_cfg        (pass_cfg),
      .layer_start     (seq_layer_start1),
      .pass_start      (seq_pass_start1),
      .layer_active    (layer_active),
      .flush           (seq_flush1),
      .layer_start_cp  (seq_layer_start),
      .pass_start_cp   (seq_pass_start),
      .flush_cp        (seq_flush),
      .kp_start        (seq_kp_start1),
      .kp_start_cp     (seq_kp_start),
      .kp_koff         (kp_koff),
      .kp_kbytes       (kp_kbytes),
      .kp_np_m1        (kp_np_m1),
      .kp_half         (kp_half),
      .kp_last         (kp_last),
      .kl_kend         (kl_kend),
      .kl_pass_done    (kl_pass_done),
      .idp_pass_done   (idp_pass_done),
      .pre_pass_done   (pre_pass_done),
      .wd_pass_done    (wd_pass_done),
      .trk_resident    (trk_resident),
      .units_idle      (seq_units_idle),
      .wb_valid        (s_wb_valid),
      .wb_ready        (s_wb_ready),
      .wb_addr         (s_wb_addr),
      .wb_data         (s_wb_data),
      .wb_done         (wb_done),
      .wd_idle         (wdma_idle),
      .wd_out_bytes    (wd_out_bytes),
      .wd_out_crc      (wd_out_crc),
      .kl_kernel_crc   (kl_kernel_crc),
      .fault_abort     (fault_abort),
      .layer_err_ev    (layer_err_ev),
      .layer_err_code  (layer_err_code),
      .desc_err_ev     (desc_err_ev),
      .desc_err_addr   (desc_err_addr),
      .desc_par_ev     (desc_par_ev),
      .desc_par_addr   (desc_par_addr),
      .inj_par         (s_inj_par),
      .inj_par_done    (s_inj_par_done),
      .scan_en         (scan_en),
      .mbist_en        (mbist_en),
      .mbist_id        (mbist_id),
      .mbist_addr      (mbist_addr),
      .mbist_we        (mbist_we),
      .mbist_wdata     (mbist_wdata),
      .mbist_rdata     (s_mbist_rdata)
  );

  wire unused_ctl = ^{seq_layer_start1, seq_pass_start1, seq_flush1, seq_kp_start1,
                      s_dsc_req_addr[6:0], s_wb_addr[6:0], s_wb_data[15:8]};

  // Copies for the other host-side partitions leave seq's own flops: rdma
  // and wdma see the pulses in the same cycle as before the cut.
  assign rd_flush       = seq_flush[LSN_CP_RDMA];
  assign rd_pass_start  = seq_pass_start[LSN_CP_RDMA];
  assign rd_kp_start    = seq_kp_start[LSN_CP_RDMA];
  assign wr_flush       = seq_flush[LSN_CP_WDMA];
  assign wr_layer_start = seq_layer_start[LSN_CP_WDMA];
  assign wr_pass_start  = seq_pass_start[LSN_CP_WDMA];
  assign bnd_flush      = seq_flush[LSN_CP_BND];

  // copies without a load (synthesis removes their flops)
  wire unused_cp = ^{seq_layer_start[LSN_CP_RDMA], seq_layer_start[LSN_CP_BND],
                     seq_layer_start[LSN_CP_INP], seq_pass_start[LSN_CP_BND],
                     seq_kp_start[LSN_CP_WDMA], seq_kp_start[LSN_CP_BND],
                     seq_kp_start[LSN_CP_INP], seq_kp_start[LSN_CP_SLC]};

  // ------------------------------------------------------------------ datapath copies
  // One flop per receiving partition: every datapath unit sees layer_start,
  // pass_start and flush LSN_BND_CTL_LAT cycle after rdma, wdma and safety.
  // keep: the copies have one input and would be merged into one flop by
  // synthesis; each is meant to drive only its own partition.
  reg [N_INP-1:0] inp_pass_start_q;
  reg [N_INP-1:0] inp_flush_q;
  reg [N_PRE-1:0] pre_layer_start_q;
  reg [N_PRE-1:0] pre_pass_start_q;
  reg [N_PRE-1:0] pre_flush_q;
  reg [N_PRE-1:0] pre_kp_start_q;
  reg [C-1:0] slc_layer_start_q;
  reg [C-1:0] slc_pass_start_q;
  reg [C-1:0] slc_flush_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_pass_start_q  <= {N_INP{1'b0}};
      inp_flush_q       <= {N_INP{1'b0}};
      pre_layer_start_q <= {N_PRE{1'b0}};
      pre_pass_start_q  <= {N_PRE{1'b0}};
      pre_flush_q       <= {N_PRE{1'b0}};
      pre_kp_start_q    <= {N_PRE{1'b0}};
      slc_layer_start_q <= {C{1'b0}};
      slc_pass_start_q  <= {C{1'b0}};
      slc_flush_q       <= {C{1'b0}};
    end else begin
      inp_pass_start_q  <= {N_INP{seq_pass_start[LSN_CP_INP]}};
      inp_flush_q       <= {N_INP{seq_flush[LSN_CP_INP]}};
      pre_layer_start_q <= {N_PRE{seq_layer_start[LSN_CP_PRE]}};
      pre_pass_start_q  <= {N_PRE{seq_pass_start[LSN_CP_PRE]}};
      pre_flush_q       <= {N_PRE{seq_flush[LSN_CP_PRE]}};
      pre_kp_start_q    <= {N_PRE{seq_kp_start[LSN_CP_PRE]}};
      slc_layer_start_q <= {C{seq_layer_start[LSN_CP_SLC]}};
      slc_pass_start_q  <= {C{seq_pass_start[LSN_CP_SLC]}};
      slc_flush_q       <= {C{seq_flush[LSN_CP_SLC]}};
    end
  end

  assign inp_pass_start  = inp_pass_start_q;
  assign inp_flush       = inp_flush_q;
  assign pre_layer_start = pre_layer_start_q;
  assign pre_pass_start  = pre_pass_start_q;
  assign pre_flush       = pre_flush_q;
  assign pre_kp_start    = pre_kp_start_q;
  assign slc_layer_start = slc_layer_start_q;
  assign slc_pass_start  = slc_pass_start_q;
  assign slc_flush       = slc_flush_q;

  // ------------------------------------------------------------------ layer errors
  // The datapath's layer errors are registered once, in the cycle safety's
  // collection registers them, so seq and safety see each in the same cycle.
  // A layer error ends the layer whatever ERR_ENABLE says (the layer cannot
  // go on). If two arrive together, the input-side error is reported first,
  // then the kernel blob's, then the output bound.
  reg fmt_q;
  reg ovf_q;
  reg kf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_q <= 1'b0;
      ovf_q <= 1'b0;
      kf_q  <= 1'b0;
    end else begin
      fmt_q <= fmt_ev;
      ovf_q <= ovf_ev;
      kf_q  <= kf_ev;
    end
  end

  assign layer_err_ev = fmt_q || ovf_q || kf_q || bound_ev;

  always @(*) begin
    if (fmt_q) layer_err_code = LSN_ST_FORMAT_ERR;
    else if (ovf_q) layer_err_code = LSN_ST_PM_OVERFLOW;
    else if (kf_q) layer_err_code = LSN_ST_KFORMAT_ERR;
    else layer_err_code = LSN_ST_OUT_BOUND;
  end

  // ------------------------------------------------------------------ descriptor, write-back links
  wire clr_win;
  wire dr_tx_valid;
  wire dd_rx_valid;
  wire wb_tx_valid;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(seq_flush[LSN_CP_BND]),
      .clr_win  (clr_win)
  );

  lsn_skid_buf #(
      .WIDTH(DR_W)
  ) u_dr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (s_dsc_req_valid),
      .in_ready (s_dsc_req_ready),
      .in_data  (s_dsc_req_addr[39:7]),
      .out_valid(dr_tx_valid),
      .out_ready(dsc_req_ready),
      .out_data (dsc_req_addr)
  );

  lsn_skid_buf #(
      .WIDTH(DD_W)
  ) u_dd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (dsc_valid),
      .in_ready (dsc_ready),
      .in_data  ({dsc_err, dsc_last, dsc_data}),
      .out_valid(dd_rx_valid),
      .out_ready(s_dsc_ready),
      .out_data ({s_dsc_err, s_dsc_last, s_dsc_data})
  );

  lsn_skid_buf #(
      .WIDTH(WB_W)
  ) u_wb_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (s_wb_valid),
      .in_ready (s_wb_ready),
      .in_data  ({s_wb_addr[39:7], s_wb_data[127:16], s_wb_data[7:0]}),
      .out_valid(wb_tx_valid),
      .out_ready(wb_ready),
      .out_data ({wb_addr, wb_data_hi, wb_data_lo})
  );

  assign dsc_req_valid = dr_tx_valid;
  assign s_dsc_valid   = dd_rx_valid;
  assign wb_valid      = wb_tx_valid;

  // ------------------------------------------------------------------ injection filter
  lsn_bnd_inj #(
      .W        (1),
      .ONCE_TAKE(1)
  ) u_inj (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_par_desc),
      .once     (par_once),
      .done_out (inj_par_done_desc),
      .req_unit (s_inj_par),
      .done_unit(s_inj_par_done)
  );

  // ------------------------------------------------------------------ status registers
  // Idle: every partition idle (each from its flop) and nothing on this
  // partition's links. seq reads it directly; the register block and the
  // Q-channel one cycle later.
  reg job_full_q;
  reg seq_busy_q;
  reg units_idle_q;
  reg [143:0] mbist_rdata_q;

  assign seq_units_idle = inp_idle && pre_idle && (&slc_idle) && rdma_idle && wdma_idle &&
                          !dr_tx_valid && !dd_rx_valid && !wb_tx_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_full_q    <= 1'b0;
      seq_busy_q    <= 1'b0;
      units_idle_q  <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      job_full_q    <= s_job_full;
      seq_busy_q    <= s_seq_busy;
      units_idle_q  <= seq_units_idle;
      mbist_rdata_q <= s_mbist_rdata;
    end
  end

  assign job_full    = job_full_q;
  assign seq_busy    = seq_busy_q;
  assign units_idle  = units_idle_q;
  assign mbist_rdata = mbist_rdata_q;

endmodule
