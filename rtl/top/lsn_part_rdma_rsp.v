// ----------------------------------------------------------------------------
// lsn_part_rdma_rsp: response side of the read DMA partitions (partitions
// page, Read DMA: request side, response side and staging side).
//
// lsn_rdma_rsp (slot table, R write stage, timeout scan, ROB, descriptor and
// kernel ports), the receiving skid buffer of R, the sending skid buffers of
// the descriptor beats and of the kernel stream, the ROB injection filter,
// the output registers of the ROB events, the timeout event and the MBIST
// read data (the ROB's and the head-buffer RAM's, ORed), and the idle level
// of its skid buffers, registered twice.
// Latency: R and the descriptor beats add one cycle at this end; the ROB and
// timeout events reach safety one cycle later than the other read-DMA
// events. Handshakes: valid/ready through the skid buffers. Clear: the
// kernel-stream and descriptor skid buffers take the window of bnd_flush
// (the flop that is also kd_clr); R is never cleared (AXI).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_rdma_rsp #(
    parameter integer DW  = `LSN_AXI_DW,
    parameter integer IDW = `LSN_AXI_IDW,
    parameter integer BL  = $clog2(`LSN_AXI_DW / 8)  // beat-address bits
) (
    input  wire              clk,
    input  wire              rst_n,
    // sequencer partition: control; register block: timeout
    input  wire [      66:0] rd_ctl,           // LSN_HB_RDCTL_W
    input  wire              bnd_flush,
    input  wire [      31:0] axi_timeout,
    // R from the bus partition (payload as lsn_bnd_defs.vh, Host side)
    input  wire              r_valid,
    output wire              r_ready,
    input  wire [IDW+DW+2:0] r_pl,             // LSN_HB_R_W: {id, data, resp, last}
    // descriptor beats (sequencer partition)
    output wire              dsc_valid,
    input  wire              dsc_ready,
    output wire [    DW+1:0] dsc_pl,           // LSN_HB_DSC_W: {err, last, data}
    // kernel stream to PRE
    output wire              kd_valid,
    input  wire              kd_ready,
    output wire [    DW-1:0] kd_data,
    output wire              kd_last,
    output wire              kd_gen,
    input  wire              kd_stop,
    // from the request side (its flops)
    input  wire              al_valid,
    input  wire [       3:0] al_id,
    input  wire [       3:0] al_cli,
    input  wire [       3:0] al_len,
    input  wire [     39:BL] al_addr,
    input  wire              al_rlast,
    input  wire [       9:0] clr_cli,
    input  wire              kst_s1,
    input  wire              kgen,
    // to the request side (flops)
    output wire [      15:0] free_mask,
    output wire              fr_valid,
    output wire [       3:0] fr_cli,
    output wire              de_valid,
    output wire [       3:0] de_cli,
    output wire              rsp_idle,
    output wire              rsp_cells_idle,   // the skid buffers, two cycles back
    // to the staging side (flops)
    output wire              sw_valid,
    output wire [       2:0] sw_grp,
    output wire [    DW+1:0] sw_data,
    output wire [       1:0] sw_inj,
    // from the staging side (its flops; raw MBIST read data)
    input  wire              hbr_ce,
    input  wire              hbr_ue,
    input  wire [      10:0] hbr_row,
    input  wire [     143:0] hbr_mbist_rdata,
    // safety (bus partition): events, performance, injection
    output wire [     124:0] rd_err,           // LSN_HB_RDERR_W
    input  wire [       1:0] inj_ecc_rob,
    input  wire              inj_once,
    output wire              inj_done_rob,     // filter flop
    // test: this partition's copy of the MBIST bus, read data from a flop
    input  wire              scan_en,
    input  wire [     169:0] mbist_cp,         // LSN_HB_MB_W: {wdata, we, addr, id, en}
    output wire [     143:0] mbist_rdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer KD_W = DW + 2;  // {kd_gen, kd_last, kd_data}

  generate
    if (DW != LSN_AXI_DW || IDW != LSN_AXI_IDW || BL != $clog2(DW / 8)) begin : g_bad_param
      $error("lsn_part_rdma_rsp: parameters differ from lsn_defs.vh");
    end
    if (LSN_HB_RDCTL_W != 67 || LSN_HB_RDERR_W != 125 || LSN_HB_MB_W != 170 ||
        LSN_HB_R_W != IDW + DW + 3 || LSN_HB_DSC_W != DW + 2)
    begin : g_bad_links
      $error("lsn_part_rdma_rsp: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ link fields
  // lsn_bnd_defs.vh, Host side: the same concatenations as at the other ends
  wire         rd_flush;
  wire         rd_pass_start;
  wire         rd_kp_start;
  wire [ 31:0] kp_koff;
  wire [ 31:0] kp_kbytes;
  wire         mbist_en;
  wire [  7:0] mbist_id;
  wire [ 15:0] mbist_addr;
  wire         mbist_we;
  wire [143:0] mbist_wdata;
  wire         rd_beat;
  wire         rerr_ev;
  wire [ 39:0] rerr_addr;
  wire         rd_tmo_ev;
  wire [ 39:0] rd_tmo_addr;
  wire         rob_ce_ev;
  wire         rob_ue_ev;
  wire [ 39:0] rob_err_addr;

  assign {kp_kbytes, kp_koff, rd_kp_start, rd_pass_start, rd_flush} = rd_ctl;
  assign {mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en} = mbist_cp;
  assign rd_err = {
    rob_err_addr, rob_ue_ev, rob_ce_ev, rd_tmo_addr, rd_tmo_ev, rerr_addr, rerr_ev, rd_beat
  };

  // ------------------------------------------------------------------ link skid buffers
  wire           clr_win;
  wire           r_rx_valid;
  wire           u_r_ready;
  wire [IDW-1:0] u_r_id;
  wire [ DW-1:0] u_r_data;
  wire [    1:0] u_r_resp;
  wire           u_r_last;
  wire           u_dsc_valid;
  wire           u_dsc_ready;
  wire [ DW-1:0] u_dsc_data;
  wire           u_dsc_last;
  wire           u_dsc_err;
  wire           dd_tx_valid;
  wire           u_kd_valid;
  wire           u_kd_ready;
  wire [ DW-1:0] u_kd_data;
  wire           u_kd_last;
  wire           u_kd_gen;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(bnd_flush),
      .clr_win  (clr_win)
  );

  lsn_skid_buf #(
      .WIDTH(LSN_HB_R_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (r_valid),
      .in_ready (r_ready),
      .in_data  (r_pl),
      .out_valid(r_rx_valid),
      .out_ready(u_r_ready),
      .out_data ({u_r_id, u_r_data, u_r_resp, u_r_last})
  );

  lsn_skid_buf #(
      .WIDTH(LSN_HB_DSC_W)
  ) u_dd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (u_dsc_valid),
      .in_ready (u_dsc_ready),
      .in_data  ({u_dsc_err, u_dsc_last, u_dsc_data}),
      .out_valid(dd_tx_valid),
      .out_ready(dsc_ready),
      .out_data (dsc_pl)
  );

  assign dsc_valid = dd_tx_valid;

  // The sending skid buffer of the kernel stream empties from the flush
  // cycle on, so its valid can fall one cycle later without a handshake. The
  // receiving skid buffer in the PRE partition opens its window in the same
  // cycle from kd_clr (the flop of bnd_flush, not the registered pre_flush
  // copy), so that no offered beat is withdrawn outside the receiver's window.
  lsn_skid_buf #(
      .WIDTH(KD_W)
  ) u_kd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (u_kd_valid),
      .in_ready (u_kd_ready),
      .in_data  ({u_kd_gen, u_kd_last, u_kd_data}),
      .out_valid(kd_valid),
      .out_ready(kd_ready),
      .out_data ({kd_gen, kd_last, kd_data})
  );

  // ------------------------------------------------------------------ injection filter
  wire [1:0] u_inj_ecc;
  wire       u_inj_done;

  lsn_bnd_inj #(
      .W        (2),
      .ONCE_TAKE(1)
  ) u_inj (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_rob),
      .once     (inj_once),
      .done_out (inj_done_rob),
      .req_unit (u_inj_ecc),
      .done_unit(u_inj_done)
  );

  // ------------------------------------------------------------------ response side
  wire         u_tmo_ev;
  wire [ 39:0] u_tmo_addr;
  wire         u_rob_ce_ev;
  wire         u_rob_ue_ev;
  wire [ 39:0] u_rob_err_addr;
  wire [143:0] u_mbist_rdata;

  lsn_rdma_rsp #(
      .DW (DW),
      .IDW(IDW),
      .BL (BL)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (rd_flush),
      .kp_start       (rd_kp_start),
      .kd_stop        (kd_stop),
      .axi_timeout    (axi_timeout),
      .r_valid        (r_rx_valid),
      .r_ready        (u_r_ready),
      .r_id           (u_r_id),
      .r_data         (u_r_data),
      .r_resp         (u_r_resp),
      .r_last         (u_r_last),
      .dsc_valid      (u_dsc_valid),
      .dsc_ready      (u_dsc_ready),
      .dsc_data       (u_dsc_data),
      .dsc_last       (u_dsc_last),
      .dsc_err        (u_dsc_err),
      .kd_valid       (u_kd_valid),
      .kd_ready       (u_kd_ready),
      .kd_data        (u_kd_data),
      .kd_last        (u_kd_last),
      .kd_gen         (u_kd_gen),
      .al_valid       (al_valid),
      .al_id          (al_id),
      .al_cli         (al_cli),
      .al_len         (al_len),
      .al_addr        (al_addr),
      .al_rlast       (al_rlast),
      .clr_cli        (clr_cli),
      .kst_s1         (kst_s1),
      .kgen           (kgen),
      .free_mask      (free_mask),
      .fr_valid       (fr_valid),
      .fr_cli         (fr_cli),
      .de_valid       (de_valid),
      .de_cli         (de_cli),
      .rsp_idle       (rsp_idle),
      .sw_valid       (sw_valid),
      .sw_grp         (sw_grp),
      .sw_data        (sw_data),
      .sw_inj         (sw_inj),
      .hbr_ce         (hbr_ce),
      .hbr_ue         (hbr_ue),
      .hbr_row        (hbr_row),
      .hbr_mbist_rdata(hbr_mbist_rdata),
      .rd_beat        (rd_beat),
      .rerr_ev        (rerr_ev),
      .rerr_addr      (rerr_addr),
      .tmo_ev         (u_tmo_ev),
      .tmo_addr       (u_tmo_addr),
      .rob_ce_ev      (u_rob_ce_ev),
      .rob_ue_ev      (u_rob_ue_ev),
      .rob_err_addr   (u_rob_err_addr),
      .inj_ecc        (u_inj_ecc),
      .inj_done       (u_inj_done),
      .scan_en        (scan_en),
      .mbist_en       (mbist_en),
      .mbist_id       (mbist_id),
      .mbist_addr     (mbist_addr),
      .mbist_we       (mbist_we),
      .mbist_wdata    (mbist_wdata),
      .mbist_rdata    (u_mbist_rdata)
  );

  // ------------------------------------------------------------------ output registers
  // The ROB events and the timeout address leave the read DMA from logic:
  // registered here, with their events, one cycle before safety. The MBIST
  // read data (the ROB's and the head-buffer RAM's raw read data, ORed in
  // lsn_rdma_rsp) are registered in the cycle of the partition's read-data
  // flop. The skid buffers' idle level is registered twice, so that it shows
  // the same cycle as rd_idle (lsn_part_rdma_req).
  reg         tmo_q;
  reg [ 39:0] tmo_addr_q;
  reg         rob_ce_q;
  reg         rob_ue_q;
  reg [ 39:0] rob_addr_q;
  reg         cells_idle_s1;
  reg         cells_idle_s2;
  reg [143:0] mbist_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_q         <= 1'b0;
      rob_ce_q      <= 1'b0;
      rob_ue_q      <= 1'b0;
      cells_idle_s1 <= 1'b0;
      cells_idle_s2 <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      tmo_q         <= u_tmo_ev;
      rob_ce_q      <= u_rob_ce_ev;
      rob_ue_q      <= u_rob_ue_ev;
      cells_idle_s1 <= !r_rx_valid && !dd_tx_valid && !kd_valid;
      cells_idle_s2 <= cells_idle_s1;
      mbist_rdata_q <= u_mbist_rdata;
    end
  end

  always @(posedge clk) begin
    if (u_tmo_ev) tmo_addr_q <= u_tmo_addr;
    if (u_rob_ce_ev || u_rob_ue_ev) rob_addr_q <= u_rob_err_addr;
  end

  assign rd_tmo_ev      = tmo_q;
  assign rd_tmo_addr    = tmo_addr_q;
  assign rob_ce_ev      = rob_ce_q;
  assign rob_ue_ev      = rob_ue_q;
  assign rob_err_addr   = rob_addr_q;
  assign rsp_cells_idle = cells_idle_s2;
  assign mbist_rdata    = mbist_rdata_q;

  // the response side takes the flush and the kernel start of the control
  // link; the pass start and the kernel region are the request side's
  wire unused_ctl = ^{rd_pass_start, kp_koff, kp_kbytes};

endmodule
