// ----------------------------------------------------------------------------
// lsn_rdma_stg: staging side of the read DMA (one layout partition).
//
// Function: the head-buffer RAM with one staging region per input group,
//   its read scheduler and the groups' 4-beat output FIFOs (lsn_rdma_stage),
//   and the group ports: in_avail shows which groups have a head beat,
//   in_valid/in_data/in_end show group in_sel, in_ready pops it. Group
//   beats arrive from the response side's staging register (sw_*), each
//   with the injection kind of its HBR write (sw_inj).
// Latency: HBR write in the cycle after sw_valid (lsn_rdma_stage's write
//   stage W1); a staged beat reaches its output FIFO three cycles after its
//   HBR read; lease returns and the ECC events leave from flops one cycle
//   after the read and the decode.
// Handshakes: sw_* is a push without back-pressure (the lease guarantees the
//   row); valid/ready on the group port, in_valid and in_data follow in_sel
//   in the same cycle. Every output toward the other two sides is a flop:
//   lse_ret, stg_idle, hbr_ce, hbr_ue, hbr_row; hbr_mbist_rdata is the HBR
//   wrapper's raw MBIST read data (registered in the response side).
// ----------------------------------------------------------------------------
module lsn_rdma_stg #(
    parameter integer DW = `LSN_AXI_DW  // AXI data width
) (
    input  wire          clk,
    input  wire          rst_n,
    // group beats from the response side's staging register
    input  wire          sw_valid,
    input  wire [   2:0] sw_grp,
    input  wire [DW+1:0] sw_data,         // {err, end, data}
    input  wire [   1:0] sw_inj,          // injection kind of this HBR write
    // group clears from the request side (clr_cli[9:2])
    input  wire [   7:0] clr_grp,
    // to the request side (flops)
    output wire [   7:0] lse_ret,         // one beat of lease back per group
    output wire          stg_idle,        // registered
    // input group ports
    input  wire [   2:0] in_sel,          // group delivered on in_valid/in_data
    output wire [   7:0] in_avail,        // group g has a head beat
    output wire          in_valid,
    input  wire          in_ready,
    output wire [DW-1:0] in_data,
    output wire          in_end,          // last beat of the group's stride region
    // ECC events to the response side (flops)
    output wire          hbr_ce,
    output wire          hbr_ue,
    output wire [  10:0] hbr_row,         // HBR row of the event
    // MBIST and scan
    input  wire          scan_en,
    input  wire          mbist_en,
    input  wire [   7:0] mbist_id,
    input  wire [  15:0] mbist_addr,
    input  wire          mbist_we,
    input  wire [ 143:0] mbist_wdata,
    output wire [ 143:0] hbr_mbist_rdata  // raw RAM read data
);

  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer NGRP = LSN_MAX_GROUPS;
  localparam integer LEASE = LSN_RD_LEASE;  // staging beats per group (the request side's lease)

  generate
    if ((DW != 64 && DW != 128) || NGRP != 8) begin : g_bad_param
      $error("lsn_rdma_stg: DW must be 64 or 128 and 8 groups");
    end
    if (LSN_RD_HBR_ROW_W != 11 || NGRP * LEASE != (1 << LSN_RD_HBR_ROW_W)) begin : g_bad_row
      $error("lsn_rdma_stg: hbr_row is 11 bits: 8 groups of LSN_RD_LEASE rows");
    end
  endgenerate

  // ---------------------------------------------------------------- staging regions
  wire [   NGRP-1:0] hb_valid;
  wire [   NGRP-1:0] hb_ready;
  wire [NGRP*DW-1:0] hb_data;
  wire [   NGRP-1:0] hb_end;
  wire [   NGRP-1:0] hb_err;
  wire               stage_idle;
  wire [       39:0] err_addr;
  wire               hbr_inj_done;

  lsn_rdma_stage #(
      .DW       (DW),
      .NGRP     (NGRP),
      .REG_DEPTH(LEASE),
      .HB_DEPTH (4)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .sw_valid   (sw_valid),
      .sw_grp     (sw_grp),
      .sw_data    (sw_data),
      .clr_grp    (clr_grp),
      .ret        (lse_ret),
      .hb_valid   (hb_valid),
      .hb_ready   (hb_ready),
      .hb_data    (hb_data),
      .hb_end     (hb_end),
      .hb_err     (hb_err),
      .stg_idle   (stage_idle),
      .ce_ev      (hbr_ce),
      .ue_ev      (hbr_ue),
      .err_addr   (err_addr),
      .inj_ecc    (sw_inj),
      .inj_done   (hbr_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(hbr_mbist_rdata)
  );

  // the event address is 0x800 + row: only the row register crosses
  assign hbr_row = err_addr[LSN_RD_HBR_ROW_W-1:0];

  // ---------------------------------------------------------------- group ports
  // A group being cleared shows no beat in the clear cycle.
  wire [NGRP-1:0] hb_show = hb_valid & ~clr_grp;

  assign in_avail = hb_show;
  assign in_valid = hb_show[in_sel];
  assign in_data  = hb_data[in_sel*DW+:DW];
  assign in_end   = hb_end[in_sel];

  genvar gg;
  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_grp_ready
      assign hb_ready[gg] = in_ready & (in_sel == gg) & hb_show[gg];
    end
  endgenerate

  // ---------------------------------------------------------------- status
  reg stg_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_idle_q <= 1'b0;
    end else begin
      stg_idle_q <= stage_idle;
    end
  end

  assign stg_idle = stg_idle_q;

  // the response side forms the HBR injection done from the same flops;
  // group beats carry no error to the group port; the event address above
  // the row is the constant 0x800.
  wire unused_ok = ^{hbr_inj_done, hb_err, err_addr[39:LSN_RD_HBR_ROW_W]};

endmodule
