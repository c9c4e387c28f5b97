// ----------------------------------------------------------------------------
// lsn_pre_red: PRE scheduler, reduction and bias add (the part of PRE
// between the column RAMs, the bias file and the activation stage).
// Function: counts the slices' columns and returns their credits, schedules
//           one unit (16 maps of one conv row) per cycle while a chunk slot
//           is free and sends its read command to the column RAMs
//           (lsn_pre_colslice) and its bias request to the bias file;
//           selects the cluster's lanes from the slices' decoded values,
//           sums them and adds the bias; the biased unit goes to the
//           activation stage (lsn_pre_act) from flops. Merges the SEC-DED
//           events of the column RAMs with lsn_pre_act's (chunk FIFO, pool).
// Pipeline: s0 schedule; s1 read command and bias request (registered); the
//           column RAMs answer in s4; s4 lane select; s5..s4+LV tree; s5+LV
//           bias add (bias words LEAD = LV+4 after the request), registered:
//           the unit link ux_* to lsn_pre_act.
// Handshakes: hand-off with credits; unit link a pipelined valid; chunk
//           slots returned by ck_slot_ret; pass_done from the cycle after
//           last_acc (the wd_last bundle accepted) and every column
//           consumed, to pass_start; flush clears all.
// ----------------------------------------------------------------------------
module lsn_pre_red #(
    parameter integer LCW         = 409,              // LC_W of lsn_defs.vh
    parameter integer PCW         = 140,              // PC_W of lsn_defs.vh
    parameter integer C           = `LSN_NUM_SLICES,
    parameter integer CHUNK_DEPTH = 32,               // chunk FIFO entries
    parameter integer CREDITS     = 4                 // column buffers per slice
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // sequencer
    input  wire                       flush,
    input  wire [            LCW-1:0] layer_cfg,
    input  wire [            PCW-1:0] pass_cfg,
    input  wire                       pass_start,
    output wire                       pass_done,    // from a flop
    output wire                       idle,         // this part holds nothing (flops)
    // column hand-off from the slices (fill counts) and credits
    input  wire [              C-1:0] hand_valid,
    output wire [              C-1:0] credit_ret,
    // read command to the column RAMs (from flops)
    output wire                       rc_valid,
    output wire [    $clog2(C)+1-1:0] rc_g,
    output wire                       rc_row,
    output wire [$clog2(CREDITS)-1:0] rc_ptr,
    output wire                       rc_consume,
    // decoded column values and flags of every slice (s4)
    input  wire [        C*16*32-1:0] col_data,
    input  wire [            C*4-1:0] col_ce,
    input  wire [            C*4-1:0] col_ue,
    // bias request (from flops) and the biases LEAD cycles later
    output wire                       br_valid,
    output wire [    $clog2(C)+1-1:0] br_grp,
    output wire [                4:0] br_cnt,
    output wire                       br_bank,
    input  wire [          16*32-1:0] bias_rd,
    // unit link to the activation stage (from the bias-add flops)
    output wire                       ux_valid,
    output wire [          16*32-1:0] ux_acc,       // 16 biased sums, int32
    output wire [  $clog2(C)+1+9-1:0] ux_tag,       // {pass_end, row_end, cnt, last, first, g}
    input  wire                       ck_slot_ret,  // pulse: a chunk slot is free again
    input  wire                       last_acc,     // pulse: the wd_last bundle was accepted
    // safety: SEC-DED of the column RAMs, merged with the activation stage's
    // events (chunk FIFO, pool state: from its flops)
    input  wire                       act_ce_ev,
    input  wire [    9+$clog2(C)-1:0] act_ce_addr,
    input  wire                       act_ue_ev,
    input  wire [    9+$clog2(C)-1:0] act_ue_addr,
    output wire                       ecc_ce_ev,    // OR of two flops
    output wire [    9+$clog2(C)-1:0] ecc_ce_addr,  // select of two flops
    output wire                       ecc_ue_ev,
    output wire [    9+$clog2(C)-1:0] ecc_ue_addr,
    output wire                       col_stall     // a column is partly handed
);

  `include "lsn_defs.vh"

  localparam integer QW = $clog2(C);  // slice-group index width
  localparam integer GW = QW + 1;  // unit-group index width (2C groups in INT8 mode)
  localparam integer NV = 16;  // values per unit
  // unit tag through the lane select, the tree, the bias add and the
  // activation stage (lsn_pre_act names its fields): {pass_end, row_end,
  // cnt (5 bits), last, first, g (GW bits)}
  localparam integer TAG_W = GW + 9;
  localparam integer PW = $clog2(CREDITS);  // column-buffer pointer width
  localparam integer EA_W = 9 + QW;  // SEC-DED event address bits

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0 || C != LSN_C) begin : g_bad_c
      $error("lsn_pre_red: C must be LSN_NUM_SLICES (2, 4 or 8)");
    end
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_pre_red: LCW/PCW differ from LC_W/PC_W");
    end
    // lsn_ctrl starts every slice with CRED_MAX = 4 credits
    if (CREDITS != LSN_PRE_CREDITS) begin : g_bad_credits
      $error("lsn_pre_red: CREDITS must equal the controllers' CRED_MAX (4)");
    end
  endgenerate

  // ------------------------------------------------------------ configuration
  wire    [           1:0] cfg_clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire                     cfg_pool = layer_cfg[LC_POOL];
  wire                     cfg_int8 = layer_cfg[LC_INT8];
  wire    [           9:0] cfg_hcv_m1 = layer_cfg[LC_HCV_M1+:LC_HCV_M1_W];
  wire    [           9:0] cfg_wcv_m1 = layer_cfg[LC_WCV_M1+:LC_WCV_M1_W];
  wire    [           9:0] cfg_ho_m1 = layer_cfg[LC_HO_M1+:LC_HO_M1_W];
  wire    [           9:0] cfg_wo_m1 = layer_cfg[LC_WO_M1+:LC_WO_M1_W];
  wire    [           9:0] cfg_nstr_m1 = layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W];
  wire    [LC_NP_M1_W-1:0] cfg_np_m1 = pass_cfg[PC_NP_M1+:PC_NP_M1_W];

  // the other fields of the buses are for other units; NP_M1 bits above
  // 4+QW (INT16) or 4+GW (INT8) are zero once the descriptor passed
  // validation (Np' <= M/K or 2M/K) and are not used
  wire                     unused_cfg = &{1'b0, layer_cfg, pass_cfg, cfg_np_m1};

  // pass-derived values, registered at pass_start (pass_cfg is valid then)
  reg     [        GW-1:0] g_last_q;
  reg     [           4:0] cnt_last_q;
  reg     [         C-1:0] active_q;
  reg     [         C-1:0] active_d;
  reg                      khalf_q;

  integer                  s;

  // slice s is active iff its slice group q = s >> CLUSTER_LOG2 holds a map
  // of the pass: 16q < Np' (INT16) or 32q < Np' (INT8)
  always @(*) begin
    for (s = 0; s < C; s = s + 1) begin
      active_d[s] = ((s[QW-1:0] >> cfg_clog2) <= (cfg_int8 ? cfg_np_m1[5+:QW] : cfg_np_m1[4+:QW]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_last_q   <= {GW{1'b0}};
      cnt_last_q <= 5'd0;
      active_q   <= {C{1'b0}};
      khalf_q    <= 1'b0;
    end else if (flush) begin
      active_q <= {C{1'b0}};
      khalf_q  <= 1'b0;
    end else if (pass_start) begin
      g_last_q   <= cfg_int8 ? cfg_np_m1[4+:GW] : {1'b0, cfg_np_m1[4+:QW]};
      cnt_last_q <= {1'b0, cfg_np_m1[3:0]} + 5'd1;
      active_q   <= active_d;
      // bias bank of the pass (next-pass prefetch writes the other one)
      khalf_q    <= pass_cfg[PC_KHALF];
    end
  end

  // ------------------------------------------------------------ s0: schedule
  wire          col_ready;
  wire          col_partial;
  wire          colbuf_empty;
  wire          consume;
  wire          iss_valid;
  wire [GW-1:0] iss_g;
  wire          iss_row;
  wire          iss_first;
  wire          iss_last;
  wire [   4:0] iss_cnt;
  wire          iss_row_end;
  wire          iss_pass_end;
  wire          sched_running;
  wire          sched_ending;

  lsn_pre_sched #(
      .QW   (GW),
      .SLOTS(CHUNK_DEPTH)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .pass_start  (pass_start),
      .pool        (cfg_pool),
      .hcv_m1      (cfg_hcv_m1),
      .wcv_m1      (cfg_wcv_m1),
      .ho_m1       (cfg_ho_m1),
      .wo_m1       (cfg_wo_m1),
      .nstr_m1     (cfg_nstr_m1),
      .q_last      (g_last_q),
      .cnt_last    (cnt_last_q),
      .col_ready   (col_ready),
      .consume     (consume),
      .chunk_pop   (ck_slot_ret),
      .iss_valid   (iss_valid),
      .iss_q       (iss_g),
      .iss_row     (iss_row),
      .iss_first   (iss_first),
      .iss_last    (iss_last),
      .iss_cnt     (iss_cnt),
      .iss_row_end (iss_row_end),
      .iss_pass_end(iss_pass_end),
      .running     (sched_running),
      .ending      (sched_ending)
  );

  lsn_pre_fill #(
      .C  (C),
      .GW (GW),
      .NCB(CREDITS)
  ) u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush || pass_start),
      .flush      (flush),
      .clog2      (cfg_clog2),
      .int8       (cfg_int8),
      .active     (active_q),
      .hand_valid (hand_valid),
      .credit_ret (credit_ret),
      .rd_en      (iss_valid),
      .rd_g       (iss_g),
      .rd_row     (iss_row),
      .consume    (consume),
      .rc_valid   (rc_valid),
      .rc_g       (rc_g),
      .rc_row     (rc_row),
      .rc_ptr     (rc_ptr),
      .rc_consume (rc_consume),
      .col_ready  (col_ready),
      .col_partial(col_partial),
      .empty      (colbuf_empty)
  );

  // bias request of the unit, registered with the read command
  reg          br_valid_q;
  reg [GW-1:0] br_grp_q;
  reg [   4:0] br_cnt_q;
  reg          br_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      br_valid_q <= 1'b0;
    end else begin
      br_valid_q <= iss_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (iss_valid) begin
      br_grp_q  <= iss_g;
      br_cnt_q  <= iss_cnt;
      br_bank_q <= khalf_q;
    end
  end

  assign br_valid = br_valid_q;
  assign br_grp   = br_grp_q;
  assign br_cnt   = br_cnt_q;
  assign br_bank  = br_bank_q;

  // ------------------------------------------------------------ s4: lane select
  wire               valid_s5;
  wire [  TAG_W-1:0] tag_s5;
  wire [C*NV*32-1:0] lane_data_s5;
  wire               cb_ce_ev;
  wire [   EA_W-1:0] cb_ce_addr;
  wire               cb_ue_ev;
  wire [   EA_W-1:0] cb_ue_addr;
  wire               cb_busy;

  lsn_pre_lanesel #(
      .C    (C),
      .GW   (GW),
      .PW   (PW),
      .TAG_W(TAG_W),
      .EA_W (EA_W)
  ) u_lanesel (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .clog2    (cfg_clog2),
      .int8     (cfg_int8),
      .iss_valid(iss_valid),
      .iss_tag  ({iss_pass_end, iss_row_end, iss_cnt, iss_last, iss_first, iss_g}),
      .rc_valid (rc_valid),
      .rc_g     (rc_g),
      .rc_row   (rc_row),
      .rc_ptr   (rc_ptr),
      .col_data (col_data),
      .col_ce   (col_ce),
      .col_ue   (col_ue),
      .out_valid(valid_s5),
      .out_data (lane_data_s5),
      .out_tag  (tag_s5),
      .ce_ev    (cb_ce_ev),
      .ce_addr  (cb_ce_addr),
      .ue_ev    (cb_ue_ev),
      .ue_addr  (cb_ue_addr),
      .busy     (cb_busy)
  );

  // ------------------------------------------------------------ s5..s4+LV: reduction
  wire             red_pre_valid;
  wire [TAG_W-1:0] red_pre_tag;
  wire             red_valid;
  wire [NV*32-1:0] red_sum;
  wire [TAG_W-1:0] red_tag;
  wire             red_busy;

  lsn_pre_reduce #(
      .C    (C),
      .TAG_W(TAG_W)
  ) u_reduce (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .in_valid (valid_s5),
      .in_data  (lane_data_s5),
      .in_tag   (tag_s5),
      .pre_valid(red_pre_valid),
      .pre_tag  (red_pre_tag),
      .out_valid(red_valid),
      .out_sum  (red_sum),
      .out_tag  (red_tag),
      .busy     (red_busy)
  );

  // ------------------------------------------------------------ s5+LV: bias add
  // its register is the unit link to the activation stage (partitions page,
  // PRE side: the reduction partition's output flops)
  lsn_pre_biasadd #(
      .TAG_W(TAG_W)
  ) u_biasadd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .in_valid (red_valid),
      .in_sum   (red_sum),
      .in_bias  (bias_rd),
      .in_tag   (red_tag),
      .out_valid(ux_valid),
      .out_acc  (ux_acc),
      .out_tag  (ux_tag)
  );

  // ------------------------------------------------------------ status
  reg  last_sent_q;
  reg  pass_done_q;
  wire last_sent;

  // the pass is done when its last bundle is accepted and every column is
  // consumed: columns that feed no stored pixel (cut stripe or column
  // without POOL_CEIL) may still arrive after the last word
  assign last_sent = last_sent_q || last_acc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sent_q <= 1'b0;
      pass_done_q <= 1'b0;
    end else begin
      if (flush || pass_start) begin
        last_sent_q <= 1'b0;
        pass_done_q <= 1'b0;
      end else begin
        last_sent_q <= last_sent;
        // done in the cycle of the last column's credit_ret at the latest
        if (last_sent && (!sched_running || sched_ending)) begin
          pass_done_q <= 1'b1;
        end
      end
    end
  end

  assign pass_done = pass_done_q;
  assign col_stall = sched_running && col_partial;
  assign idle = !sched_running && colbuf_empty && !cb_busy && !red_busy && !ux_valid;

  // ------------------------------------------------------------ SEC-DED events
  // the column RAMs' register, in the stage of the activation stage's
  // register (a decode in cycle D gives both in D+2); the merge of the two
  // takes the column RAMs' address first, so several failing words decoded
  // in one cycle give the column buffers' before the chunk FIFO's before the
  // pool state's
  reg            ce_q;
  reg            ue_q;
  reg [EA_W-1:0] ce_addr_q;
  reg [EA_W-1:0] ue_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ce_q <= cb_ce_ev && !flush;
      ue_q <= cb_ue_ev && !flush;
    end
  end

  always @(posedge clk) begin
    if (cb_ce_ev) ce_addr_q <= cb_ce_addr;
    if (cb_ue_ev) ue_addr_q <= cb_ue_addr;
  end

  assign ecc_ce_ev   = ce_q || act_ce_ev;
  assign ecc_ce_addr = ce_q ? ce_addr_q : act_ce_addr;
  assign ecc_ue_ev   = ue_q || act_ue_ev;
  assign ecc_ue_addr = ue_q ? ue_addr_q : act_ue_addr;

  // the bias read has its own request line from s0
  wire unused_tag = &{1'b0, red_pre_valid, red_pre_tag};

endmodule
