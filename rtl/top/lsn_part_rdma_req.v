// ----------------------------------------------------------------------------
// lsn_part_rdma_req: request side of the read DMA partitions (partitions
// page, Read DMA: request side, response side and staging side).
//
// lsn_rdma_req (stream set-up, burst generators, client clears, slot policy,
// allocation register, AR buffer), the receiving skid buffer of the
// descriptor request and the read DMA partitions' idle flop: rd_idle and the
// three wrappers' boundary-cell idle levels, each of the same cycle.
// Latency: the descriptor request adds one cycle at this end; AR leaves the
// read DMA's AR buffer; rdma_idle shows the state of three cycles before.
// Handshakes: valid/ready through the skid buffer and the AR buffer. Clear:
// the descriptor skid buffer takes the window of seq's boundary-cell flush
// copy (bnd_flush). Every output is a flop of lsn_rdma_req, of the skid
// buffer or of this wrapper.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_rdma_req #(
    parameter integer LCW = 409,                     // LC_W of lsn_defs.vh
    parameter integer PCW = 140,                     // PC_W of lsn_defs.vh
    parameter integer DW  = `LSN_AXI_DW,
    parameter integer IDW = `LSN_AXI_IDW,
    parameter integer BL  = $clog2(`LSN_AXI_DW / 8)  // beat-address bits
) (
    input  wire            clk,
    input  wire            rst_n,
    // sequencer partition: control, configuration, kernel-pass command
    input  wire [    66:0] rd_ctl,          // LSN_HB_RDCTL_W
    input  wire            bnd_flush,
    input  wire [ LCW-1:0] layer_cfg,
    input  wire [ PCW-1:0] pass_cfg,
    // AR to the bus partition (payload as lsn_bnd_defs.vh, Host side)
    output wire            ar_valid,
    input  wire            ar_ready,
    output wire [IDW+43:0] ar_pl,           // LSN_HB_AX_W: {id, addr, len[3:0]}
    // descriptor request (sequencer partition)
    input  wire            dsc_req_valid,
    output wire            dsc_req_ready,
    input  wire [    39:7] dsc_req_addr,
    // kernel loader and input side: stops and the reserved slot
    input  wire            kd_stop,
    input  wire [     7:0] gx_done,         // the unpacker's in_grp_done (input side flop)
    input  wire [     2:0] gx_rsv_grp,      // the group it parses (input side flop)
    // to the response side (flops of lsn_rdma_req)
    output wire            al_valid,
    output wire [     3:0] al_id,
    output wire [     3:0] al_cli,
    output wire [     3:0] al_len,
    output wire [   39:BL] al_addr,
    output wire            al_rlast,
    output wire [     9:0] clr_cli,         // also to the staging side (bits 9:2)
    output wire            kst_s1,
    output wire            kgen,
    // from the response side (its flops)
    input  wire [    15:0] free_mask,
    input  wire            fr_valid,
    input  wire [     3:0] fr_cli,
    input  wire            de_valid,
    input  wire [     3:0] de_cli,
    input  wire            rsp_idle,
    input  wire            rsp_cells_idle,  // its boundary cells, two cycles back
    // from the staging side (its flops)
    input  wire [     7:0] lse_ret,
    input  wire            stg_idle,
    input  wire            stg_cells_idle,  // its boundary cells, two cycles back
    // status: every part of the read DMA partitions idle (registered)
    output wire            rdma_idle
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || IDW != LSN_AXI_IDW || BL != $clog2(
            DW / 8
        )) begin : g_bad_param
      $error("lsn_part_rdma_req: parameters differ from lsn_defs.vh");
    end
    if (LSN_HB_RDCTL_W != 67 || LSN_HB_AX_W != IDW + 44) begin : g_bad_links
      $error("lsn_part_rdma_req: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ link fields
  wire           rd_flush;
  wire           rd_pass_start;
  wire           rd_kp_start;
  wire [   31:0] kp_koff;
  wire [   31:0] kp_kbytes;
  wire [IDW-1:0] ar_id;
  wire [   39:0] ar_addr;
  wire [    7:0] ar_len;

  assign {kp_kbytes, kp_koff, rd_kp_start, rd_pass_start, rd_flush} = rd_ctl;
  // ar_len [7:4] is zero (bursts of up to 16 beats): only [3:0] crosses
  assign ar_pl = {ar_id, ar_addr, ar_len[3:0]};

  // ------------------------------------------------------------------ descriptor request
  wire        clr_win;
  wire        dr_rx_valid;
  wire        u_dsc_req_ready;
  wire [39:7] u_dsc_req_addr;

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

  // ------------------------------------------------------------------ request side
  wire rd_idle;

  lsn_rdma_req #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW),
      .BL (BL)
  ) u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (rd_flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (rd_pass_start),
      .kp_start     (rd_kp_start),
      .kp_koff      (kp_koff),
      .kp_kbytes    (kp_kbytes),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .dsc_req_valid(dr_rx_valid),
      .dsc_req_ready(u_dsc_req_ready),
      .dsc_req_addr ({u_dsc_req_addr, 7'd0}),
      .kd_stop      (kd_stop),
      .in_grp_done  (gx_done),
      .rsv_grp      (gx_rsv_grp),
      .al_valid     (al_valid),
      .al_id        (al_id),
      .al_cli       (al_cli),
      .al_len       (al_len),
      .al_addr      (al_addr),
      .al_rlast     (al_rlast),
      .clr_cli      (clr_cli),
      .kst_s1       (kst_s1),
      .kgen         (kgen),
      .free_mask    (free_mask),
      .fr_valid     (fr_valid),
      .fr_cli       (fr_cli),
      .de_valid     (de_valid),
      .de_cli       (de_cli),
      .rsp_idle     (rsp_idle),
      .lse_ret      (lse_ret),
      .stg_idle     (stg_idle),
      .rd_idle      (rd_idle)
  );

  // ------------------------------------------------------------------ idle
  // rd_idle shows the read DMA's state of two cycles before; each wrapper's
  // boundary-cell level is registered twice to show the same cycle, so a
  // request or a beat on its way between a skid buffer and the read DMA is
  // always seen by one of them.
  reg dr_idle_s1;
  reg dr_idle_s2;
  reg idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_idle_s1 <= 1'b0;
      dr_idle_s2 <= 1'b0;
      idle_q     <= 1'b0;
    end else begin
      dr_idle_s1 <= !dr_rx_valid;
      dr_idle_s2 <= dr_idle_s1;
      idle_q     <= rd_idle && dr_idle_s2 && rsp_cells_idle && stg_cells_idle;
    end
  end

  assign rdma_idle = idle_q;

  wire unused_ar_len = ^ar_len[7:4];

endmodule
