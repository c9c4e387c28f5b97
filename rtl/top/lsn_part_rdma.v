// ----------------------------------------------------------------------------
// lsn_part_rdma: the read DMA partition of the host side (partitions page,
// Host side).
//
// lsn_rdma, the group-stream sender (lsn_bnd_grp_tx), the sending skid buffer
// of the kernel stream, the ROB injection filter, a receiving skid buffer on
// R and on the descriptor request and a sending one on the descriptor beats
// (the read DMA's own AR buffer is the sending end of AR), and the output
// registers of the ROB events, the timeout event and the partition's idle
// level and MBIST read data.
// Latency: R and the descriptor links add one cycle at this end; the ROB and
// timeout events reach safety one cycle later than the other read-DMA
// events; idle is registered once.
// Handshakes: valid/ready through the skid buffers; credits on the group
// link. Clear: the kernel-stream and descriptor skid buffers and the group-
// stream sender take the window of seq's boundary-cell flush copy (bnd_flush,
// the flop that is also kd_clr); R is never cleared (AXI).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_rdma #(
    parameter integer LCW = 409,          // LC_W of lsn_defs.vh
    parameter integer PCW = 140,          // PC_W of lsn_defs.vh
    parameter integer DW  = `LSN_AXI_DW,
    parameter integer IDW = `LSN_AXI_IDW
) (
    input wire clk,
    input wire rst_n,
    // sequencer partition: control, configuration, kernel-pass command
    input wire [66:0] rd_ctl,  // LSN_HB_RDCTL_W: {kp_kbytes, kp_koff, kp_start, pass_start, flush}
    input wire bnd_flush,
    input wire [LCW-1:0] layer_cfg,
    input wire [PCW-1:0] pass_cfg,
    input wire [31:0] axi_timeout,  // register block
    // AR and R to the bus partition (payloads as lsn_bnd_defs.vh, Host side)
    output wire ar_valid,
    input wire ar_ready,
    output wire [IDW+43:0] ar_pl,  // LSN_HB_AX_W: {id, addr, len[3:0]}
    input wire r_valid,
    output wire r_ready,
    input wire [IDW+DW+2:0] r_pl,  // LSN_HB_R_W: {id, data, resp, last}
    // descriptor request and beats (sequencer partition)
    input wire dsc_req_valid,
    output wire dsc_req_ready,
    input wire [39:7] dsc_req_addr,
    output wire dsc_valid,
    input wire dsc_ready,
    output wire [DW+1:0] dsc_pl,  // LSN_HB_DSC_W: {err, last, data}
    // kernel stream to PRE
    output wire kd_valid,
    input wire kd_ready,
    output wire [DW-1:0] kd_data,
    output wire kd_last,
    output wire kd_gen,
    input wire kd_stop,
    // group link to the input side
    output wire gx_valid,
    output wire [2:0] gx_grp,
    output wire [DW-1:0] gx_data,
    output wire gx_end,
    input wire [7:0] gx_credit,
    input wire [7:0] gx_done,
    input wire [2:0] gx_rsv_grp,
    // safety (bus partition): events, performance, injection
    output wire [124:0] rd_err,  // LSN_HB_RDERR_W
    input wire [1:0] inj_ecc_rob,
    input wire inj_once,
    output wire inj_done_rob,  // filter flop
    // status: every part of this partition idle (registered)
    output wire rdma_idle,
    // test: this partition's copy of the MBIST bus, read data from a flop
    input wire scan_en,
    input wire [169:0] mbist_cp,  // LSN_HB_MB_W: {wdata, we, addr, id, en}
    output wire [143:0] mbist_rdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer KD_W = DW + 2;  // {kd_gen, kd_last, kd_data}

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || IDW != LSN_AXI_IDW) begin : g_bad_param
      $error("lsn_part_rdma: parameters differ from lsn_defs.vh");
    end
    if (LSN_MAX_GROUPS != 8) begin : g_bad_grp
      $error("lsn_part_rdma: built for 8 groups");
    end
    if (LSN_HB_RDCTL_W != 67 || LSN_HB_RDERR_W != 125 || LSN_HB_MB_W != 170 ||
        LSN_HB_AX_W != IDW + 44 || LSN_HB_R_W != IDW + DW + 3 || LSN_HB_DSC_W != DW + 2)
    begin : g_bad_links
      $error("lsn_part_rdma: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ read DMA
  wire           u_r_valid;
  wire           u_r_ready;
  wire [IDW-1:0] u_r_id;
  wire [ DW-1:0] u_r_data;
  wire [    1:0] u_r_resp;
  wire           u_r_last;
  wire [    7:0] u_ar_len;
  wire           u_dsc_req_valid;
  wire           u_dsc_req_ready;
  wire [   39:7] u_dsc_req_addr;
  wire           u_dsc_valid;
  wire           u_dsc_ready;
  wire [ DW-1:0] u_dsc_data;
  wire           u_dsc_last;
  wire           u_dsc_err;
  wire           u_kd_valid;
  wire           u_kd_ready;
  wire [ DW-1:0] u_kd_data;
  wire           u_kd_last;
  wire           u_kd_gen;
  wire [    2:0] u_in_sel;
  wire [    7:0] u_in_avail;
  wire           u_in_valid;
  wire           u_in_ready;
  wire [ DW-1:0] u_in_data;
  wire           u_in_end;
  wire [    7:0] u_in_grp_done;
  wire [    2:0] u_rsv_grp;
  wire           u_rd_idle;
  wire           u_tmo_ev;
  wire [   39:0] u_tmo_addr;
  wire           u_rob_ce_ev;
  wire           u_rob_ue_ev;
  wire [   39:0] u_rob_err_addr;
  wire [    1:0] u_inj_ecc;
  wire           u_inj_done;
  wire [  143:0] u_mbist_rdata;

  // ------------------------------------------------------------------ link fields
  // lsn_bnd_defs.vh, Host side: the same concatenations as at the other ends
  wire           rd_flush;
  wire           rd_pass_start;
  wire           rd_kp_start;
  wire [   31:0] kp_koff;
  wire [   31:0] kp_kbytes;
  wire           mbist_en;
  wire [    7:0] mbist_id;
  wire [   15:0] mbist_addr;
  wire           mbist_we;
  wire [  143:0] mbist_wdata;
  wire [IDW-1:0] ar_id;
  wire [   39:0] ar_addr;
  wire           rd_beat;
  wire           rerr_ev;
  wire [   39:0] rerr_addr;
  wire           rd_tmo_ev;
  wire [   39:0] rd_tmo_addr;
  wire           rob_ce_ev;
  wire           rob_ue_ev;
  wire [   39:0] rob_err_addr;

  assign {kp_kbytes, kp_koff, rd_kp_start, rd_pass_start, rd_flush} = rd_ctl;
  assign {mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en} = mbist_cp;
  // ar_len [7:4] is zero (bursts of up to 16 beats): only [3:0] crosses
  assign ar_pl = {ar_id, ar_addr, u_ar_len[3:0]};
  assign rd_err = {
    rob_err_addr, rob_ue_ev, rob_ce_ev, rd_tmo_addr, rd_tmo_ev, rerr_addr, rerr_ev, rd_beat
  };

  lsn_rdma #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW)
  ) u_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (rd_flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (rd_pass_start),
      .kp_start     (rd_kp_start),
      .kp_koff      (kp_koff),
      .kp_kbytes    (kp_kbytes),
      .axi_timeout  (axi_timeout),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (u_ar_len),
      .r_valid      (u_r_valid),
      .r_ready      (u_r_ready),
      .r_id         (u_r_id),
      .r_data       (u_r_data),
      .r_resp       (u_r_resp),
      .r_last       (u_r_last),
      .dsc_req_valid(u_dsc_req_valid),
      .dsc_req_ready(u_dsc_req_ready),
      .dsc_req_addr ({u_dsc_req_addr, 7'd0}),
      .dsc_valid    (u_dsc_valid),
      .dsc_ready    (u_dsc_ready),
      .dsc_data     (u_dsc_data),
      .dsc_last     (u_dsc_last),
      .dsc_err      (u_dsc_err),
      .kd_valid     (u_kd_valid),
      .kd_ready     (u_kd_ready),
      .kd_data      (u_kd_data),
      .kd_last      (u_kd_last),
      .kd_gen       (u_kd_gen),
      .kd_stop      (kd_stop),
      .in_sel       (u_in_sel),
      .in_avail     (u_in_avail),
      .rsv_grp      (u_rsv_grp),
      .in_valid     (u_in_valid),
      .in_ready     (u_in_ready),
      .in_data      (u_in_data),
      .in_end       (u_in_end),
      .in_grp_done  (u_in_grp_done),
      .rd_idle      (u_rd_idle),
      .rd_beat      (rd_beat),
      .rerr_ev      (rerr_ev),
      .rerr_addr    (rerr_addr),
      .tmo_ev       (u_tmo_ev),
      .tmo_addr     (u_tmo_addr),
      .rob_ce_ev    (u_rob_ce_ev),
      .rob_ue_ev    (u_rob_ue_ev),
      .rob_err_addr (u_rob_err_addr),
      .inj_ecc      (u_inj_ecc),
      .inj_done     (u_inj_done),
      .scan_en      (scan_en),
      .mbist_en     (mbist_en),
      .mbist_id     (mbist_id),
      .mbist_addr   (mbist_addr),
      .mbist_we     (mbist_we),
      .mbist_wdata  (mbist_wdata),
      .mbist_rdata  (u_mbist_rdata)
  );

  wire unused_ar_len = ^u_ar_len[7:4];

  // ------------------------------------------------------------------ link skid buffers
  wire clr_win;
  wire r_rx_valid;
  wire dr_rx_valid;
  wire dd_tx_valid;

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

  assign u_r_valid = r_rx_valid;

  lsn_skid_buf #(
      .WIDTH(33)
  ) u_dr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (dsc_req_valid),
      .in_ready (dsc_req_ready),
      .in_data  (dsc_req_addr),
      .out_valid(dr_rx_valid),
      .out_ready(u_dsc_req_ready),
      .out_data (u_dsc_req_addr)
  );

  assign u_dsc_req_valid = dr_rx_valid;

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

  // ------------------------------------------------------------------ group-stream sender
  wire grp_tx_idle;

  lsn_bnd_grp_tx #(
      .DW   (DW),
      .NGRP (LSN_MAX_GROUPS),
      .DEPTH(LSN_BND_GRP_DEPTH)
  ) u_grp_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (bnd_flush),
      .in_sel     (u_in_sel),
      .in_avail   (u_in_avail),
      .in_valid   (u_in_valid),
      .in_ready   (u_in_ready),
      .in_data    (u_in_data),
      .in_end     (u_in_end),
      .in_grp_done(u_in_grp_done),
      .rsv_grp    (u_rsv_grp),
      .gx_valid   (gx_valid),
      .gx_grp     (gx_grp),
      .gx_data    (gx_data),
      .gx_end     (gx_end),
      .gx_credit  (gx_credit),
      .gx_done    (gx_done),
      .gx_rsv_grp (gx_rsv_grp),
      .tx_idle    (grp_tx_idle)
  );

  // ------------------------------------------------------------------ injection filter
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

  // ------------------------------------------------------------------ output registers
  // The ROB events and the timeout address leave the read DMA from logic:
  // registered here, with their events, one cycle before safety.
  reg         tmo_q;
  reg [ 39:0] tmo_addr_q;
  reg         rob_ce_q;
  reg         rob_ue_q;
  reg [ 39:0] rob_addr_q;
  reg         idle_q;
  reg [143:0] mbist_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_q         <= 1'b0;
      rob_ce_q      <= 1'b0;
      rob_ue_q      <= 1'b0;
      idle_q        <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      tmo_q <= u_tmo_ev;
      rob_ce_q <= u_rob_ce_ev;
      rob_ue_q <= u_rob_ue_ev;
      // idle: the read DMA, the sender, and no beat on this partition's links
      idle_q        <= u_rd_idle && grp_tx_idle && !kd_valid && !dd_tx_valid && !dr_rx_valid &&
                       !r_rx_valid;
      mbist_rdata_q <= u_mbist_rdata;
    end
  end

  always @(posedge clk) begin
    if (u_tmo_ev) tmo_addr_q <= u_tmo_addr;
    if (u_rob_ce_ev || u_rob_ue_ev) rob_addr_q <= u_rob_err_addr;
  end

  assign rd_tmo_ev    = tmo_q;
  assign rd_tmo_addr  = tmo_addr_q;
  assign rob_ce_ev    = rob_ce_q;
  assign rob_ue_ev    = rob_ue_q;
  assign rob_err_addr = rob_addr_q;
  assign rdma_idle    = idle_q;
  assign mbist_rdata  = mbist_rdata_q;

endmodule
