// ----------------------------------------------------------------------------
// lsn_part_pcol: a column partition of the PRE side, one slice's column
// buffers (partitions page, PRE side).
// lsn_pre_colslice: the slice's 16 column-buffer RAMs with their encoders,
// the read of its 4 codewords of a unit and their SEC-DED decode; the PRE
// SEC-DED injection filter. One module for every slice: slice_idx is an
// input tied by lsn_npu (the slice's hand-off select, the MBIST identifier
// LSN_MB_ID_PRE + slice_idx, the slice group).
// Latency: hand-off written at the end of its cycle; read command (from
// lsn_part_pred's flops) in cycle n -> col_data, col_ce, col_ue in n+3 from
// flops. mbist_rdata is the RAMs' raw MBIST read data, unregistered
// (lsn_part_pact registers it; exempt from the registered-boundary rule).
// MBIST: four bus copies from the block's port, each for four of the RAMs.
// Injection: the filter's done is the PRE write cycle (any slice's
// hand_valid, or wr_cycle: lsn_part_pact's chunk or pool-state write), the
// same term in every PRE-side partition, so with ONCE all filters mask from
// the same cycle and one write cycle is corrupted.
// Handshakes: none (hand-off with credits counted by lsn_part_pred; the read
// command a pipelined valid).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_pcol #(
    parameter integer LCW = 409,                         // LC_W of lsn_defs.vh
    parameter integer PCW = 140,                         // PC_W of lsn_defs.vh
    parameter integer C   = `LSN_NUM_SLICES,
    parameter integer SW  = $clog2(`LSN_NUM_SLICES),
    parameter integer GW  = $clog2(`LSN_NUM_SLICES) + 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [    SW-1:0] slice_idx,       // tied: this partition's slice
    // control (the PRE side's copies)
    input  wire [   LCW-1:0] layer_cfg,
    input  wire [   PCW-1:0] pass_cfg,
    input  wire              pass_start,
    input  wire              flush,
    // column hand-off: every slice's valid, this slice's data
    input  wire [     C-1:0] slc_hand_valid,
    input  wire [16*128-1:0] hand_data,       // LSN_HAND_W bits per MAC block
    // read command from lsn_part_pred, PRE write cycle from lsn_part_pact (flops)
    input  wire              rc_valid,
    input  wire [    GW-1:0] rc_g,
    input  wire              rc_row,
    input  wire [       1:0] rc_ptr,
    input  wire              rc_consume,
    input  wire              wr_cycle,
    // decoded values and decoder flags to lsn_part_pred (flops)
    output wire [ 16*32-1:0] col_data,
    output wire [       3:0] col_ce,
    output wire [       3:0] col_ue,
    // PRE SEC-DED injection (from safety)
    input  wire [       1:0] inj_ecc_pre,
    input  wire              inj_once,
    // test
    input  wire              scan_en,
    input  wire [     169:0] mb_port,         // the block's MBIST port, LSN_HB_MB_W
    input  wire              mb_port_enable,  // MBIST_CTRL.PORT_ENABLE
    output wire [     143:0] mbist_rdata      // raw (exempt)
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W || PCW != PC_W || C != LSN_C || SW != LSN_C_W ||
        GW != LSN_C_W + 1) begin : g_bad
      $error("lsn_part_pcol: parameters differ from lsn_defs.vh");
    end
    if (LSN_HAND_W != 128 || LSN_PRE_CREDITS != 4 || PC_NP_M1_W != 8) begin : g_bad_hand
      $error("lsn_part_pcol: 128 hand-off bits per block, 4 column buffers, 8-bit NP_M1");
    end
  endgenerate

  // ------------------------------------------------------------------ injection filter
  // every PRE-side filter sees the same write cycle (partitions page)
  wire [1:0] col_inj_ecc;
  wire       wr_now = (|slc_hand_valid) || (wr_cycle && !flush);
  wire       unused_done;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_pre),
      .once     (inj_once),
      .done_out (unused_done),
      .req_unit (col_inj_ecc),
      .done_unit(wr_now && (|col_inj_ecc) && !scan_en)
  );

  // ------------------------------------------------------------------ column buffers
  wire         unused_cfg = &{1'b0, layer_cfg, pass_cfg, unused_done};

  // MBIST bus copies (partitions page, MBIST bus copies): copy c for the
  // column-buffer RAMs 4c..4c+3 (137-bit codewords, mbist_addr[8:0])
  wire [  3:0] mb_en;
  wire [ 31:0] mb_id;
  wire [ 63:0] mb_addr;
  wire [  3:0] mb_we;
  wire [575:0] mb_wdata;

  lsn_bnd_mbcp #(
      .NCP(4),
      .AW (9),
      .DW (137)
  ) u_mbcp (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_enable(mb_port_enable),
      .mb_port    (mb_port),
      .cp_en      (mb_en),
      .cp_id      (mb_id),
      .cp_addr    (mb_addr),
      .cp_we      (mb_we),
      .cp_wdata   (mb_wdata)
  );

  lsn_pre_colslice #(
      .C     (C),
      .GW    (GW),
      .NCB   (LSN_PRE_CREDITS),
      .CBD   (32),
      .MB_NCP(4)
  ) u_col (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_idx  (slice_idx),
      .flush      (flush),
      .pass_start (pass_start),
      .clog2      (layer_cfg[LC_CLOG2+:LC_CLOG2_W]),
      .int8       (layer_cfg[LC_INT8]),
      .np_m1      (pass_cfg[PC_NP_M1+:PC_NP_M1_W]),
      .hand_valid (slc_hand_valid[slice_idx]),
      .hand_data  (hand_data),
      .rc_valid   (rc_valid),
      .rc_g       (rc_g),
      .rc_row     (rc_row),
      .rc_ptr     (rc_ptr),
      .rc_consume (rc_consume),
      .col_data   (col_data),
      .col_ce     (col_ce),
      .col_ue     (col_ue),
      .inj_ecc    (col_inj_ecc),
      .scan_en    (scan_en),
      .mbist_en   (mb_en),
      .mbist_id   (mb_id),
      .mbist_addr (mb_addr),
      .mbist_we   (mb_we),
      .mbist_wdata(mb_wdata),
      .mbist_rdata(mbist_rdata)
  );

endmodule
