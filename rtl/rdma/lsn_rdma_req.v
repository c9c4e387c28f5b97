// ----------------------------------------------------------------------------
// lsn_rdma_req: request side of the read DMA (one layout partition).
//
// Function: stream set-up of the descriptor, kernel and group regions, one
//   burst generator per client, the client clears and the kernel region
//   generation, the slot policy with the AR arbiter (lsn_rdma_policy), the
//   allocation register toward the response side and the AR buffer.
//   rd_idle is the AND of the three sides' registered idle levels.
// Latency: kp_start -> first kernel AR after 7 cycles at the earliest; a
//   grant in cycle n allocates in n+1 (counts, lease, AR buffer) and shows
//   the allocation to the response side in n+2 (al_*, flops); ar_valid in
//   n+2. rd_idle describes the state of two cycles before.
// Handshakes: valid/ready on AR and on the descriptor request. Every output
//   toward the response and staging sides is a flop: al_*, clr_cli, kst_s1,
//   kgen. free_mask, fr_*, de_* and lse_ret come from flops of those sides.
// ----------------------------------------------------------------------------
module lsn_rdma_req #(
    parameter integer LCW = 409,                     // LC_W of lsn_defs.vh
    parameter integer PCW = 140,                     // PC_W of lsn_defs.vh
    parameter integer DW  = `LSN_AXI_DW,             // AXI data width
    parameter integer IDW = `LSN_AXI_IDW,            // AXI ID width
    parameter integer BL  = $clog2(`LSN_AXI_DW / 8)  // beat-address bits
) (
    input  wire           clk,
    input  wire           rst_n,
    // sequencer
    input  wire           flush,
    input  wire [LCW-1:0] layer_cfg,
    input  wire [PCW-1:0] pass_cfg,
    input  wire           pass_start,     // inputs unless PC_RESID
    input  wire           kp_start,       // kernel stream: one kernel pass
    input  wire [   31:0] kp_koff,        // its blob offset
    input  wire [   31:0] kp_kbytes,      // its bytes
    // AXI AR (core side of the crossing)
    output wire           ar_valid,
    input  wire           ar_ready,
    output wire [IDW-1:0] ar_id,
    output wire [   39:0] ar_addr,
    output wire [    7:0] ar_len,
    // descriptor request
    input  wire           dsc_req_valid,
    output wire           dsc_req_ready,
    input  wire [   39:0] dsc_req_addr,   // 128-byte aligned, 128 bytes
    // client stops and the reserved slot
    input  wire           kd_stop,        // pulse: drop the rest of the kernel region
    input  wire [    7:0] in_grp_done,    // pulse: group parsed, drop the rest
    input  wire [    2:0] rsv_grp,        // group kept a slot
    // allocation to the response side (allocation register)
    output wire           al_valid,
    output wire [    3:0] al_id,          // slot (AXI ID)
    output wire [    3:0] al_cli,         // client
    output wire [    3:0] al_len,         // beats - 1
    output wire [  39:BL] al_addr,        // burst address, beat aligned
    output wire           al_rlast,       // last burst of the client region
    // client clears and kernel generation (flops)
    output wire [    9:0] clr_cli,        // client cleared this cycle
    output wire           kst_s1,         // kernel start stage (kernel FIFO mask)
    output wire           kgen,           // kernel region generation
    // from the response side (its flops)
    input  wire [   15:0] free_mask,      // slot s free
    input  wire           fr_valid,       // read-out free of a slot
    input  wire [    3:0] fr_cli,
    input  wire           de_valid,       // drop engine's pick (freed without fr_valid)
    input  wire [    3:0] de_cli,
    input  wire           rsp_idle,       // registered
    // from the staging side (its flops)
    input  wire [    7:0] lse_ret,        // one beat of lease back per group
    input  wire           stg_idle,       // registered
    // status
    output wire           rd_idle
);

  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer NGRP = LSN_MAX_GROUPS;
  localparam integer NCLI = 2 + NGRP;
  localparam integer CLI_W = 4;
  localparam integer CLI_DSC = 0;
  localparam integer CLI_KER = 1;
  localparam integer CLI_GRP = 2;  // group g is client CLI_GRP + g
  localparam integer CNT_W = 5;  // slot counts 0..16
  localparam integer AR_W = IDW + 40 + 4;  // AR buffer entry {id, addr, len}
  localparam integer LEASE = LSN_RD_LEASE;  // staging beats per group (the staging side's region)

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_rdma_req: LCW/PCW differ from LC_W/PC_W");
    end
    if ((DW != 64 && DW != 128) || IDW != 4 || NGRP != 8 || BL != $clog2(
            DW / 8
        )) begin : g_bad_param
      $error("lsn_rdma_req: DW must be 64 or 128, IDW 4, 8 groups, BL log2 of the beat bytes");
    end
  endgenerate

  // ---------------------------------------------------------------- configuration
  wire [  LC_KBASE_W-1:0] cfg_kbase = layer_cfg[LC_KBASE+:LC_KBASE_W];
  wire [LC_IN_BASE_W-1:0] cfg_in_base = layer_cfg[LC_IN_BASE+:LC_IN_BASE_W];
  wire [ LC_IN_STR_W-1:0] cfg_in_str = layer_cfg[LC_IN_STR+:LC_IN_STR_W];
  wire [LC_NGRP_M1_W-1:0] cfg_ngrp_m1 = layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W];
  wire                    cfg_resid = pass_cfg[PC_RESID];

  // ---------------------------------------------------------------- stream set-up
  // Kernel: KBASE + kp_koff registered (40-bit add in its own stage). Groups:
  // the group address is accumulated, one add per cycle: group g starts g+1
  // cycles after pass_start.
  reg                     kstart_s1;
  reg  [            39:0] kaddr_s1;
  reg                     grun_q;
  reg  [             2:0] gidx_q;
  reg  [        NGRP-1:0] gstop_q;  // group stopped since pass_start (not started then)
  reg  [            39:0] gaddr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kstart_s1 <= 1'b0;
      grun_q    <= 1'b0;
      gidx_q    <= 3'd0;
      gstop_q   <= {NGRP{1'b0}};
    end else if (flush) begin
      kstart_s1 <= 1'b0;
      grun_q    <= 1'b0;
      gidx_q    <= 3'd0;
      gstop_q   <= {NGRP{1'b0}};
    end else begin
      kstart_s1 <= kp_start;
      gstop_q   <= pass_start ? {NGRP{1'b0}} : (gstop_q | in_grp_done);
      if (pass_start) begin
        grun_q <= ~cfg_resid;
        gidx_q <= 3'd0;
      end else if (grun_q) begin
        grun_q <= (gidx_q != cfg_ngrp_m1);
        gidx_q <= gidx_q + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (kp_start) begin
      kaddr_s1 <= cfg_kbase + {8'd0, kp_koff};
    end
    if (pass_start) begin
      gaddr_q <= cfg_in_base;
    end else if (grun_q) begin
      gaddr_q <= gaddr_q + {8'd0, cfg_in_str};
    end
  end

  // ---------------------------------------------------------------- client streams
  wire [   NCLI-1:0] st_start;
  wire [NCLI*40-1:0] st_addr;
  wire [NCLI*32-1:0] st_bytes;
  wire [   NCLI-1:0] st_stop;
  wire [   NCLI-1:0] st_busy;
  wire [   NCLI-1:0] cand_valid;
  wire [   NCLI-1:0] cand_take;
  wire [NCLI*40-1:0] cand_addr;
  wire [ NCLI*4-1:0] cand_len;
  wire [   NCLI-1:0] cand_last;
  wire               dsc_take = dsc_req_valid & dsc_req_ready;

  assign st_start[CLI_DSC]        = dsc_take;
  assign st_addr[CLI_DSC*40+:40]  = dsc_req_addr;
  assign st_bytes[CLI_DSC*32+:32] = LSN_DESC_BYTES;
  assign st_stop[CLI_DSC]         = flush;
  assign st_start[CLI_KER]        = kstart_s1;
  assign st_addr[CLI_KER*40+:40]  = kaddr_s1;
  assign st_bytes[CLI_KER*32+:32] = kp_kbytes;
  assign st_stop[CLI_KER]         = flush | kd_stop;

  genvar gg;
  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_grp_setup
      // a group stopped by in_grp_done before its turn in the set-up is not
      // started (it issues no AR until the next pass_start)
      assign st_start[CLI_GRP+gg] = grun_q & (gidx_q == gg) & ~gstop_q[gg] & ~in_grp_done[gg];
      assign st_addr[(CLI_GRP+gg)*40+:40] = gaddr_q;
      assign st_bytes[(CLI_GRP+gg)*32+:32] = cfg_in_str;
      assign st_stop[CLI_GRP+gg] = flush | in_grp_done[gg];
    end
  endgenerate

  genvar gc;
  generate
    for (gc = 0; gc < NCLI; gc = gc + 1) begin : g_stream
      lsn_rdma_stream #(
          .ADDR_W  (40),
          .BEAT_LSB(BL),
          .LEN_W   (4)
      ) u_stream (
          .clk       (clk),
          .rst_n     (rst_n),
          .st_start  (st_start[gc]),
          .st_addr   (st_addr[gc*40+:40]),
          .st_bytes  (st_bytes[gc*32+:32]),
          .st_stop   (st_stop[gc]),
          .st_busy   (st_busy[gc]),
          .cand_valid(cand_valid[gc]),
          .cand_take (cand_take[gc]),
          .cand_addr (cand_addr[gc*40+:40]),
          .cand_len  (cand_len[gc*4+:4]),
          .cand_last (cand_last[gc])
      );
    end
  endgenerate

  // descriptor requests are taken once the previous fetch has issued its AR
  assign dsc_req_ready = ~st_busy[CLI_DSC] & ~flush;

  // ---------------------------------------------------------------- client clear
  // One cycle after flush, in_grp_done or a restart, the client's queued
  // slots are dropped and its order FIFO and buffers emptied (all three
  // sides take this register).
  reg  [NCLI-1:0] clr_q;
  wire [NCLI-1:0] clr_d = st_stop | {st_start[NCLI-1:1], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_q <= {NCLI{1'b0}};
    end else begin
      clr_q <= clr_d;
    end
  end

  // Kernel region generation: flips in the cycle the kernel client is
  // cleared by a start (that cycle shows no kernel beat), so every beat
  // delivered before it carries the old value and every later one the new.
  reg kgen_q;
  reg kst_clr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kgen_q    <= 1'b0;
      kst_clr_q <= 1'b0;
    end else if (flush) begin
      kgen_q    <= 1'b0;
      kst_clr_q <= 1'b0;
    end else begin
      kst_clr_q <= st_start[CLI_KER];
      if (kst_clr_q) kgen_q <= ~kgen_q;
    end
  end

  // ---------------------------------------------------------------- slot policy
  // The free event is the slot table's 2:1 select, formed here from its
  // flops: the read-out free first, else the drop engine's pick.
  wire             fe_valid = fr_valid | de_valid;
  wire [CLI_W-1:0] fe_cli = fr_valid ? fr_cli : de_cli;
  wire             pol_al_valid;
  wire [      3:0] pol_al_id;
  wire [CLI_W-1:0] pol_al_cli;
  wire [      3:0] pol_al_len;
  wire             ar_in_ready;
  wire             gnt_pend;
  wire [CNT_W-1:0] used_q;  // slots allocated

  lsn_rdma_policy #(
      .NCLI (NCLI),
      .NGRP (NGRP),
      .CLI_W(CLI_W),
      .LEASE(LEASE)
  ) u_policy (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .cand_valid (cand_valid),
      .cand_len   (cand_len),
      .st_stop    (st_stop),
      .st_start   (st_start),
      .st_busy    (st_busy),
      .clr_cli    (clr_q),
      .cand_take  (cand_take),
      .rsv_grp    (rsv_grp),
      .ar_in_ready(ar_in_ready),
      .free_mask  (free_mask),
      .fe_valid   (fe_valid),
      .fe_cli     (fe_cli),
      .lse_ret    (lse_ret),
      .al_valid   (pol_al_valid),
      .al_id      (pol_al_id),
      .al_cli     (pol_al_cli),
      .al_len     (pol_al_len),
      .gnt_pend   (gnt_pend),
      .used       (used_q)
  );

  wire [39:0] pol_al_addr = cand_addr[pol_al_cli*40+:40];
  wire        pol_al_rlast = cand_last[pol_al_cli];
  wire [ 3:0] ar_len_b;

  // AR buffer: outputs from flops; never cleared (an AR shown stays shown)
  lsn_skid_buf #(
      .WIDTH(AR_W)
  ) u_ar_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (pol_al_valid),
      .in_ready (ar_in_ready),
      .in_data  ({pol_al_id, pol_al_addr, pol_al_len}),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data ({ar_id, ar_addr, ar_len_b})
  );

  assign ar_len = {4'd0, ar_len_b};

  // ---------------------------------------------------------------- allocation register
  // The response side's slot table, order FIFOs and time stamp take the
  // allocation from here, one cycle after the counts and the AR buffer. The
  // allocation's cancel (its client stopped or restarted in the allocation
  // cycle) is taken before this register, so the response side never sees
  // an allocation together with the clear of its client. Not cleared by
  // flush: the AR of an allocation is issued, so its slot must be opened
  // (the flush's clear in the next cycle marks it dropped).
  reg             al_v_q;
  reg [      3:0] al_id_q;
  reg [CLI_W-1:0] al_cli_q;
  reg [      3:0] al_len_q;
  reg [    39:BL] al_addr_q;
  reg             al_rlast_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_v_q <= 1'b0;
    end else begin
      al_v_q <= pol_al_valid;
    end
  end

  always @(posedge clk) begin
    if (pol_al_valid) begin
      al_id_q    <= pol_al_id;
      al_cli_q   <= pol_al_cli;
      al_len_q   <= pol_al_len;
      al_addr_q  <= pol_al_addr[39:BL];
      al_rlast_q <= pol_al_rlast;
    end
  end

  assign al_valid = al_v_q;
  assign al_id    = al_id_q;
  assign al_cli   = al_cli_q;
  assign al_len   = al_len_q;
  assign al_addr  = al_addr_q;
  assign al_rlast = al_rlast_q;
  assign clr_cli  = clr_q;
  assign kst_s1   = kstart_s1;
  assign kgen     = kgen_q;

  // ---------------------------------------------------------------- status
  // Each side registers its own idle level (its state and its outgoing
  // flops), so the three flops describe the same cycle and an allocation or
  // a beat on its way between two sides is always seen by one of them.
  reg req_idle_q;
  reg rd_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_idle_q <= 1'b0;
      rd_idle_q  <= 1'b0;
    end else begin
      req_idle_q <= ~ar_valid & ar_in_ready & ~(|st_busy) & ~gnt_pend & ~al_v_q & ~kstart_s1 &
                    ~grun_q & ~(|clr_q);
      rd_idle_q <= req_idle_q & rsp_idle & stg_idle;
    end
  end

  assign rd_idle = rd_idle_q;

  // the configuration buses carry fields of other units; the candidates'
  // byte offsets are zero (beat aligned); used_q is observed by the bound
  // checker.
  wire unused_ok = ^{layer_cfg, pass_cfg, pol_al_addr[BL-1:0], used_q};

endmodule
