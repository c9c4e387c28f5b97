// ----------------------------------------------------------------------------
// lsn_part_alloc: the pixel allocator as a partition (partitions page, Input
// side).
//
// Contents: lsn_alloc (its input skid buffer takes the pixel bus from the
// merge's skid buffer in lsn_part_pmem) and the lane sender lsn_bnd_lane_tx
// to the C lane links.
// Latency: px_ready leaves the allocator's skid buffer (a flop), the lane
// links leave the lane sender's flops, alloc_idle one flop; a bundle reaches
// the lane FIFOs in the same cycle as with the merge in this partition.
// Handshakes: pixel bus valid/ready; lane links on credits.
// Control: layer_cfg stable through the layer; flush is the input side's
// copy, LSN_BND_CTL_LAT after seq's.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_alloc #(
    parameter integer LCW = 409,              // LC_W of lsn_defs.vh
    parameter integer C   = `LSN_NUM_SLICES,
    parameter integer EW  = 42                // PXE_W of lsn_defs.vh
) (
    input  wire            clk,
    input  wire            rst_n,
    // control (the input side's copies)
    input  wire [ LCW-1:0] layer_cfg,
    input  wire            flush,
    // pixel bus from lsn_part_pmem
    input  wire            px_valid,
    output wire            px_ready,   // flop
    input  wire [     3:0] px_pix,
    input  wire [4*16-1:0] px_value,
    input  wire [4*10-1:0] px_chan,
    input  wire [ 4*3-1:0] px_row,
    input  wire [     9:0] px_col,
    input  wire            px_eoc,
    input  wire            px_eos,
    // lane links to the slices
    output wire [   C-1:0] lx_valid,
    output wire [C*EW-1:0] lx_entry,
    input  wire [   C-1:0] lx_credit,
    // status (flop)
    output wire            alloc_idle
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W || C != LSN_C || EW != PXE_W) begin : g_bad_param
      $error("lsn_part_alloc: parameters differ from lsn_defs.vh");
    end
  endgenerate

  wire [   C-1:0] sl_valid;
  wire [   C-1:0] sl_pop;
  wire [C*EW-1:0] sl_entry;
  wire            al_idle;
  wire            lane_tx_idle;

  lsn_alloc #(
      .LCW(LCW),
      .C  (C),
      .EW (EW)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .layer_cfg (layer_cfg),
      .px_valid  (px_valid),
      .px_ready  (px_ready),
      .px_pix    (px_pix),
      .px_value  (px_value),
      .px_chan   (px_chan),
      .px_row    (px_row),
      .px_col    (px_col),
      .px_eoc    (px_eoc),
      .px_eos    (px_eos),
      .sl_valid  (sl_valid),
      .sl_pop    (sl_pop),
      .sl_entry  (sl_entry),
      .alloc_idle(al_idle)
  );

  lsn_bnd_lane_tx #(
      .C    (C),
      .EW   (EW),
      .DEPTH(LSN_BND_LANE_DEPTH)
  ) u_lane_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (flush),
      .cluster_log2(layer_cfg[LC_CLOG2+:LC_CLOG2_W]),
      .sl_valid    (sl_valid),
      .sl_entry    (sl_entry),
      .sl_pop      (sl_pop),
      .lx_valid    (lx_valid),
      .lx_entry    (lx_entry),
      .lx_credit   (lx_credit),
      .tx_idle     (lane_tx_idle)
  );

  // A bundle offered now is in the allocator in the next cycle: it counts as
  // busy already, so that the AND with the merge's idle in lsn_part_pmem
  // (one flop earlier) never shows a gap while a bundle crosses.
  reg idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= al_idle & lane_tx_idle & ~px_valid;
    end
  end

  assign alloc_idle = idle_q;

endmodule
