// ----------------------------------------------------------------------------
// lsn_part_macgrp: one MAC-group partition (partitions page): NB MAC blocks
// with their kernel banks behind this group's copy registers of the slice
// broadcast, of the kernel-write bus, of the INT8 mode and the pass's bank
// half, and the group's clock gate. slice_idx and grp_idx are inputs tied at
// the instance (block j of the group is block NB*grp_idx + j of its slice).
// Broadcast: bc_* (controller flops, t0) -> copy register (t1), which reads
//       the banks -> weight in t3; value, row, slot and hand-off meet it
//       through two more registers -> MAC product -> hand_valid / hand_data
//       in t6 (block j in HW bits from HW*j), from the MAC flops.
// Kernel writes: every beat for this slice is registered (t+1); the banks
//       whose byte enable is set are written in t+1, in half kwr_half.
// Gate: broadcast, drain, kernel write, control pulses, MBIST, bank event,
//       reset or cg_disable; scan_mode forces it on.
// Outputs: events ({block, word} of the lowest reporting block), inj_done
//       and grp_idle from flops on the free clock; mbist_rdata is the banks'
//       raw read data, registered by the slice controller (MBIST latency).
// Injection: ONCE requests are taken by the groups of slice 0 only; inj_done
//       marks a beat of the slice written with an injection request.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_macgrp #(
    parameter integer NB      = 2,                          // LSN_MG_BLKS of lsn_defs.vh
    parameter integer C       = `LSN_NUM_SLICES,
    parameter integer KB_AW   = $clog2(`LSN_KB_WORDS),
    parameter integer C_W     = (C > 1) ? $clog2(C) : 1,
    parameter integer G_W     = 3,                          // group index width
    parameter integer NPM_W   = 8,                          // PC_NP_M1_W of lsn_defs.vh
    parameter integer MG_EA_W = 1 + $clog2(`LSN_KB_WORDS),  // {block in group, word}
    parameter integer HW      = 128                         // LSN_HAND_W of lsn_defs.vh
) (
    input  wire               clk,
    input  wire               rst_n,
    // instance ties
    input  wire [    C_W-1:0] slice_idx,
    input  wire [    G_W-1:0] grp_idx,
    // control (this slice's copies) and the fields of the configuration used here
    input  wire [        1:0] cluster_log2,  // layer_cfg CLUSTER_LOG2
    input  wire [  NPM_W-1:0] np_m1,         // pass_cfg NP_M1 (Np' - 1)
    input  wire               int8,          // layer_cfg INT8
    input  wire               khalf,         // pass_cfg KHALF: bank half the pass reads
    input  wire               layer_start,
    input  wire               pass_start,
    input  wire               flush,
    // broadcast from the slice controller (its flops)
    input  wire               bc_mac,
    input  wire [  KB_AW-1:0] bc_kaddr,
    input  wire [       15:0] bc_value,
    input  wire               bc_orow,
    input  wire [        2:0] bc_slot,
    input  wire               bc_hand,
    input  wire [        2:0] bc_hand_slot,
    // kernel-write bus copy of the slice: this group's byte enables and words
    input  wire               kw_valid,
    input  wire [    C_W-1:0] kw_slice,
    input  wire [     NB-1:0] kw_be,
    input  wire [  KB_AW-1:0] kw_addr,
    input  wire [  NB*16-1:0] kw_data,
    input  wire               kwr_half,      // bank half written
    // column hand-off to PRE (MAC flops)
    output wire               hand_valid,
    output wire [  NB*HW-1:0] hand_data,
    // clock gating
    input  wire               cg_disable,
    input  wire               scan_mode,
    // kernel-bank error events to the slice controller
    output wire               km_ce_ev,
    output wire               km_ue_ev,
    output wire [MG_EA_W-1:0] km_err_addr,
    // kernel-bank error injection from safety
    input  wire [        1:0] inj_ecc,
    input  wire               inj_once,
    output wire               inj_done,
    // test: the slice's copy of the gated MBIST bus
    input  wire               scan_en,
    input  wire               mbist_en,
    input  wire [        7:0] mbist_id,
    input  wire [       15:0] mbist_addr,
    input  wire               mbist_we,
    input  wire [      143:0] mbist_wdata,
    output wire [      143:0] mbist_rdata,
    // status
    output wire               grp_idle
);
  `include "lsn_defs.vh"

  localparam [3:0] DRAIN = 4'd8;  // cycles from a broadcast to a settled group
  localparam integer BI_W = (NB > 1) ? $clog2(NB) : 1;  // block index within the group
  localparam [7:0] MB_KB = LSN_MB_ID_KB[7:0];

  generate
    if (NB != LSN_MG_BLKS || LSN_MG_NUM * NB != LSN_MPS || G_W != LSN_MG_W || NB < 2 ||
        NB != (1 << BI_W) || G_W + BI_W != 4) begin : g_bad_nb
      $error("lsn_part_macgrp: NB, G_W differ from lsn_defs.vh or do not split 16 blocks");
    end
    if (C != LSN_C || C_W != LSN_C_W || KB_AW != LSN_KB_AW || NPM_W != PC_NP_M1_W) begin : g_bad_cfg
      $error("lsn_part_macgrp: C, C_W, KB_AW or NPM_W differ from lsn_defs.vh");
    end
    if (MG_EA_W != BI_W + LSN_KB_AW || (LSN_MB_ID_KB % NB) != 0) begin : g_bad_ea
      $error("lsn_part_macgrp: event address or MBIST ID base does not fit the group");
    end
    if (HW != LSN_HAND_W || NPM_W != 8) begin : g_bad_hw
      $error("lsn_part_macgrp: HW differs from LSN_HAND_W or NP_M1 is not 8 bits");
    end
  endgenerate

  wire gclk;
  wire gate_en;

  // ------------------------------------------------------------ mode and half copies
  // Registered copies of the layer's INT8 bit (every MAC block of the group)
  // and of the pass's bank half (every bank's read port); both buses are
  // stable from before layer_start / pass_start, when the pipeline is empty.
  reg  int8_q;
  reg  khalf_q;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      int8_q  <= 1'b0;
      khalf_q <= 1'b0;
    end else begin
      if (layer_start || pass_start) int8_q <= int8;
      if (pass_start) khalf_q <= khalf;
    end
  end

  // ------------------------------------------------------------ used blocks
  // block b = 16q + NB*grp + j of its lane (q = slice_idx >> CLUSTER_LOG2,
  // the slice's number within its lane) is used when b <= NP_M1; in INT8
  // mode it holds maps 2b and 2b+1, so when b <= NP_M1 >> 1 (ceil(Np'/2)
  // blocks per lane)
  wire    [   2:0] sidx3 = {{(3 - C_W) {1'b0}}, slice_idx};
  wire    [   2:0] q_idx = sidx3 >> cluster_log2;
  wire    [   6:0] np_cmp = int8 ? np_m1[7:1] : np_m1[6:0];
  reg     [NB-1:0] blk_en_q;
  reg     [NB-1:0] blk_en_d;
  integer          bi;

  always @(*) begin
    for (bi = 0; bi < NB; bi = bi + 1) begin
      blk_en_d[bi] = {q_idx, grp_idx, bi[BI_W-1:0]} <= np_cmp;
    end
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      blk_en_q <= {NB{1'b0}};
    end else if (flush || layer_start) begin
      blk_en_q <= {NB{1'b0}};
    end else if (pass_start) begin
      blk_en_q <= blk_en_d;
    end
  end

  // ------------------------------------------------------------ kernel writes
  wire             kw_hit = kw_valid & (kw_slice == slice_idx);
  reg              kwr_v_q;
  reg              kwr_half_q;
  reg  [   NB-1:0] kwr_be_q;
  reg  [KB_AW-1:0] kwr_addr_q;
  reg  [NB*16-1:0] kwr_data_q;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      kwr_v_q <= 1'b0;
    end else begin
      kwr_v_q <= kw_hit & ~flush;
    end
  end

  always @(posedge gclk) begin
    if (kw_hit) begin
      kwr_half_q <= kwr_half;
      kwr_be_q   <= kw_be;
      kwr_addr_q <= kw_addr;
      kwr_data_q <= kw_data;
    end
  end

  // ------------------------------------------------------------ drain counter
  reg  [3:0] drain_q;
  wire       drain_busy = (drain_q != 4'd0);

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 4'd0;
    end else if (bc_mac || bc_hand) begin
      drain_q <= DRAIN;
    end else if (drain_busy) begin
      drain_q <= drain_q - 4'd1;
    end
  end

  // ------------------------------------------------------------ broadcast copy
  // t1: copy register; t2, t3: delay to the weight
  reg             mac_s1;
  reg             hand_s1;
  reg [KB_AW-1:0] kaddr_s1;
  reg [     15:0] value_s1;
  reg             orow_s1;
  reg [      2:0] slot_s1;
  reg [      2:0] hslot_s1;
  reg             mac_s2;
  reg             hand_s2;
  reg [     15:0] value_s2;
  reg             orow_s2;
  reg [      2:0] slot_s2;
  reg [      2:0] hslot_s2;
  reg             mac_s3;
  reg             hand_s3;
  reg [     15:0] value_s3;
  reg             orow_s3;
  reg [      2:0] slot_s3;
  reg [      2:0] hslot_s3;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      mac_s1  <= 1'b0;
      hand_s1 <= 1'b0;
      mac_s2  <= 1'b0;
      hand_s2 <= 1'b0;
      mac_s3  <= 1'b0;
      hand_s3 <= 1'b0;
    end else begin
      mac_s1  <= bc_mac & ~flush;
      hand_s1 <= bc_hand & ~flush;
      mac_s2  <= mac_s1 & ~flush;
      hand_s2 <= hand_s1 & ~flush;
      mac_s3  <= mac_s2 & ~flush;
      hand_s3 <= hand_s2 & ~flush;
    end
  end

  always @(posedge gclk) begin
    if (bc_mac) begin
      kaddr_s1 <= bc_kaddr;
      value_s1 <= bc_value;
      orow_s1  <= bc_orow;
      slot_s1  <= bc_slot;
    end
    if (bc_hand) begin
      hslot_s1 <= bc_hand_slot;
    end
    value_s2 <= value_s1;
    orow_s2  <= orow_s1;
    slot_s2  <= slot_s1;
    hslot_s2 <= hslot_s1;
    value_s3 <= value_s2;
    orow_s3  <= orow_s2;
    slot_s3  <= slot_s2;
    hslot_s3 <= hslot_s2;
  end

  // ------------------------------------------------------------ MBIST select
  // Bank j of the group has MBIST ID LSN_MB_ID_KB + 16*slice + NB*grp + j. The
  // banks carry the constant IDs LSN_MB_ID_KB + j; the group passes the bus on
  // only when the upper ID bits name this group.
  wire [7-BI_W:0] mb_grp_hi = MB_KB[7:BI_W] + {1'b0, sidx3, grp_idx};
  wire            mb_hit = mbist_en & (mbist_id[7:BI_W] == mb_grp_hi);
  wire [     7:0] mb_id_bank = {MB_KB[7:BI_W], mbist_id[BI_W-1:0]};

  // ------------------------------------------------------------ injection filter
  // With ONCE set only the groups of slice 0 take the request (slice 0 holds
  // map 0: its first weight beat of every pass writes block 0). Every group
  // of the slice registers every beat of the slice, so the groups see the
  // injected beat in the same cycle, whichever of them it writes: done is
  // that beat with a request, and every group's filter masks from the next
  // cycle. The slice consumes one ONCE request on one beat, as one unit.
  wire            once_take = (slice_idx == {C_W{1'b0}});
  wire [     1:0] inj_in = inj_ecc & {2{once_take | ~inj_once}};
  wire [     1:0] km_inj;
  wire            km_inj_done;

  lsn_bnd_inj #(
      .W        (2),
      .ONCE_TAKE(1)
  ) u_inj_km (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_in),
      .once     (inj_once),
      .done_out (inj_done),
      .req_unit (km_inj),
      .done_unit(km_inj_done)
  );

  // ------------------------------------------------------------ blocks
  wire [      NB-1:0] blk_ce;
  wire [      NB-1:0] blk_ue;
  wire [NB*KB_AW-1:0] blk_eaddr;
  wire [      NB-1:0] blk_inj_done;
  wire [  NB*144-1:0] blk_mb_rdata;
  // every block hands off in the same cycle: block 0 drives hand_valid
  // verilator lint_off UNUSEDSIGNAL
  wire [      NB-1:0] blk_hand_valid;
  // verilator lint_on UNUSEDSIGNAL

  genvar bj;
  generate
    for (bj = 0; bj < NB; bj = bj + 1) begin : g_blk
      wire        rd_valid;
      wire [15:0] weight;
      wire        weight_nz;

      lsn_kbank #(
          .DEPTH(1 << KB_AW),
          .MB_ID(LSN_MB_ID_KB + bj)
      ) u_kbank (
          .clk        (gclk),
          .rst_n      (rst_n),
          .rd_en      (mac_s1 & blk_en_q[bj]),
          .rd_half    (khalf_q),
          .rd_addr    (kaddr_s1),
          .rd_valid   (rd_valid),
          .rd_data    (weight),
          .rd_nz      (weight_nz),
          .wr_en      (kwr_v_q & kwr_be_q[bj]),
          .wr_half    (kwr_half_q),
          .wr_addr    (kwr_addr_q),
          .wr_data    (kwr_data_q[16*bj+:16]),
          .ce_ev      (blk_ce[bj]),
          .ue_ev      (blk_ue[bj]),
          .err_addr   (blk_eaddr[KB_AW*bj+:KB_AW]),
          .inj_ecc    (km_inj),
          .inj_done   (blk_inj_done[bj]),
          .scan_en    (scan_en),
          .mbist_en   (mb_hit),
          .mbist_id   (mb_id_bank),
          .mbist_addr (mbist_addr),
          .mbist_we   (mbist_we),
          .mbist_wdata(mbist_wdata),
          .mbist_rdata(blk_mb_rdata[144*bj+:144])
      );

      lsn_mac u_mac (
          .clk         (gclk),
          .rst_n       (rst_n),
          .flush       (flush),
          .in_int8     (int8_q),
          .in_mac      (mac_s3 & rd_valid),
          .in_value    (value_s3),
          .in_weight   (weight),
          .in_wnz      (weight_nz),
          .in_orow     (orow_s3),
          .in_slot     (slot_s3),
          .in_hand     (hand_s3),
          .in_hand_slot(hslot_s3),
          .hand_valid  (blk_hand_valid[bj]),
          .hand_data   (hand_data[HW*bj+:HW])
      );
    end
  endgenerate

  // The banks' own done pulses (a written bank with a request) fall in this
  // cycle too; the group counts the beat, also when none of its banks is in it.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_blk_done = ^blk_inj_done;
  // verilator lint_on UNUSEDSIGNAL
  assign km_inj_done = kwr_v_q & (|km_inj);

  // ------------------------------------------------------------ errors
  // Registered once on the free clock, as the slice's event register; the
  // slice controller combines the groups (one more flop, as before).
  reg                   km_ce_q;
  reg                   km_ue_q;
  reg     [MG_EA_W-1:0] km_addr_q;
  reg     [MG_EA_W-1:0] km_addr_d;
  integer               ei;

  // lowest-numbered reporting block
  always @(*) begin
    km_addr_d = km_addr_q;
    for (ei = NB - 1; ei >= 0; ei = ei - 1) begin
      if (blk_ce[ei] || blk_ue[ei]) begin
        km_addr_d = {ei[BI_W-1:0], blk_eaddr[KB_AW*ei+:KB_AW]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      km_ce_q <= 1'b0;
      km_ue_q <= 1'b0;
    end else begin
      km_ce_q <= |blk_ce;
      km_ue_q <= |blk_ue;
    end
  end

  always @(posedge clk) begin
    if ((|blk_ce) || (|blk_ue)) begin
      km_addr_q <= km_addr_d;
    end
  end

  // ------------------------------------------------------------ MBIST read data
  // The banks' MBIST read flag runs on the gated clock, which stops with
  // mbist_en, so a bank keeps showing its last raw word: the read data is
  // passed on only in the cycle after a possible raw read (free-clock flag).
  reg     [143:0] mb_or;
  reg             mbist_rd_s1;
  integer         mi;

  always @(*) begin
    mb_or = 144'd0;
    for (mi = 0; mi < NB; mi = mi + 1) begin
      mb_or = mb_or | blk_mb_rdata[144*mi+:144];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_rd_s1 <= 1'b0;
    end else begin
      mbist_rd_s1 <= mb_hit && !mbist_we;
    end
  end

  // ------------------------------------------------------------ idle
  reg idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= ~(drain_busy | kwr_v_q | kw_hit | bc_mac | bc_hand);
    end
  end

  // ------------------------------------------------------------ clock gate
  // The gated clock runs while reset is asserted and in the first cycle after
  // its release (rst_run_q, a flop on the free clock: the reset net is not
  // data to the enable). The control pulses are in the enable so that a
  // flush or pass start always reaches the group's flops, whatever the
  // broadcast did before; a bank event keeps the clock until it falls.
  reg rst_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_run_q <= 1'b1;
    else rst_run_q <= 1'b0;
  end

  assign gate_en = bc_mac | bc_hand | drain_busy | kw_hit | kwr_v_q | flush | layer_start |
      pass_start | mbist_en | (|blk_ce) | (|blk_ue) | cg_disable | rst_run_q;

  lsn_clk_gate u_cg (
      .clk    (clk),
      .en     (gate_en),
      .test_en(scan_mode),
      .gclk   (gclk)
  );

  assign hand_valid  = blk_hand_valid[0];
  assign km_ce_ev    = km_ce_q;
  assign km_ue_ev    = km_ue_q;
  assign km_err_addr = km_addr_q;
  assign mbist_rdata = mb_or & {144{mbist_rd_s1}};
  assign grp_idle    = idle_q;

endmodule
