// ----------------------------------------------------------------------------
// lsn_part_pred: PRE's reduction partition (partitions page, PRE side).
// lsn_pre_red: the scheduler with every slice's fill count and the
// credit_ret flops, the read command to the column partitions and the bias
// request to the kernel-loader partition (flops), the lane select, the
// reduction tree, rescale, the pool state and the chunk FIFO; the chunk
// link's sending skid buffer; the PRE SEC-DED injection filter; the
// collection of the PRE side's status levels and MBIST read data; two MBIST
// bus copies (chunk FIFO, pool state) from the block's port.
// Latency: credit_ret from its flop with no stage added (the credit loop is
// unchanged); read command and bias request one cycle after the scheduler's
// decision; events, pass done, idle, stall, progress one output flop after
// the unit's own flop; the PRE side's raw MBIST read data (column
// partitions, kernel-loader partition, this partition's RAMs) ORed and
// registered here, in the stage of the former PRE partition's flop.
// Handshakes: chunk link valid/ready (lsn_skid_buf, outputs from flops); the
// hand-off is credit based.
// Injection: the filter's done is the PRE write cycle (any slice's
// hand_valid, or a chunk or pool-state write), the same term as in every
// column partition; this filter alone drives inj_done_pre.
// Clear: the skid buffer by this partition's window (LSN_BND_CLR_LEN).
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
    // read command and PRE write cycle to the column partitions (flops)
    output wire                rc_valid,
    output wire [      GW-1:0] rc_g,
    output wire                rc_row,
    output wire [         1:0] rc_ptr,
    output wire                rc_consume,
    output wire                wr_cycle,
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
    // chunk link to lsn_part_penc
    output wire                cx_valid,
    input  wire                cx_ready,
    output wire [       262:0] cx_data,
    // levels of lsn_part_penc and lsn_part_kload (their flops)
    input  wire                penc_last_acc,    // pulse: the wd_last bundle accepted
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
    input  wire [         1:0] inj_ecc_pre,
    output wire                inj_done_pre,
    input  wire                inj_once,
    output wire                stall_output,
    output wire                pre_progress,
    // test: the block's MBIST port {wdata, we, addr, id, en} and PORT_ENABLE
    // for this partition's RAMs; the PRE side's read data
    input  wire                scan_en,
    input  wire [       169:0] mb_port,          // LSN_HB_MB_W
    input  wire                mb_port_enable,
    input  wire [   C*144-1:0] col_mbist_rdata,  // column partitions, raw
    input  wire [       143:0] kl_mbist_rdata,   // kernel-loader partition, raw
    output wire [       143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer CK_W = 263;  // chunk: {pass_end, row_end, cnt, 16 pixels}

  generate
    if (LCW != LC_W || PCW != PC_W || C != LSN_C || GW != LSN_C_W + 1) begin : g_bad
      $error("lsn_part_pred: parameters differ from lsn_defs.vh");
    end
    if (PRE_EA_W != LSN_C_W + 9 || LSN_PRE_CREDITS != 4) begin : g_bad_ea
      $error("lsn_part_pred: the PRE SEC-DED event address or credits differ from PRE's");
    end
  endgenerate

  // ------------------------------------------------------------------ clear window
  wire clr_win;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(flush),
      .clr_win  (clr_win)
  );

  // ------------------------------------------------------------------ injection filter
  wire [1:0] red_inj_ecc;
  wire       red_inj_wr;
  wire       wr_now = (|slc_hand_valid) || red_inj_wr;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_pre),
      .once     (inj_once),
      .done_out (inj_done_pre),
      .req_unit (red_inj_ecc),
      .done_unit(wr_now && (|red_inj_ecc) && !scan_en)
  );

  // ------------------------------------------------------------------ PRE: scheduler to chunk FIFO
  wire                pass_done_u;
  wire                red_idle;
  wire                ck_valid;
  wire                ck_ready;
  wire [    CK_W-1:0] ck_data;
  wire                ce_u;
  wire [PRE_EA_W-1:0] ce_addr_u;
  wire                ue_u;
  wire [PRE_EA_W-1:0] ue_addr_u;
  wire                col_stall;
  wire [       143:0] red_mbist_rdata;

  // MBIST bus copies (partitions page, MBIST bus copies): copy 0 for the chunk
  // FIFO's two RAMs (144-bit codeword), copy 1 for the pool state's two RAMs;
  // each registers mbist_addr[5:0] (the RAM half and the word)
  wire [         1:0] mb_en;
  wire [        15:0] mb_id;
  wire [        31:0] mb_addr;
  wire [         1:0] mb_we;
  wire [       287:0] mb_wdata;

  lsn_bnd_mbcp #(
      .NCP(2),
      .AW (6),
      .DW (144)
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

  lsn_pre_red #(
      .LCW        (LCW),
      .PCW        (PCW),
      .C          (C),
      .CHUNK_DEPTH(32),
      .CREDITS    (LSN_PRE_CREDITS),
      .POOL_DEPTH (32),
      .MB_NCP     (2)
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
      .ck_valid   (ck_valid),
      .ck_ready   (ck_ready),
      .ck_data    (ck_data),
      .last_acc   (penc_last_acc),
      .ecc_ce_ev  (ce_u),
      .ecc_ce_addr(ce_addr_u),
      .ecc_ue_ev  (ue_u),
      .ecc_ue_addr(ue_addr_u),
      .inj_ecc    (red_inj_ecc),
      .inj_wr     (red_inj_wr),
      .wr_cycle   (wr_cycle),
      .col_stall  (col_stall),
      .scan_en    (scan_en),
      .mbist_en   (mb_en),
      .mbist_id   (mb_id),
      .mbist_addr (mb_addr),
      .mbist_we   (mb_we),
      .mbist_wdata(mb_wdata),
      .mbist_rdata(red_mbist_rdata)
  );

  // ------------------------------------------------------------------ chunk link sender
  lsn_skid_buf #(
      .WIDTH(CK_W)
  ) u_cx_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (ck_valid),
      .in_ready (ck_ready),
      .in_data  (ck_data),
      .out_valid(cx_valid),
      .out_ready(cx_ready),
      .out_data (cx_data)
  );

  // ------------------------------------------------------------------ output register
  reg                    pass_done_q;
  reg                    idle_q;
  reg                    ce_q;
  reg                    ue_q;
  reg     [PRE_EA_W-1:0] ce_addr_q;
  reg     [PRE_EA_W-1:0] ue_addr_q;
  reg                    col_stall_q;
  reg                    stall_q;
  reg                    progress_q;
  reg     [       143:0] mbist_rdata_q;

  // idle: this partition's units and the chunk link's sender empty, and the
  // kernel-loader and encoder partitions idle (each includes its inputs in
  // flight)
  wire                   idle_d = red_idle && !cx_valid && penc_idle && kl_idle;

  reg     [       143:0] mb_or;
  integer                m;

  always @(*) begin
    mb_or = red_mbist_rdata | kl_mbist_rdata;
    for (m = 0; m < C; m = m + 1) begin
      mb_or = mb_or | col_mbist_rdata[m*144+:144];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_q   <= 1'b0;
      idle_q        <= 1'b1;
      ce_q          <= 1'b0;
      ue_q          <= 1'b0;
      col_stall_q   <= 1'b0;
      stall_q       <= 1'b0;
      progress_q    <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      pass_done_q   <= pass_done_u;
      idle_q        <= idle_d;
      ce_q          <= ce_u;
      ue_q          <= ue_u;
      // both stall terms cross two flops, as before the cut
      col_stall_q   <= col_stall;
      stall_q       <= col_stall_q || penc_stall;
      progress_q    <= kl_progress || penc_progress;
      mbist_rdata_q <= mb_or;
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
  assign mbist_rdata   = mbist_rdata_q;

endmodule
