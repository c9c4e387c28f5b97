// ----------------------------------------------------------------------------
// lsn_part_rdma: the read DMA partitions of the host side (partitions page,
// Host side; Read DMA: request side, response side and staging side).
//
// No layout and no logic of its own: lsn_part_rdma_req (request side of the
// read DMA, descriptor request skid buffer, the partitions' idle flop),
// lsn_part_rdma_rsp (response side, the R, descriptor-beat and kernel-stream
// skid buffers, the ROB injection filter, the event and MBIST read-data
// registers) and lsn_part_rdma_stg (staging side, the group-stream sender),
// connected by wires; its ports are those of the read DMA partition before
// the cut.
// Latency: R and the descriptor links add one cycle at their end; the ROB and
// timeout events reach safety one cycle later than the other read-DMA
// events; rdma_idle shows the state of three cycles before.
// Handshakes: valid/ready through the skid buffers; credits on the group
// link. Clear: every skid buffer and the group-stream sender take the window
// of seq's boundary-cell flush copy (bnd_flush, the flop that is also
// kd_clr); R is never cleared (AXI).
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

  localparam integer BL = $clog2(DW / 8);  // beat-address bits

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || IDW != LSN_AXI_IDW) begin : g_bad_param
      $error("lsn_part_rdma: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ between the partitions
  wire          al_valid;  // request side's allocation register
  wire [   3:0] al_id;
  wire [   3:0] al_cli;
  wire [   3:0] al_len;
  wire [ 39:BL] al_addr;
  wire          al_rlast;
  wire [   9:0] clr_cli;  // request side's client clear register
  wire          kst_s1;
  wire          kgen;
  wire [  15:0] free_mask;  // response side
  wire          fr_valid;
  wire [   3:0] fr_cli;
  wire          de_valid;
  wire [   3:0] de_cli;
  wire          rsp_idle;
  wire          rsp_cells_idle;
  wire          sw_valid;
  wire [   2:0] sw_grp;
  wire [DW+1:0] sw_data;
  wire [   1:0] sw_inj;
  wire [   7:0] lse_ret;  // staging side
  wire          stg_idle;
  wire          stg_cells_idle;
  wire          hbr_ce;
  wire          hbr_ue;
  wire [  10:0] hbr_row;
  wire [ 143:0] hbr_mbist_rdata;

  // ------------------------------------------------------------------ request side
  lsn_part_rdma_req #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW),
      .BL (BL)
  ) u_part_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_ctl        (rd_ctl),
      .bnd_flush     (bnd_flush),
      .layer_cfg     (layer_cfg),
      .pass_cfg      (pass_cfg),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar_pl         (ar_pl),
      .dsc_req_valid (dsc_req_valid),
      .dsc_req_ready (dsc_req_ready),
      .dsc_req_addr  (dsc_req_addr),
      .kd_stop       (kd_stop),
      .gx_done       (gx_done),
      .gx_rsv_grp    (gx_rsv_grp),
      .al_valid      (al_valid),
      .al_id         (al_id),
      .al_cli        (al_cli),
      .al_len        (al_len),
      .al_addr       (al_addr),
      .al_rlast      (al_rlast),
      .clr_cli       (clr_cli),
      .kst_s1        (kst_s1),
      .kgen          (kgen),
      .free_mask     (free_mask),
      .fr_valid      (fr_valid),
      .fr_cli        (fr_cli),
      .de_valid      (de_valid),
      .de_cli        (de_cli),
      .rsp_idle      (rsp_idle),
      .rsp_cells_idle(rsp_cells_idle),
      .lse_ret       (lse_ret),
      .stg_idle      (stg_idle),
      .stg_cells_idle(stg_cells_idle),
      .rdma_idle     (rdma_idle)
  );

  // ------------------------------------------------------------------ response side
  lsn_part_rdma_rsp #(
      .DW (DW),
      .IDW(IDW),
      .BL (BL)
  ) u_part_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_ctl         (rd_ctl),
      .bnd_flush      (bnd_flush),
      .axi_timeout    (axi_timeout),
      .r_valid        (r_valid),
      .r_ready        (r_ready),
      .r_pl           (r_pl),
      .dsc_valid      (dsc_valid),
      .dsc_ready      (dsc_ready),
      .dsc_pl         (dsc_pl),
      .kd_valid       (kd_valid),
      .kd_ready       (kd_ready),
      .kd_data        (kd_data),
      .kd_last        (kd_last),
      .kd_gen         (kd_gen),
      .kd_stop        (kd_stop),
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
      .rsp_cells_idle (rsp_cells_idle),
      .sw_valid       (sw_valid),
      .sw_grp         (sw_grp),
      .sw_data        (sw_data),
      .sw_inj         (sw_inj),
      .hbr_ce         (hbr_ce),
      .hbr_ue         (hbr_ue),
      .hbr_row        (hbr_row),
      .hbr_mbist_rdata(hbr_mbist_rdata),
      .rd_err         (rd_err),
      .inj_ecc_rob    (inj_ecc_rob),
      .inj_once       (inj_once),
      .inj_done_rob   (inj_done_rob),
      .scan_en        (scan_en),
      .mbist_cp       (mbist_cp),
      .mbist_rdata    (mbist_rdata)
  );

  // ------------------------------------------------------------------ staging side
  lsn_part_rdma_stg #(
      .DW(DW)
  ) u_part_stg (
      .clk            (clk),
      .rst_n          (rst_n),
      .bnd_flush      (bnd_flush),
      .gx_valid       (gx_valid),
      .gx_grp         (gx_grp),
      .gx_data        (gx_data),
      .gx_end         (gx_end),
      .gx_credit      (gx_credit),
      .gx_done        (gx_done),
      .gx_rsv_grp     (gx_rsv_grp),
      .clr_grp        (clr_cli[9:2]),
      .lse_ret        (lse_ret),
      .stg_idle       (stg_idle),
      .stg_cells_idle (stg_cells_idle),
      .sw_valid       (sw_valid),
      .sw_grp         (sw_grp),
      .sw_data        (sw_data),
      .sw_inj         (sw_inj),
      .hbr_ce         (hbr_ce),
      .hbr_ue         (hbr_ue),
      .hbr_row        (hbr_row),
      .hbr_mbist_rdata(hbr_mbist_rdata),
      .scan_en        (scan_en),
      .mbist_cp       (mbist_cp)
  );

endmodule
