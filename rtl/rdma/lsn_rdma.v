// ----------------------------------------------------------------------------
// lsn_rdma: read DMA. AXI4 read manager for the descriptor fetch (client 0),
//   the kernel stream (client 1) and the input group streams (clients 2..9).
//
// Function: one burst generator per client (16-beat windows, never 4 KB
//   crossing); a round-robin arbiter over the clients that the slot policy
//   allows (slot caps, a 256-beat lease per input group, one slot kept for
//   the group rsv_grp), grant registered; 16 slots, slot index = AXI ID; a
//   reorder buffer delivers each client's data in address order, the groups'
//   through their staging regions of the head-buffer RAM, every client from
//   a 4-beat output FIFO; in_avail shows which groups have a head beat.
//   Per-ID response timeout, SLVERR/DECERR and buffer ECC events. flush stops
//   issuing, drops all data and drains every outstanding R (r_ready high).
// Kernel: one region per kp_start (kp_koff, kp_kbytes, stable until the next
//   kp_start); kd_stop drops the rest of it; kd_gen flips with each start.
// Latency: kp_start -> first kernel AR after 7 cycles at the earliest;
//   R handshake -> descriptor/kernel beat valid after 5 cycles, group beat
//   after 9 cycles at the earliest.
// Handshakes: valid/ready on AR, R and every client port; in_valid/in_data
//   follow in_sel in the same cycle. At most one AR grant every third cycle
//   (bursts are up to 16 beats).
// ----------------------------------------------------------------------------
module lsn_rdma #(
    parameter integer LCW = 409,          // LC_W of lsn_defs.vh
    parameter integer PCW = 140,          // PC_W of lsn_defs.vh
    parameter integer DW  = `LSN_AXI_DW,  // AXI data width
    parameter integer IDW = `LSN_AXI_IDW  // AXI ID width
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
    input  wire [   31:0] axi_timeout,    // cycles; 0 disables
    // AXI read channels (core side of the crossing)
    output wire           ar_valid,
    input  wire           ar_ready,
    output wire [IDW-1:0] ar_id,
    output wire [   39:0] ar_addr,
    output wire [    7:0] ar_len,
    input  wire           r_valid,
    output wire           r_ready,
    input  wire [IDW-1:0] r_id,
    input  wire [ DW-1:0] r_data,
    input  wire [    1:0] r_resp,
    input  wire           r_last,         // checked against ar_len (rerr_ev)
    // descriptor client
    input  wire           dsc_req_valid,
    output wire           dsc_req_ready,
    input  wire [   39:0] dsc_req_addr,   // 128-byte aligned, 128 bytes
    output wire           dsc_valid,
    input  wire           dsc_ready,
    output wire [ DW-1:0] dsc_data,
    output wire           dsc_last,
    output wire           dsc_err,        // the fetch got SLVERR/DECERR
    // kernel stream
    output wire           kd_valid,
    input  wire           kd_ready,
    output wire [ DW-1:0] kd_data,
    output wire           kd_last,
    output wire           kd_gen,         // region generation of the beat
    input  wire           kd_stop,        // pulse: drop the rest of the kernel region
    // input group streams
    input  wire [    2:0] in_sel,         // group delivered on in_valid/in_data
    output wire [    7:0] in_avail,       // group g has a head beat
    input  wire [    2:0] rsv_grp,        // group kept a slot (the one the unpacker parses)
    output wire           in_valid,
    input  wire           in_ready,
    output wire [ DW-1:0] in_data,
    output wire           in_end,         // last beat of the group's stride region
    input  wire [    7:0] in_grp_done,    // pulse: group parsed, drop the rest
    // status and errors
    output wire           rd_idle,
    output wire           rd_beat,        // R handshake (performance counter)
    output wire           rerr_ev,
    output wire [   39:0] rerr_addr,
    output wire           tmo_ev,
    output wire [   39:0] tmo_addr,
    output wire           rob_ce_ev,
    output wire           rob_ue_ev,
    output wire [   39:0] rob_err_addr,
    input  wire [    1:0] inj_ecc,
    output wire           inj_done,
    // MBIST and scan
    input  wire           scan_en,
    input  wire           mbist_en,
    input  wire [    7:0] mbist_id,
    input  wire [   15:0] mbist_addr,
    input  wire           mbist_we,
    input  wire [  143:0] mbist_wdata,
    output wire [  143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer NGRP = LSN_MAX_GROUPS;
  localparam integer NCLI = 2 + NGRP;
  localparam integer CLI_W = 4;
  localparam integer CLI_DSC = 0;
  localparam integer CLI_KER = 1;
  localparam integer CLI_GRP = 2;  // group g is client CLI_GRP + g
  localparam integer BEAT_LSB = $clog2(DW / 8);
  localparam integer CNT_W = 5;  // slot counts 0..16
  localparam integer AR_W = IDW + 40 + 4;  // AR buffer entry {id, addr, len}
  localparam integer LEASE = 256;  // staging beats per group (head-buffer RAM region)

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_rdma: LCW/PCW differ from LC_W/PC_W");
    end
    if ((DW != 64 && DW != 128) || IDW != 4 || NGRP != 8) begin : g_bad_param
      $error("lsn_rdma: DW must be 64 or 128, IDW 4 and 8 groups");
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
          .BEAT_LSB(BEAT_LSB),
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
  // slots are dropped and its order FIFO and head buffer emptied.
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
  wire [     15:0] free_mask;
  wire             fe_valid;
  wire [      3:0] fe_id;
  wire [CLI_W-1:0] fe_cli;
  wire             al_valid;
  wire [      3:0] al_id;
  wire [CLI_W-1:0] al_cli;
  wire [      3:0] al_len;
  wire [ NGRP-1:0] lse_ret;  // one beat of lease back per group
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
      .al_valid   (al_valid),
      .al_id      (al_id),
      .al_cli     (al_cli),
      .al_len     (al_len),
      .gnt_pend   (gnt_pend),
      .used       (used_q)
  );

  wire [39:0] al_addr = cand_addr[al_cli*40+:40];
  wire        al_rlast = cand_last[al_cli];
  wire [ 3:0] ar_len_b;

  // AR buffer: outputs from flops; never cleared (an AR shown stays shown)
  lsn_skid_buf #(
      .WIDTH(AR_W)
  ) u_ar_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (al_valid),
      .in_ready (ar_in_ready),
      .in_data  ({al_id, al_addr, al_len}),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data ({ar_id, ar_addr, ar_len_b})
  );

  assign ar_len = {4'd0, ar_len_b};

  // ---------------------------------------------------------------- slots and ROB
  wire             fr_valid;
  wire [      3:0] fr_id;
  wire [CLI_W-1:0] fr_cli;
  wire             rob_wr_en;
  wire [      7:0] rob_wr_addr;
  wire [   DW-1:0] rob_wr_data;
  wire [     79:0] slot_rcv;
  wire [     63:0] slot_len;
  wire [     15:0] slot_rlast;
  wire [     15:0] slot_err;

  lsn_rdma_slots #(
      .DW   (DW),
      .NCLI (NCLI),
      .CLI_W(CLI_W)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .al_valid   (al_valid),
      .al_id      (al_id),
      .al_cli     (al_cli),
      .al_addr    (al_addr),
      .al_len     (al_len),
      .al_rlast   (al_rlast),
      .free_mask  (free_mask),
      .drop_cli   (clr_q),
      .fr_valid   (fr_valid),
      .fr_id      (fr_id),
      .fr_cli     (fr_cli),
      .fe_valid   (fe_valid),
      .fe_id      (fe_id),
      .fe_cli     (fe_cli),
      .r_valid    (r_valid),
      .r_ready    (r_ready),
      .r_id       (r_id),
      .r_data     (r_data),
      .r_resp     (r_resp),
      .r_last     (r_last),
      .rob_wr_en  (rob_wr_en),
      .rob_wr_addr(rob_wr_addr),
      .rob_wr_data(rob_wr_data),
      .slot_rcv   (slot_rcv),
      .slot_len   (slot_len),
      .slot_rlast (slot_rlast),
      .slot_err   (slot_err),
      .axi_timeout(axi_timeout),
      .rerr_ev    (rerr_ev),
      .rerr_addr  (rerr_addr),
      .tmo_ev     (tmo_ev),
      .tmo_addr   (tmo_addr)
  );

  localparam integer NDIR = 2;  // descriptor and kernel: output FIFOs fed from the ROB

  wire [   NCLI-1:0] hb_valid;
  wire [   NCLI-1:0] hb_ready;
  wire [NCLI*DW-1:0] hb_data;
  wire [   NCLI-1:0] hb_end;
  wire [   NCLI-1:0] hb_err;
  wire               dlv_idle;
  wire               stg_idle;
  wire               sw_valid;
  wire [        2:0] sw_grp;
  wire [     DW+1:0] sw_data;
  wire               rob_ce;
  wire               rob_ue;
  wire [       39:0] rob_addr;
  wire               hbr_ce;
  wire               hbr_ue;
  wire [       39:0] hbr_addr;
  wire               rob_inj_done;
  wire               hbr_inj_done;
  wire [      143:0] rob_mbist_rdata;
  wire [      143:0] hbr_mbist_rdata;
  // the head-buffer RAM takes an injection only in a cycle without a ROB
  // write, so one request cycle corrupts one word
  wire [        1:0] hbr_inj = rob_wr_en ? 2'b00 : inj_ecc;

  lsn_rdma_rob #(
      .DW      (DW),
      .NCLI    (NCLI),
      .CLI_W   (CLI_W),
      .NDIR    (NDIR),
      .HB_DEPTH(4),
      .OF_DEPTH(16)
  ) u_rob (
      .clk        (clk),
      .rst_n      (rst_n),
      .al_valid   (al_valid),
      .al_id      (al_id),
      .al_cli     (al_cli),
      .clr_cli    (clr_q),
      .slot_rcv   (slot_rcv),
      .slot_len   (slot_len),
      .slot_rlast (slot_rlast),
      .slot_err   (slot_err),
      .fr_valid   (fr_valid),
      .fr_id      (fr_id),
      .fr_cli     (fr_cli),
      .rob_wr_en  (rob_wr_en),
      .rob_wr_addr(rob_wr_addr),
      .rob_wr_data(rob_wr_data),
      .hb_valid   (hb_valid[NDIR-1:0]),
      .hb_ready   (hb_ready[NDIR-1:0]),
      .hb_data    (hb_data[NDIR*DW-1:0]),
      .hb_end     (hb_end[NDIR-1:0]),
      .hb_err     (hb_err[NDIR-1:0]),
      .sw_valid   (sw_valid),
      .sw_grp     (sw_grp),
      .sw_data    (sw_data),
      .dlv_idle   (dlv_idle),
      .ce_ev      (rob_ce),
      .ue_ev      (rob_ue),
      .err_addr   (rob_addr),
      .inj_ecc    (inj_ecc),
      .inj_done   (rob_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(rob_mbist_rdata)
  );

  lsn_rdma_stage #(
      .DW       (DW),
      .NGRP     (NGRP),
      .REG_DEPTH(LEASE),
      .HB_DEPTH (4)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .sw_valid   (sw_valid),
      .sw_grp     (sw_grp),
      .sw_data    (sw_data),
      .clr_grp    (clr_q[CLI_GRP+:NGRP]),
      .ret        (lse_ret),
      .hb_valid   (hb_valid[CLI_GRP+:NGRP]),
      .hb_ready   (hb_ready[CLI_GRP+:NGRP]),
      .hb_data    (hb_data[CLI_GRP*DW+:NGRP*DW]),
      .hb_end     (hb_end[CLI_GRP+:NGRP]),
      .hb_err     (hb_err[CLI_GRP+:NGRP]),
      .stg_idle   (stg_idle),
      .ce_ev      (hbr_ce),
      .ue_ev      (hbr_ue),
      .err_addr   (hbr_addr),
      .inj_ecc    (hbr_inj),
      .inj_done   (hbr_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(hbr_mbist_rdata)
  );

  // both buffers report through the ROB sources; the ROB row wins when both
  // decode an error in one cycle
  assign rob_ce_ev    = rob_ce | hbr_ce;
  assign rob_ue_ev    = rob_ue | hbr_ue;
  assign rob_err_addr = (rob_ce | rob_ue) ? rob_addr : hbr_addr;
  assign inj_done     = rob_inj_done | hbr_inj_done;
  assign mbist_rdata  = rob_mbist_rdata | hbr_mbist_rdata;

  // ---------------------------------------------------------------- kernel output register
  // The beat offered on kd_* is held here with its region generation: a
  // dropped region's beat already offered stays offered until taken
  // (valid/ready), and the consumer drops it by its generation.
  reg           kh_v_q;
  reg           kh_last_q;
  reg           kh_gen_q;
  reg  [DW-1:0] kh_data_q;
  wire          kh_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kh_v_q <= 1'b0;
    end else if (flush) begin
      kh_v_q <= 1'b0;
    end else if (kh_load) begin
      kh_v_q <= 1'b1;
    end else if (kd_ready) begin
      kh_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (kh_load) begin
      kh_data_q <= hb_data[CLI_KER*DW+:DW];
      kh_last_q <= hb_end[CLI_KER];
      kh_gen_q  <= kgen_q;
    end
  end

  // ---------------------------------------------------------------- client ports
  // A client being cleared shows no beat in the clear cycle. The kernel
  // client's FIFO shows none from kp_start or kd_stop until its clear either,
  // so no beat of a dropped region enters the kernel output register then.
  wire [NCLI-1:0] kmask = {
    {(NCLI - CLI_KER - 1) {1'b0}}, kp_start | kstart_s1 | kd_stop, {CLI_KER{1'b0}}
  };
  wire [NCLI-1:0] hb_show = hb_valid & ~clr_q & ~kmask;

  assign kh_load = hb_show[CLI_KER] & (~kh_v_q | kd_ready) & ~flush;
  wire [CLI_W-1:0] sel_cli = {1'b0, in_sel} + CLI_GRP[CLI_W-1:0];

  assign dsc_valid = hb_show[CLI_DSC];
  assign dsc_data  = hb_data[CLI_DSC*DW+:DW];
  assign dsc_last  = hb_end[CLI_DSC];
  assign dsc_err   = hb_err[CLI_DSC];
  assign kd_valid  = kh_v_q;
  assign kd_data   = kh_data_q;
  assign kd_last   = kh_last_q;
  assign kd_gen    = kh_gen_q;
  assign in_avail  = hb_show[CLI_GRP+:NGRP];
  assign in_valid  = hb_show[sel_cli];
  assign in_data   = hb_data[sel_cli*DW+:DW];
  assign in_end    = hb_end[sel_cli];

  assign hb_ready[CLI_DSC] = dsc_ready & hb_show[CLI_DSC];
  assign hb_ready[CLI_KER] = kh_load;
  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_grp_ready
      assign hb_ready[CLI_GRP+gg] = in_ready & (in_sel == gg) & hb_show[CLI_GRP+gg];
    end
  endgenerate

  // ---------------------------------------------------------------- status
  reg rd_idle_q;
  reg rd_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_idle_q <= 1'b0;
      rd_beat_q <= 1'b0;
    end else begin
      rd_idle_q <= (&free_mask) & ~ar_valid & ar_in_ready & ~(|st_busy) & dlv_idle & ~kh_v_q &
                   stg_idle & ~gnt_pend & ~kstart_s1 & ~grun_q & ~(|clr_q);
      rd_beat_q <= r_valid & r_ready;
    end
  end

  assign rd_idle = rd_idle_q;
  assign rd_beat = rd_beat_q;

  // the configuration buses carry fields of other units; fe_id is used
  // inside the slot table; used_q is observed by the bound checker.
  wire unused_ok = ^{layer_cfg, pass_cfg, fe_id, used_q};

endmodule
