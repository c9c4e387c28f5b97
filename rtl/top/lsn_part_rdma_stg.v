// ----------------------------------------------------------------------------
// lsn_part_rdma_stg: staging side of the read DMA partitions (partitions
// page, Read DMA: request side, response side and staging side).
//
// lsn_rdma_stg (head-buffer RAM with the staging regions, their read
// scheduler, the group output FIFOs and ports) and the group-stream sender
// (lsn_bnd_grp_tx), whose idle level is registered twice.
// Latency: none added on the group link (the sender's output flops are the
// link's); the lease returns, events and idle levels leave from flops.
// Handshakes: credits on the group link; the sender takes the window of
// seq's boundary-cell flush copy (bnd_flush). The sender passes gx_done and
// gx_rsv_grp on to the read DMA's in_grp_done and rsv_grp, which the
// request side takes from the same ports of lsn_part_rdma. hbr_mbist_rdata
// is the HBR's raw MBIST read data, registered in lsn_part_rdma_rsp.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_rdma_stg #(
    parameter integer DW = `LSN_AXI_DW
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          bnd_flush,
    // group link to the input side
    output wire          gx_valid,
    output wire [   2:0] gx_grp,
    output wire [DW-1:0] gx_data,
    output wire          gx_end,
    input  wire [   7:0] gx_credit,
    input  wire [   7:0] gx_done,
    input  wire [   2:0] gx_rsv_grp,
    // from the request side (its flops)
    input  wire [   7:0] clr_grp,          // clr_cli[9:2]
    // to the request side (flops)
    output wire [   7:0] lse_ret,
    output wire          stg_idle,
    output wire          stg_cells_idle,   // the group-stream sender, two cycles back
    // from the response side (its flops)
    input  wire          sw_valid,
    input  wire [   2:0] sw_grp,
    input  wire [DW+1:0] sw_data,
    input  wire [   1:0] sw_inj,
    // to the response side (flops; raw MBIST read data)
    output wire          hbr_ce,
    output wire          hbr_ue,
    output wire [  10:0] hbr_row,
    output wire [ 143:0] hbr_mbist_rdata,
    // test: the read DMA's copy of the MBIST bus
    input  wire          scan_en,
    input  wire [ 169:0] mbist_cp          // LSN_HB_MB_W: {wdata, we, addr, id, en}
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  generate
    if (DW != LSN_AXI_DW || LSN_MAX_GROUPS != 8) begin : g_bad_param
      $error("lsn_part_rdma_stg: parameters differ from lsn_defs.vh (8 groups)");
    end
    if (LSN_HB_MB_W != 170) begin : g_bad_links
      $error("lsn_part_rdma_stg: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  wire         mbist_en;
  wire [  7:0] mbist_id;
  wire [ 15:0] mbist_addr;
  wire         mbist_we;
  wire [143:0] mbist_wdata;

  assign {mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en} = mbist_cp;

  // ------------------------------------------------------------------ staging side
  wire [   2:0] u_in_sel;
  wire [   7:0] u_in_avail;
  wire          u_in_valid;
  wire          u_in_ready;
  wire [DW-1:0] u_in_data;
  wire          u_in_end;

  lsn_rdma_stg #(
      .DW(DW)
  ) u_stg (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_valid       (sw_valid),
      .sw_grp         (sw_grp),
      .sw_data        (sw_data),
      .sw_inj         (sw_inj),
      .clr_grp        (clr_grp),
      .lse_ret        (lse_ret),
      .stg_idle       (stg_idle),
      .in_sel         (u_in_sel),
      .in_avail       (u_in_avail),
      .in_valid       (u_in_valid),
      .in_ready       (u_in_ready),
      .in_data        (u_in_data),
      .in_end         (u_in_end),
      .hbr_ce         (hbr_ce),
      .hbr_ue         (hbr_ue),
      .hbr_row        (hbr_row),
      .scan_en        (scan_en),
      .mbist_en       (mbist_en),
      .mbist_id       (mbist_id),
      .mbist_addr     (mbist_addr),
      .mbist_we       (mbist_we),
      .mbist_wdata    (mbist_wdata),
      .hbr_mbist_rdata(hbr_mbist_rdata)
  );

  // ------------------------------------------------------------------ group-stream sender
  wire       grp_tx_idle;
  wire [7:0] u_in_grp_done;
  wire [2:0] u_rsv_grp;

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

  // ------------------------------------------------------------------ idle
  // registered twice: the same cycle as rd_idle (lsn_part_rdma_req)
  reg cells_idle_s1;
  reg cells_idle_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_idle_s1 <= 1'b0;
      cells_idle_s2 <= 1'b0;
    end else begin
      cells_idle_s1 <= grp_tx_idle;
      cells_idle_s2 <= cells_idle_s1;
    end
  end

  assign stg_cells_idle = cells_idle_s2;

  // in_grp_done and rsv_grp are gx_done and gx_rsv_grp passed through: the
  // request side takes them from the ports of lsn_part_rdma
  wire unused_pass = ^{u_in_grp_done, u_rsv_grp};

endmodule
