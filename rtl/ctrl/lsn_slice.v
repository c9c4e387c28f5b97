// ----------------------------------------------------------------------------
// lsn_slice: one slice: lsn_ctrl, 16 lsn_kbank + 16 lsn_mac and the slice
// clock gate. Everything runs on the gated clock.
//
// Broadcast: ctrl registers (t0) -> copy registers, one per 4 blocks (t1),
//       which read the kernel banks -> weight in t3; value, row, slot and
//       hand-off go through two more registers and meet the weight at the MAC
//       input in t3 -> product accumulated at the end of t5 -> hand_valid /
//       hand_data (block i in 64i+63:64i, {row 1, row 0}) in t6.
// Blocks: block i is used when 16q + i <= NP_M1; an unused block neither
//       reads its (unwritten) bank nor accumulates, and hands off zeros.
// Kernel writes: kw beat for this slice registered (t+1), written in t+1.
// Gate: en = ctrl slice_active | kw write | MAC drain | MBIST | reset |
//       cg_disable; scan_mode forces the clock on.
// Errors: bank ce/ue ORed, registered, with {block index, word address} of
//       the lowest reporting block.
// Mode: INT16 only (MAC blocks with in_int8 low, banks used whole); the
//       block's slice with INT8 and bank halves is lsn_part_slice.
// ----------------------------------------------------------------------------
module lsn_slice #(
    parameter integer LCW       = 409,                      // LC_W of lsn_defs.vh
    parameter integer PCW       = 140,                      // PC_W of lsn_defs.vh
    parameter integer EW        = 42,                       // PXE_W of lsn_defs.vh
    parameter integer C         = `LSN_NUM_SLICES,
    parameter integer KB_AW     = $clog2(`LSN_KB_WORDS),
    parameter integer C_W       = (C > 1) ? $clog2(C) : 1,
    parameter integer SLICE_IDX = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    // sequencer
    input  wire             flush,
    input  wire [  LCW-1:0] layer_cfg,
    input  wire [  PCW-1:0] pass_cfg,
    input  wire             layer_start,
    input  wire             pass_start,
    // lane head from lsn_alloc
    input  wire             sl_valid,
    output wire             sl_pop,
    input  wire [   EW-1:0] sl_entry,
    // kernel-bank writes from lsn_kmem_loader (the slice selects itself)
    input  wire             kw_valid,
    input  wire [  C_W-1:0] kw_slice,
    input  wire [     15:0] kw_be,
    input  wire [KB_AW-1:0] kw_addr,
    input  wire [    255:0] kw_data,
    // column hand-off to PRE
    input  wire             credit_ret,
    input  wire             kl_pass_done,
    output wire             hand_valid,
    output wire [16*64-1:0] hand_data,
    // clock gating
    input  wire             cg_disable,
    input  wire             scan_mode,
    // errors and injection
    output wire             km_ce_ev,
    output wire             km_ue_ev,
    output wire [     39:0] km_err_addr,
    output wire             par_ev,
    output wire [     39:0] par_addr,
    input  wire [      1:0] inj_ecc,
    output wire             inj_done,
    input  wire             inj_par,
    output wire             inj_par_done,
    // test
    input  wire             scan_en,
    input  wire             mbist_en,
    input  wire [      7:0] mbist_id,
    input  wire [     15:0] mbist_addr,
    input  wire             mbist_we,
    input  wire [    143:0] mbist_wdata,
    output wire [    143:0] mbist_rdata,
    // status and performance
    output wire             mac_active,
    output wire             stall_barrier,
    output wire             slice_idle
);

  `include "lsn_defs.vh"

  localparam integer NBLK = LSN_MPS;  // MAC blocks
  localparam integer NCOPY = 4;  // broadcast copies
  localparam integer BPC = NBLK / NCOPY;  // blocks per copy
  localparam integer BLK_W = 7;  // global block index width
  localparam [3:0] DRAIN = 4'd8;  // cycles from a broadcast to a settled slice
  localparam [2:0] SIDX = SLICE_IDX[2:0];

  generate
    if (C != LSN_C || KB_AW != LSN_KB_AW || NBLK != 16) begin : g_bad_cfg
      $error("lsn_slice: C, KB_AW or blocks per slice differ from the configuration");
    end
    if (SLICE_IDX < 0 || SLICE_IDX >= C) begin : g_bad_idx
      $error("lsn_slice: SLICE_IDX out of range");
    end
  endgenerate

  wire             gclk;
  wire             gate_en;

  // ------------------------------------------------------------ controller
  wire             bc_mac;
  wire [KB_AW-1:0] bc_kaddr;
  wire [     15:0] bc_value;
  wire             bc_orow;
  wire [      2:0] bc_slot;
  wire             bc_hand;
  wire [      2:0] bc_hand_slot;
  wire             ctrl_idle;
  wire             slice_active;

  lsn_ctrl #(
      .LCW  (LCW),
      .PCW  (PCW),
      .EW   (EW),
      .KB_AW(KB_AW),
      .C_W  (C_W)
  ) u_ctrl (
      .clk          (gclk),
      .rst_n        (rst_n),
      .slice_idx    (SIDX[C_W-1:0]),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .layer_start  (layer_start),
      .pass_start   (pass_start),
      .sl_valid     (sl_valid),
      .sl_pop       (sl_pop),
      .sl_entry     (sl_entry),
      .bc_mac       (bc_mac),
      .bc_kaddr     (bc_kaddr),
      .bc_value     (bc_value),
      .bc_orow      (bc_orow),
      .bc_slot      (bc_slot),
      .bc_hand      (bc_hand),
      .bc_hand_slot (bc_hand_slot),
      .credit_ret   (credit_ret),
      .kl_pass_done (kl_pass_done),
      .ctrl_idle    (ctrl_idle),
      .slice_active (slice_active),
      .stall_barrier(stall_barrier),
      .par_ev       (par_ev),
      .par_addr     (par_addr),
      .inj_par      (inj_par),
      .inj_par_done (inj_par_done)
  );

  // ------------------------------------------------------------ used blocks
  // verilator lint_off UNUSEDSIGNAL
  wire    [     7:0] np_m1 = pass_cfg[PC_NP_M1+:PC_NP_M1_W];
  wire    [     1:0] clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  // verilator lint_on UNUSEDSIGNAL
  wire    [     2:0] q_idx = SIDX >> clog2;
  reg     [NBLK-1:0] blk_en_q;
  reg     [NBLK-1:0] blk_en_d;
  integer            bi;

  always @(*) begin
    for (bi = 0; bi < NBLK; bi = bi + 1) begin
      blk_en_d[bi] = ({q_idx, 4'd0} | bi[6:0]) <= np_m1;
    end
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      blk_en_q <= {NBLK{1'b0}};
    end else if (flush || layer_start) begin
      blk_en_q <= {NBLK{1'b0}};
    end else if (pass_start) begin
      blk_en_q <= blk_en_d;
    end
  end

  // ------------------------------------------------------------ kernel writes
  wire             kw_hit = kw_valid & (kw_slice == SIDX[C_W-1:0]);
  reg              kwr_v_q;
  reg  [     15:0] kwr_be_q;
  reg  [KB_AW-1:0] kwr_addr_q;
  reg  [    255:0] kwr_data_q;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      kwr_v_q <= 1'b0;
    end else begin
      kwr_v_q <= kw_hit & ~flush;
    end
  end

  always @(posedge gclk) begin
    if (kw_hit) begin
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

  // ------------------------------------------------------------ blocks
  wire [NBLK-1:0] blk_ce;
  wire [NBLK-1:0] blk_ue;
  wire [NBLK*KB_AW-1:0] blk_eaddr;
  wire [NBLK-1:0] blk_inj_done;
  wire [NBLK*144-1:0] blk_mb_rdata;
  // every block hands off in the same cycle: block 0 drives hand_valid
  // verilator lint_off UNUSEDSIGNAL
  wire [NBLK-1:0] blk_hand_valid;
  // verilator lint_on UNUSEDSIGNAL

  genvar g;
  genvar i;
  generate
    for (g = 0; g < NCOPY; g = g + 1) begin : g_copy
      // t1: broadcast copy; t2, t3: delay to the weight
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

      for (i = g * BPC; i < (g + 1) * BPC; i = i + 1) begin : g_blk
        localparam integer GIDX = SLICE_IDX * NBLK + i;
        wire         rd_valid;
        wire [ 15:0] weight;
        wire         weight_nz;
        wire [127:0] mac_hand;  // LSN_HAND_W

        lsn_kbank #(
            .DEPTH(1 << KB_AW),
            .MB_ID(LSN_MB_ID_KB + GIDX)
        ) u_kbank (
            .clk        (gclk),
            .rst_n      (rst_n),
            .rd_en      (mac_s1 & blk_en_q[i]),
            .rd_half    (1'b0),
            .rd_addr    (kaddr_s1),
            .rd_valid   (rd_valid),
            .rd_data    (weight),
            .rd_nz      (weight_nz),
            .wr_en      (kwr_v_q & kwr_be_q[i]),
            .wr_half    (1'b0),
            .wr_addr    (kwr_addr_q),
            .wr_data    (kwr_data_q[16*i+:16]),
            .ce_ev      (blk_ce[i]),
            .ue_ev      (blk_ue[i]),
            .err_addr   (blk_eaddr[KB_AW*i+:KB_AW]),
            .inj_ecc    (inj_ecc),
            .inj_done   (blk_inj_done[i]),
            .scan_en    (scan_en),
            .mbist_en   (mbist_en),
            .mbist_id   (mbist_id),
            .mbist_addr (mbist_addr),
            .mbist_we   (mbist_we),
            .mbist_wdata(mbist_wdata),
            .mbist_rdata(blk_mb_rdata[144*i+:144])
        );

        lsn_mac u_mac (
            .clk         (gclk),
            .rst_n       (rst_n),
            .flush       (flush),
            .in_int8     (1'b0),
            .in_mac      (mac_s3 & rd_valid),
            .in_value    (value_s3),
            .in_weight   (weight),
            .in_wnz      (weight_nz),
            .in_orow     (orow_s3),
            .in_slot     (slot_s3),
            .in_hand     (hand_s3),
            .in_hand_slot(hslot_s3),
            .hand_valid  (blk_hand_valid[i]),
            .hand_data   (mac_hand)
        );

        // INT16 only: set 0 of the block; set 1 is zero with in_int8 low
        assign hand_data[64*i+:64] = mac_hand[63:0];
        // verilator lint_off UNUSEDSIGNAL
        wire unused_set1 = ^mac_hand[127:64];
        // verilator lint_on UNUSEDSIGNAL
      end
    end
  endgenerate

  // ------------------------------------------------------------ errors
  reg            km_ce_q;
  reg            km_ue_q;
  reg     [39:0] km_addr_q;
  reg     [39:0] km_addr_d;
  integer        ei;

  // lowest-numbered reporting block
  always @(*) begin
    km_addr_d = km_addr_q;
    for (ei = NBLK - 1; ei >= 0; ei = ei - 1) begin
      if (blk_ce[ei] || blk_ue[ei]) begin
        km_addr_d = {{(40 - BLK_W - KB_AW) {1'b0}}, SIDX, ei[3:0], blk_eaddr[KB_AW*ei+:KB_AW]};
      end
    end
  end

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      km_ce_q <= 1'b0;
      km_ue_q <= 1'b0;
    end else begin
      km_ce_q <= |blk_ce;
      km_ue_q <= |blk_ue;
    end
  end

  always @(posedge gclk) begin
    if ((|blk_ce) || (|blk_ue)) begin
      km_addr_q <= km_addr_d;
    end
  end

  // ------------------------------------------------------------ MBIST and status
  reg     [143:0] mb_or;
  integer         mi;

  always @(*) begin
    mb_or = 144'd0;
    for (mi = 0; mi < NBLK; mi = mi + 1) begin
      mb_or = mb_or | blk_mb_rdata[144*mi+:144];
    end
  end

  // ------------------------------------------------------------ clock gate
  // The gated clock runs while reset is asserted and in the first cycle after
  // its release, so that every gated flop sees an edge with reset low (a
  // simulator that samples an asynchronous reset only at clock edges needs
  // it). The request comes from a flop on the free-running clock, so that the
  // reset net is not data to the clock-gate enable.
  reg rst_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_run_q <= 1'b1;
    else rst_run_q <= 1'b0;
  end

  assign gate_en = slice_active | cg_disable | kw_hit | kwr_v_q | drain_busy | mbist_en |
      km_ce_q | km_ue_q | rst_run_q;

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
  assign inj_done    = |blk_inj_done;
  assign mbist_rdata = mb_or;
  assign mac_active  = bc_mac;
  assign slice_idle  = ctrl_idle & ~drain_busy & ~kwr_v_q;

endmodule
