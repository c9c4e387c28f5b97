// ----------------------------------------------------------------------------
// lsn_part_pact: PRE's activation partition (partitions page, PRE side).
// lsn_pre_act: the unit link's receiving register, rounding, shift,
// saturation and ReLU, the pool state, the chunk FIFO with its read
// pipeline, the chunk-slot return and the event register of its RAMs; the
// chunk link's sending skid buffer; the PRE SEC-DED injection filter; two
// MBIST bus copies (chunk FIFO, pool state) from the block's port and the
// PRE side's MBIST read-data register.
// Latency: unit link (lsn_part_pred's bias-add flops) -> receiving register
// one cycle, chunk written three cycles later; ck_slot_ret one cycle after a
// chunk left; the PRE side's raw MBIST read data ORed and registered here, in
// the stage of the former PRE partition's flop; idle from one output flop.
// Handshakes: unit link a pipelined valid (chunk slots, no back-pressure);
// chunk link valid/ready (lsn_skid_buf, outputs from flops).
// Injection: the filter's done is the PRE write cycle (any slice's
// hand_valid, or a chunk or pool-state write here), the same term as in
// every column partition; this filter alone drives inj_done_pre.
// Clear: the skid buffer by this partition's window (LSN_BND_CLR_LEN).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_pact #(
    parameter integer LCW      = 409,                          // LC_W of lsn_defs.vh
    parameter integer C        = `LSN_NUM_SLICES,
    parameter integer GW       = $clog2(`LSN_NUM_SLICES) + 1,  // unit-group index width
    // PRE SEC-DED event address bits that cross: {slice, unit, RAM, word}
    parameter integer PRE_EA_W = $clog2(`LSN_NUM_SLICES) + 9
) (
    input  wire                clk,
    input  wire                rst_n,
    // control (the PRE side's copies)
    input  wire [     LCW-1:0] layer_cfg,
    input  wire                flush,
    // column hand-off valids (the PRE write cycle of the injection filter)
    input  wire [       C-1:0] slc_hand_valid,
    // unit link from lsn_part_pred (its bias-add flops) and the replies (flops)
    input  wire                ux_valid,
    input  wire [   16*32-1:0] ux_acc,
    input  wire [    GW+9-1:0] ux_tag,           // {pass_end, row_end, cnt, last, first, g}
    output wire                ck_slot_ret,
    output wire                act_ce_ev,
    output wire [PRE_EA_W-1:0] act_ce_addr,
    output wire                act_ue_ev,
    output wire [PRE_EA_W-1:0] act_ue_addr,
    output wire                pact_idle,
    // PRE write cycle to the column partitions (flop)
    output wire                wr_cycle,
    // chunk link to lsn_part_penc
    output wire                cx_valid,
    input  wire                cx_ready,
    output wire [       262:0] cx_data,
    // PRE SEC-DED injection (from safety); done to safety (flop)
    input  wire [         1:0] inj_ecc_pre,
    output wire                inj_done_pre,
    input  wire                inj_once,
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
    if (LCW != LC_W || C != LSN_C || GW != LSN_C_W + 1) begin : g_bad
      $error("lsn_part_pact: parameters differ from lsn_defs.vh");
    end
    if (PRE_EA_W != LSN_C_W + 9) begin : g_bad_ea
      $error("lsn_part_pact: the PRE SEC-DED event address differs from PRE's");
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
  wire [1:0] act_inj_ecc;
  wire       act_inj_wr;
  wire       wr_now = (|slc_hand_valid) || act_inj_wr;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_pre),
      .once     (inj_once),
      .done_out (inj_done_pre),
      .req_unit (act_inj_ecc),
      .done_unit(wr_now && (|act_inj_ecc) && !scan_en)
  );

  // ------------------------------------------------------------------ MBIST bus copies
  // partitions page, MBIST bus copies: copy 0 for the chunk FIFO's two RAMs
  // (144-bit codeword), copy 1 for the pool state's two RAMs; each registers
  // mbist_addr[5:0] (the RAM half and the word)
  wire [  1:0] mb_en;
  wire [ 15:0] mb_id;
  wire [ 31:0] mb_addr;
  wire [  1:0] mb_we;
  wire [287:0] mb_wdata;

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

  // ------------------------------------------------------------------ PRE: rescale to chunk FIFO
  wire            act_idle;
  wire            ck_valid;
  wire            ck_ready;
  wire [CK_W-1:0] ck_data;
  wire [   143:0] act_mbist_rdata;

  lsn_pre_act #(
      .LCW        (LCW),
      .C          (C),
      .TAG_W      (GW + 9),
      .CHUNK_DEPTH(32),
      .POOL_DEPTH (32),
      .MB_NCP     (2)
  ) u_act (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .layer_cfg  (layer_cfg),
      .in_valid   (ux_valid),
      .in_acc     (ux_acc),
      .in_tag     (ux_tag),
      .ck_valid   (ck_valid),
      .ck_ready   (ck_ready),
      .ck_data    (ck_data),
      .ck_slot_ret(ck_slot_ret),
      .ecc_ce_ev  (act_ce_ev),
      .ecc_ce_addr(act_ce_addr),
      .ecc_ue_ev  (act_ue_ev),
      .ecc_ue_addr(act_ue_addr),
      .inj_ecc    (act_inj_ecc),
      .inj_wr     (act_inj_wr),
      .wr_cycle   (wr_cycle),
      .idle       (act_idle),
      .scan_en    (scan_en),
      .mbist_en   (mb_en),
      .mbist_id   (mb_id),
      .mbist_addr (mb_addr),
      .mbist_we   (mb_we),
      .mbist_wdata(mb_wdata),
      .mbist_rdata(act_mbist_rdata)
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
  reg             idle_q;
  reg     [143:0] mbist_rdata_q;
  reg     [143:0] mb_or;
  integer         m;

  // idle: nothing on the unit link (a unit in lsn_part_pred's bias-add
  // register), nothing in the activation stage and the chunk link's sender
  // empty; lsn_part_pred's idle flop takes this flop, so a unit crossing the
  // link is always seen by one of the two
  wire            idle_d = act_idle && !ux_valid && !cx_valid;

  always @(*) begin
    mb_or = act_mbist_rdata | kl_mbist_rdata;
    for (m = 0; m < C; m = m + 1) begin
      mb_or = mb_or | col_mbist_rdata[m*144+:144];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q        <= 1'b1;
      mbist_rdata_q <= 144'd0;
    end else begin
      idle_q        <= idle_d;
      mbist_rdata_q <= mb_or;
    end
  end

  assign pact_idle   = idle_q;
  assign mbist_rdata = mbist_rdata_q;

endmodule
