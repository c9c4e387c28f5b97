// ----------------------------------------------------------------------------
// lsn_part_pred: PRE's reduction partition (partitions page, PRE side).
// lsn_pre_red: the scheduler with every slice's fill count, the chunk-slot
// counter and the credit_ret flops, the read command to the column
// partitions and the bias request to the kernel-loader partition (flops),
// the lane select, the reduction tree and the bias add, whose register is
// the unit link to the activation partition (lsn_part_pact); the final
// merge of PRE's SEC-DED events; the pass done; the collection of the PRE
// side's idle, stall and progress levels. No RAM, MBIST bus or filter.
// Latency: credit_ret from its flop with no stage added (the credit loop is
// unchanged); read command and bias request one cycle after the scheduler's
// decision; unit link from the bias-add register (s5+LV); events, pass done,
// idle, stall, progress one output flop after the unit's own flops (the
// events: this partition's column-buffer register and the activation
// partition's register, merged into the output flop, column buffers first).
// Handshakes: the hand-off is credit based; the unit link a pipelined valid
// whose chunk slots come back on ck_slot_ret (a flop of lsn_part_pact).
// Clear: every stage by flush itself (no boundary cell here).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_pred #(
    parameter integer LCW      = 409,                          // LC_W of lsn_defs.vh
    parameter integer PCW      = 140,                          // PC_W of lsn_defs.vh
    parameter integer C        = `LSN_NUM_SLICES,
    parameter integer GW       = $clog2(`LSN_NUM_SLICES) + 1,  // unit-group index width
    // PRE SEC-DED event address bits that cross: {slice, unit, RAM, word}
    parameter integer PRE_EA_W = $clog2(`LSN_NUM_SLICES) + 9
) (
    input  wire                clk,
    input  wire                rst_n,
    // control (the PRE side's copies)
    input  wire [     LCW-1:0] layer_cfg,
    input  wire [     PCW-1:0] pass_cfg,
    input  wire                pass_start,
    input  wire                flush,
    // column hand-off valids and credits
    input  wire [       C-1:0] slc_hand_valid,
    output wire [       C-1:0] slc_credit_ret,
    // read command to the column partitions (flops)
    output wire                rc_valid,
    output wire [      GW-1:0] rc_g,
    output wire                rc_row,
    output wire [         1:0] rc_ptr,
    output wire                rc_consume,
    // decoded values and decoder flags of the column partitions
    input  wire [ C*16*32-1:0] col_data,
    input  wire [     C*4-1:0] col_ce,
    input  wire [     C*4-1:0] col_ue,
    // bias requests to the kernel-loader partition (flops), biases back
    output wire                br_valid,
    output wire [      GW-1:0] br_grp,
    output wire [         4:0] br_cnt,
    output wire                br_bank,
    input  wire [   16*32-1:0] bias_rd,
    // unit link to lsn_part_pact (the bias-add flops) and its replies (flops)
    output wire                ux_valid,
    output wire [   16*32-1:0] ux_acc,
    output wire [    GW+9-1:0] ux_tag,          // {pass_end, row_end, cnt, last, first, g}
    input  wire                ck_slot_ret,
    input  wire                act_ce_ev,
    input  wire [PRE_EA_W-1:0] act_ce_addr,
    input  wire                act_ue_ev,
    input  wire [PRE_EA_W-1:0] act_ue_addr,
    input  wire                pact_idle,
    // levels of lsn_part_penc and lsn_part_kload (their flops)
    input  wire                penc_last_acc,   // pulse: the wd_last bundle accepted
    input  wire                penc_idle,
    input  wire                penc_stall,
    input  wire                penc_progress,
    input  wire                kl_idle,
    input  wire                kl_progress,
    // status levels and events to the host side (flops)
    output wire                pre_pass_done,
    output wire                pre_idle,
    output wire                pre_ce_ev,
    output wire [PRE_EA_W-1:0] pre_ce_addr,
    output wire                pre_ue_ev,
    output wire [PRE_EA_W-1:0] pre_ue_addr,
    output wire                stall_output,
    output wire                pre_progress
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W || PCW != PC_W || C != LSN_C || GW != LSN_C_W + 1) begin : g_bad
      $error("lsn_part_pred: parameters differ from lsn_defs.vh");
    end
    if (PRE_EA_W != LSN_C_W + 9 || LSN_PRE_CREDITS != 4) begin : g_bad_ea
      $error("lsn_part_pred: the PRE SEC-DED event address or credits differ from PRE's");
    end
  endgenerate

  // ------------------------------------------------------------------ PRE: scheduler to bias add
  wire                pass_done_u;
  wire                red_idle;
  wire                ce_u;
  wire [PRE_EA_W-1:0] ce_addr_u;
  wire                ue_u;
  wire [PRE_EA_W-1:0] ue_addr_u;
  wire                col_stall;

  lsn_pre_red #(
      .LCW        (LCW),
      .PCW        (PCW),
      .C          (C),
      .CHUNK_DEPTH(32),
      .CREDITS    (LSN_PRE_CREDITS)
  ) u_red (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .layer_cfg  (layer_cfg),
      .pass_cfg   (pass_cfg),
      .pass_start (pass_start),
      .pass_done  (pass_done_u),
      .idle       (red_idle),
      .hand_valid (slc_hand_valid),
      .credit_ret (slc_credit_ret),
      .rc_valid   (rc_valid),
      .rc_g       (rc_g),
      .rc_row     (rc_row),
      .rc_ptr     (rc_ptr),
      .rc_consume (rc_consume),
      .col_data   (col_data),
      .col_ce     (col_ce),
      .col_ue     (col_ue),
      .br_valid   (br_valid),
      .br_grp     (br_grp),
      .br_cnt     (br_cnt),
      .br_bank    (br_bank),
      .bias_rd    (bias_rd),
      .ux_valid   (ux_valid),
      .ux_acc     (ux_acc),
      .ux_tag     (ux_tag),
      .ck_slot_ret(ck_slot_ret),
      .last_acc   (penc_last_acc),
      .act_ce_ev  (act_ce_ev),
      .act_ce_addr(act_ce_addr),
      .act_ue_ev  (act_ue_ev),
      .act_ue_addr(act_ue_addr),
      .ecc_ce_ev  (ce_u),
      .ecc_ce_addr(ce_addr_u),
      .ecc_ue_ev  (ue_u),
      .ecc_ue_addr(ue_addr_u),
      .col_stall  (col_stall)
  );

  // ------------------------------------------------------------------ output register
  reg                 pass_done_q;
  reg                 idle_q;
  reg                 ce_q;
  reg                 ue_q;
  reg  [PRE_EA_W-1:0] ce_addr_q;
  reg  [PRE_EA_W-1:0] ue_addr_q;
  reg                 col_stall_q;
  reg                 stall_q;
  reg                 progress_q;

  // idle: this partition's units empty (the unit link's register included),
  // and the activation, kernel-loader and encoder partitions idle (each of
  // their flops includes its link inputs in flight: the unit link, kd_valid,
  // the chunk link)
  wire                idle_d = red_idle && pact_idle && penc_idle && kl_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_q <= 1'b0;
      idle_q      <= 1'b1;
      ce_q        <= 1'b0;
      ue_q        <= 1'b0;
      col_stall_q <= 1'b0;
      stall_q     <= 1'b0;
      progress_q  <= 1'b0;
    end else begin
      pass_done_q <= pass_done_u;
      idle_q      <= idle_d;
      ce_q        <= ce_u;
      ue_q        <= ue_u;
      // both stall terms cross two flops, as before the cut
      col_stall_q <= col_stall;
      stall_q     <= col_stall_q || penc_stall;
      progress_q  <= kl_progress || penc_progress;
    end
  end

  always @(posedge clk) begin
    if (ce_u) ce_addr_q <= ce_addr_u;
    if (ue_u) ue_addr_q <= ue_addr_u;
  end

  assign pre_pass_done = pass_done_q;
  assign pre_idle      = idle_q;
  assign pre_ce_ev     = ce_q;
  assign pre_ce_addr   = ce_addr_q;
  assign pre_ue_ev     = ue_q;
  assign pre_ue_addr   = ue_addr_q;
  assign stall_output  = stall_q;
  assign pre_progress  = progress_q;

endmodule
