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
    // bus partition: register block and safety (links as lsn_bnd_defs.vh, Host side)
    input  wire [     67:0] rg_cmd,             // LSN_HB_CMD_W: job queue, abort, drain
    output wire [     12:0] sq_stat,            // LSN_HB_STAT_W: status (some registered)
    output wire [    168:0] sq_last,            // LSN_HB_LAST_W: last-layer registers
    output wire [     81:0] sq_err,             // LSN_HB_SQERR_W: descriptor events
    input  wire             fault_abort,
    input  wire             inj_par_desc,
    input  wire             par_once,
    output wire             inj_par_done_desc,  // filter flop
    // configuration to every partition
    output wire [  LCW-1:0] layer_cfg,
    output wire [  PCW-1:0] pass_cfg,
    // read DMA partition: control and kernel-pass command, descriptor links, idle
    output wire [     66:0] rd_ctl,             // LSN_HB_RDCTL_W
    output wire             bnd_flush,          // host-side boundary cells, kd_clr
    output wire             dsc_req_valid,
    input  wire             dsc_req_ready,
    output wire [     39:7] dsc_req_addr,
    input  wire             dsc_valid,
    output wire             dsc_ready,
    input  wire [   DW+1:0] dsc_pl,             // LSN_HB_DSC_W: {err, last, data}
    input  wire             rdma_idle,          // the read DMA partition's idle flop
    // write DMA partition: control, write-back link, status
    output wire [      2:0] wr_ctl,             // LSN_HB_WRCTL_W
    output wire             wb_valid,
    input  wire             wb_ready,
    output wire [    152:0] wb_pl,              // LSN_HB_WB_W
    input  wire [     66:0] wd_stat,            // LSN_HB_WDST_W
    input  wire             bound_ev,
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
    input  wire [    169:0] mbist_cp,           // LSN_HB_MB_W: {wdata, we, addr, id, en}
    output wire [    143:0] mbist_rdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer NCP = LSN_CP_NUM;
  localparam integer DR_W = 33;  // descriptor request: address [39:7]

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || C != LSN_C) begin : g_bad_param
      $error("lsn_part_seq: parameters differ from lsn_defs.vh");
    end
    if (N_INP < 1 || N_PRE < 1 || LSN_BND_CTL_LAT != 1) begin : g_bad_copies
      $error("lsn_part_seq: at least one copy per partition kind, one copy stage");
    end
    if (LSN_HB_CMD_W != 68 || LSN_HB_STAT_W != 13 || LSN_HB_LAST_W != 169 ||
        LSN_HB_SQERR_W != 82 || LSN_HB_RDCTL_W != 67 || LSN_HB_WRCTL_W != 3 ||
        LSN_HB_WDST_W != 67 || LSN_HB_DSC_W != DW + 2 || LSN_HB_WB_W != 153 ||
        LSN_HB_MB_W != 170) begin : g_bad_links
      $error("lsn_part_seq: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ link fields
  // lsn_bnd_defs.vh, Host side: the same concatenations as in the receivers
  wire         job_push;
  wire [ 39:7] job_head;
  wire         sw_abort;
  wire         qch_hold;
  wire [ 31:0] drain_limit;
  wire [  2:0] job_count;
  wire         seq_chain_active;
  wire         seq_drain_tmo;
  wire         irq_layer_ev;
  wire         irq_chain_ev;
  wire         irq_abort_ev;
  wire         irq_error_ev;
  wire         layer_active;
  wire         last_ev;
  wire [ 31:0] last_status;
  wire [ 39:0] last_desc;
  wire [ 31:0] last_out_bytes;
  wire [ 31:0] last_out_crc;
  wire [ 31:0] last_kernel_crc;
  wire         desc_err_ev;
  wire [ 39:0] desc_err_addr;
  wire         desc_par_ev;
  wire [ 39:0] desc_par_addr;
  wire [ 31:0] kp_koff;
  wire [ 31:0] kp_kbytes;
  wire         wb_done;
  wire         wd_pass_done;
  wire         wdma_idle;
  wire [ 31:0] wd_out_bytes;
  wire [ 31:0] wd_out_crc;
  wire         mbist_en;
  wire [  7:0] mbist_id;
  wire [ 15:0] mbist_addr;
  wire         mbist_we;
  wire [143:0] mbist_wdata;
  reg          job_full_q;
  reg          seq_busy_q;
  reg          units_idle_q;

  assign {drain_limit, qch_hold, sw_abort, job_head, job_push} = rg_cmd;
  assign sq_stat = {
    layer_active,
    units_idle_q,
    irq_error_ev,
    irq_abort_ev,
    irq_chain_ev,
    irq_layer_ev,
    seq_drain_tmo,
    seq_chain_active,
    seq_busy_q,
    job_count,
    job_full_q
  };
  assign sq_last = {last_kernel_crc, last_out_crc, last_out_bytes, last_desc, last_status, last_ev};
  assign sq_err = {desc_par_addr, desc_par_ev, desc_err_addr, desc_err_ev};
  assign {wd_out_crc, wd_out_bytes, wdma_idle, wd_pass_done, wb_done} = wd_stat;
  assign {mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en} = mbist_cp;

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
  assign rd_ctl = {
    kp_kbytes,
    kp_koff,
    seq_kp_start[LSN_CP_RDMA],
    seq_pass_start[LSN_CP_RDMA],
    seq_flush[LSN_CP_RDMA]
  };
  assign wr_ctl = {
    seq_pass_start[LSN_CP_WDMA], seq_layer_start[LSN_CP_WDMA], seq_flush[LSN_CP_WDMA]
  };
  assign bnd_flush = seq_flush[LSN_CP_BND];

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
      .WIDTH(LSN_HB_DSC_W)
  ) u_dd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (dsc_valid),
      .in_ready (dsc_ready),
      .in_data  (dsc_pl),
      .out_valid(dd_rx_valid),
      .out_ready(s_dsc_ready),
      .out_data ({s_dsc_err, s_dsc_last, s_dsc_data})
  );

  lsn_skid_buf #(
      .WIDTH(LSN_HB_WB_W)
  ) u_wb_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (s_wb_valid),
      .in_ready (s_wb_ready),
      .in_data  ({s_wb_addr[39:7], s_wb_data[127:16], s_wb_data[7:0]}),
      .out_valid(wb_tx_valid),
      .out_ready(wb_ready),
      .out_data (wb_pl)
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

  assign mbist_rdata = mbist_rdata_q;

endmodule
