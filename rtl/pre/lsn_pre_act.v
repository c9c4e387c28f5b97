// ----------------------------------------------------------------------------
// lsn_pre_act: PRE activation stage: rounding shift, saturation, ReLU, the
// 2x2 max-pool state and the chunk FIFO (the part of PRE between the bias
// add of lsn_pre_red and the output path; partitions page, PRE side).
// Function: takes one biased unit (16 values and its tag) per cycle from
//           the unit link, rescales it, pools it with the state of its unit
//           group and writes the chunks into the chunk FIFO, whose head is
//           the chunk stream to the output path. Returns a chunk slot to
//           the scheduler for each chunk that leaves. Registers the SEC-DED
//           events of the chunk FIFO and pool state (chunk FIFO first).
// Pipeline: in_* registered without logic (s6+LV); rounding and the
//           pool-state read (s7+LV); shift/saturate/ReLU and the pool-state
//           decode (s8+LV); pool -> chunk FIFO (s9+LV); FIFO read pipeline.
// Handshakes: unit link a pipelined valid (no back-pressure: the slots);
//           chunk stream valid/ready; ck_slot_ret one cycle after a chunk
//           left; flush clears all. Events, ck_slot_ret, wr_cycle: flops.
// MBIST:    MB_NCP bus copies: 1, or 2 (chunk FIFO copy 0, pool state 1).
// ----------------------------------------------------------------------------
module lsn_pre_act #(
    parameter integer LCW         = 409,                // LC_W of lsn_defs.vh
    parameter integer C           = `LSN_NUM_SLICES,
    parameter integer TAG_W       = $clog2(C) + 1 + 9,  // unit tag, lsn_pre_red's
    parameter integer CHUNK_DEPTH = 32,                 // chunk FIFO entries
    parameter integer POOL_DEPTH  = 32,                 // pool-state RAM words
    parameter integer MB_NCP      = 1                   // MBIST bus copies: 1 or 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // sequencer
    input  wire                   flush,
    input  wire [        LCW-1:0] layer_cfg,
    // unit link from lsn_pre_red (its bias-add flops)
    input  wire                   in_valid,
    input  wire [      16*32-1:0] in_acc,
    input  wire [      TAG_W-1:0] in_tag,       // {pass_end, row_end, cnt, last, first, g}
    // chunks to the output path
    output wire                   ck_valid,
    input  wire                   ck_ready,
    output wire [          262:0] ck_data,      // {pass_end, row_end, cnt, 16 pixels}
    output wire                   ck_slot_ret,  // flop: a chunk left in the cycle before
    // safety: SEC-DED of the chunk FIFO and pool state (flops)
    output wire                   ecc_ce_ev,
    output wire [9+$clog2(C)-1:0] ecc_ce_addr,
    output wire                   ecc_ue_ev,
    output wire [9+$clog2(C)-1:0] ecc_ue_addr,
    input  wire [            1:0] inj_ecc,
    output wire                   inj_wr,       // a chunk or pool-state write this cycle
    output wire                   wr_cycle,     // flop: a unit in the pool stage (it writes)
    output wire                   idle,         // nothing held (flops); in_valid not included
    // test
    input  wire                   scan_en,
    input  wire [     MB_NCP-1:0] mbist_en,
    input  wire [   MB_NCP*8-1:0] mbist_id,
    input  wire [  MB_NCP*16-1:0] mbist_addr,
    input  wire [     MB_NCP-1:0] mbist_we,
    input  wire [ MB_NCP*144-1:0] mbist_wdata,
    output wire [          143:0] mbist_rdata   // raw OR of the chunk FIFO and pool state
);

  `include "lsn_defs.vh"

  localparam integer QW = $clog2(C);  // slice-group index width
  localparam integer GW = QW + 1;  // unit-group index width (2C groups in INT8 mode)
  localparam integer NV = 16;  // values per unit
  // unit tag (lsn_pre_red): {pass_end, row_end, cnt, last, first, g}
  localparam integer TG_G = 0;
  localparam integer TG_FIRST = GW;
  localparam integer TG_LAST = GW + 1;
  localparam integer TG_CNT = GW + 2;
  localparam integer TG_ROWEND = GW + 7;
  localparam integer TG_PASSEND = GW + 8;
  // chunk FIFO entry: {pass_end, row_end, cnt, 16 pixels}
  localparam integer CK_VAL = 0;
  localparam integer CK_CNT = NV * 16;
  localparam integer CK_ROWEND = CK_CNT + 5;
  localparam integer CK_PASSEND = CK_ROWEND + 1;
  localparam integer CK_W = CK_PASSEND + 1;
  localparam integer EA_W = 9 + QW;  // SEC-DED event address bits
  localparam integer MB_POOL = (MB_NCP == 1) ? 0 : 1;  // the pool state's MBIST copy

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0 || C != LSN_C) begin : g_bad_c
      $error("lsn_pre_act: C must be LSN_NUM_SLICES (2, 4 or 8)");
    end
    if (LCW != LC_W) begin : g_bad_cfg_w
      $error("lsn_pre_act: LCW differs from LC_W");
    end
    if (TAG_W != GW + 9) begin : g_bad_tag
      $error("lsn_pre_act: TAG_W must be the unit tag of lsn_pre_red (GW + 9)");
    end
    if (CK_W != 263) begin : g_bad_ck
      $error("lsn_pre_act: the chunk FIFO word must be 263 bits");
    end
    if (MB_NCP != 1 && MB_NCP != 2) begin : g_bad_ncp
      $error("lsn_pre_act: MB_NCP must be 1 or 2");
    end
  endgenerate

  // ------------------------------------------------------------ configuration
  wire [      4:0] cfg_shift = layer_cfg[LC_SHIFT+:LC_SHIFT_W];
  wire             cfg_relu = layer_cfg[LC_RELU];
  wire             cfg_int8 = layer_cfg[LC_INT8];

  // the other fields of the bus are for other units
  wire             unused_cfg = &{1'b0, layer_cfg};

  // ------------------------------------------------------------ rescale
  wire             rsc_valid;
  wire [NV*16-1:0] rsc_val;
  wire [TAG_W-1:0] rsc_tag;
  wire             rsc_s1_valid;
  wire [TAG_W-1:0] rsc_s1_tag;
  wire             rsc_s2_valid;
  wire             rsc_busy;

  lsn_pre_rescale #(
      .TAG_W(TAG_W)
  ) u_rescale (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .shift    (cfg_shift),
      .relu     (cfg_relu),
      .int8     (cfg_int8),
      .in_valid (in_valid),
      .in_acc   (in_acc),
      .in_tag   (in_tag),
      .out_valid(rsc_valid),
      .out_val  (rsc_val),
      .out_tag  (rsc_tag),
      .s1_valid (rsc_s1_valid),
      .s1_tag   (rsc_s1_tag),
      .s2_valid (rsc_s2_valid),
      .busy     (rsc_busy)
  );

  // a unit in the pool stage writes the chunk FIFO or the pool state: this
  // flop is the pool stage's valid, for the column partitions' injection
  // filters (partitions page, PRE side)
  reg wr_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cycle_q <= 1'b0;
    end else begin
      wr_cycle_q <= rsc_s2_valid && !flush;
    end
  end

  assign wr_cycle = wr_cycle_q;

  // ------------------------------------------------------------ pool, chunk FIFO
  wire            ck_wr_valid;
  wire [CK_W-1:0] ck_wr_data;
  wire            ck_wr_ready;
  wire            pool_ce_ev;
  wire [EA_W-1:0] pool_ce_addr;
  wire            pool_ue_ev;
  wire [EA_W-1:0] pool_ue_addr;
  wire            pool_inj_done;
  wire [   143:0] pool_mbist_rdata;
  wire            pool_in_valid = rsc_valid && !flush;

  lsn_pre_pool #(
      .QW   (GW),
      .DEPTH(POOL_DEPTH),
      .EA_W (EA_W)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .clr           (flush),
      .rd_valid      (rsc_s1_valid),
      .rd_q          (rsc_s1_tag[TG_G+:GW]),
      .rd_first      (rsc_s1_tag[TG_FIRST]),
      .in_valid      (pool_in_valid),
      .in_val        (rsc_val),
      .in_q          (rsc_tag[TG_G+:GW]),
      .in_first      (rsc_tag[TG_FIRST]),
      .in_last       (rsc_tag[TG_LAST]),
      .in_cnt        (rsc_tag[TG_CNT+:5]),
      .in_row_end    (rsc_tag[TG_ROWEND]),
      .in_pass_end   (rsc_tag[TG_PASSEND]),
      .chunk_valid   (ck_wr_valid),
      .chunk_val     (ck_wr_data[CK_VAL+:NV*16]),
      .chunk_cnt     (ck_wr_data[CK_CNT+:5]),
      .chunk_row_end (ck_wr_data[CK_ROWEND]),
      .chunk_pass_end(ck_wr_data[CK_PASSEND]),
      .ce_ev         (pool_ce_ev),
      .ce_addr       (pool_ce_addr),
      .ue_ev         (pool_ue_ev),
      .ue_addr       (pool_ue_addr),
      .inj_ecc       (inj_ecc),
      .inj_done      (pool_inj_done),
      .scan_en       (scan_en),
      .mbist_en      (mbist_en[MB_POOL]),
      .mbist_id      (mbist_id[MB_POOL*8+:8]),
      .mbist_addr    (mbist_addr[MB_POOL*16+:16]),
      .mbist_we      (mbist_we[MB_POOL]),
      .mbist_wdata   (mbist_wdata[MB_POOL*144+:144]),
      .mbist_rdata   (pool_mbist_rdata)
  );

  // never full on a write: the scheduler reserved the slot at issue
  wire            ck_idle;
  wire            ck_ce_ev;
  wire [EA_W-1:0] ck_ce_addr;
  wire            ck_ue_ev;
  wire [EA_W-1:0] ck_ue_addr;
  wire            ck_inj_done;
  wire [   143:0] ck_mbist_rdata;

  lsn_pre_ckfifo #(
      .DEPTH(CHUNK_DEPTH),
      .EA_W (EA_W)
  ) u_ckfifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush),
      .wr_valid   (ck_wr_valid),
      .wr_data    (ck_wr_data),
      .wr_ready   (ck_wr_ready),
      .rd_valid   (ck_valid),
      .rd_ready   (ck_ready),
      .rd_data    (ck_data),
      .ce_ev      (ck_ce_ev),
      .ce_addr    (ck_ce_addr),
      .ue_ev      (ck_ue_ev),
      .ue_addr    (ck_ue_addr),
      .idle       (ck_idle),
      .inj_ecc    (inj_ecc),
      .inj_done   (ck_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en[0]),
      .mbist_id   (mbist_id[7:0]),
      .mbist_addr (mbist_addr[15:0]),
      .mbist_we   (mbist_we[0]),
      .mbist_wdata(mbist_wdata[143:0]),
      .mbist_rdata(ck_mbist_rdata)
  );

  // ------------------------------------------------------------ chunk-slot return
  // one slot per chunk that leaves the chunk register, registered: the
  // scheduler counts it one cycle later (slot loop LV+15 cycles against
  // CHUNK_DEPTH slots); a pop in the flush cycle is not returned, since the
  // scheduler sets its counter full in that cycle
  reg slot_ret_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ret_q <= 1'b0;
    end else begin
      slot_ret_q <= ck_valid && ck_ready && !flush;
    end
  end

  assign ck_slot_ret = slot_ret_q;

  // ------------------------------------------------------------ SEC-DED events
  // one event per class and cycle, the chunk FIFO's address before the pool
  // state's; lsn_pre_red merges this register with its column-buffer one
  reg             ce_q;
  reg             ue_q;
  reg  [EA_W-1:0] ce_addr_q;
  reg  [EA_W-1:0] ue_addr_q;
  wire            any_ce = ck_ce_ev || pool_ce_ev;
  wire            any_ue = ck_ue_ev || pool_ue_ev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ce_q <= any_ce && !flush;
      ue_q <= any_ue && !flush;
    end
  end

  always @(posedge clk) begin
    if (any_ce) ce_addr_q <= ck_ce_ev ? ck_ce_addr : pool_ce_addr;
    if (any_ue) ue_addr_q <= ck_ue_ev ? ck_ue_addr : pool_ue_addr;
  end

  assign ecc_ce_ev   = ce_q;
  assign ecc_ce_addr = ce_addr_q;
  assign ecc_ue_ev   = ue_q;
  assign ecc_ue_addr = ue_addr_q;

  // ------------------------------------------------------------ status
  assign idle        = !rsc_busy && ck_idle && !slot_ret_q;
  assign inj_wr      = ck_wr_valid || pool_in_valid;
  assign mbist_rdata = ck_mbist_rdata | pool_mbist_rdata;

  // wr_ready is covered by the slot counter (checker: no write while full);
  // the injection done of the chunk FIFO and pool state is inj_wr with the
  // request, formed by the user for every PRE RAM together
  wire unused_fifo = &{1'b0, ck_wr_ready, ck_inj_done, pool_inj_done};

endmodule
