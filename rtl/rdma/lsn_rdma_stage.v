// ----------------------------------------------------------------------------
// lsn_rdma_stage: head-buffer RAM of the read DMA: one staging region per
//   input group, its read scheduler and the groups' output FIFOs.
//
// Function: the head-buffer RAM (lsn_ram_1r1w_ecc, NGRP x REG_DEPTH rows of
//   {err, end, data}, SEC-DED) holds region g at rows {g, ptr}, a circular
//   FIFO per group. Group beats read out of the ROB arrive on sw_* and are
//   registered (write stage W1: the HBR's write port from flops only) and
//   written at {g, wptr[g]}; the lease of the slot policy guarantees a free
//   row. A round-robin scheduler reads one staged beat per cycle for a group
//   whose 4-beat output FIFO (flops) has a credit; each read gives one beat
//   of lease back (ret, registered). A group clear (clr_grp) resets its
//   pointers, count and FIFO and flips its generation so that reads in
//   flight are dropped.
// Latency: beat on sw_* in cycle n -> HBR write in n+1 -> readable from n+2;
//   read in n -> beat into the output FIFO at the end of n+2 -> hb_valid n+3.
// Handshakes: sw_* is a single-cycle push (no back-pressure); hb_valid /
//   hb_ready per group (valid from flops).
// ----------------------------------------------------------------------------
module lsn_rdma_stage #(
    parameter integer DW        = `LSN_AXI_DW,  // AXI data width
    parameter integer NGRP      = 8,            // input groups
    parameter integer REG_DEPTH = 256,          // staging beats per group (lease)
    parameter integer HB_DEPTH  = 4             // output-FIFO beats per group
) (
    input  wire               clk,
    input  wire               rst_n,
    // group beats from the ROB read path (staging register H1)
    input  wire               sw_valid,
    input  wire [        2:0] sw_grp,
    input  wire [     DW+1:0] sw_data,      // {err, end, data}
    // group clear (pulse)
    input  wire [   NGRP-1:0] clr_grp,
    // lease given back: one beat moved out of the staging region (pulse)
    output wire [   NGRP-1:0] ret,
    // group output FIFOs
    output wire [   NGRP-1:0] hb_valid,
    input  wire [   NGRP-1:0] hb_ready,
    output wire [NGRP*DW-1:0] hb_data,
    output wire [   NGRP-1:0] hb_end,       // last beat of the group region
    output wire [   NGRP-1:0] hb_err,       // the burst saw SLVERR/DECERR
    output wire               stg_idle,     // nothing staged, buffered or in flight
    // ECC events and injection
    output wire               ce_ev,
    output wire               ue_ev,
    output wire [       39:0] err_addr,     // 0x800 + HBR row
    input  wire [        1:0] inj_ecc,
    output wire               inj_done,
    // MBIST and scan
    input  wire               scan_en,
    input  wire               mbist_en,
    input  wire [        7:0] mbist_id,
    input  wire [       15:0] mbist_addr,
    input  wire               mbist_we,
    input  wire [      143:0] mbist_wdata,
    output wire [      143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer HBE_W = DW + 2;  // entry {err, end, data}
  localparam integer PTR_W = $clog2(REG_DEPTH);
  localparam integer GRP_W = $clog2(NGRP);
  localparam integer ROW_W = GRP_W + PTR_W;
  localparam integer SCNT_W = PTR_W + 1;  // staged beats 0..REG_DEPTH
  localparam integer CRED_W = $clog2(HB_DEPTH + 1);
  localparam [CRED_W-1:0] CRED_FULL = HB_DEPTH[CRED_W-1:0];
  // HBR port copies: the write port's W1 flops in this many copies, each
  // driving the tile rows of 1/HBR_NCP of the rows (8 of 32 macro tiles on
  // both configurations), so that no one flop drives every tile
  localparam integer HBR_NCP = 4;

  generate
    if (NGRP != 8 || REG_DEPTH != 256 || HB_DEPTH < 4) begin : g_bad_param
      $error("lsn_rdma_stage: 8 groups of 256 staging beats and 4-beat output FIFOs");
    end
  endgenerate

  // ---------------------------------------------------------------- per-group state
  reg [NGRP-1:0] gen_q;  // generation, flipped at a clear
  reg [PTR_W-1:0] wptr_q[0:NGRP-1];
  reg [PTR_W-1:0] rptr_q[0:NGRP-1];
  reg [SCNT_W-1:0] scnt_q[0:NGRP-1];  // written, not yet read
  reg [CRED_W-1:0] cred_q[0:NGRP-1];  // free output-FIFO entries
  reg [NGRP-1:0] ret_q;
  wire [NGRP-1:0] req;
  wire [NGRP-1:0] gnt;
  wire [GRP_W-1:0] gnt_idx;
  wire [NGRP-1:0] hb_wr;
  wire [NGRP-1:0] hb_pop;
  wire [NGRP-1:0] hb_wr_ready;
  wire [NGRP*(CRED_W)-1:0] hb_count;
  wire [HBE_W*NGRP-1:0] hb_rd_data;
  wire rd_en = |req;
  // staging push taken in stage W1: a beat offered in a cycle that clears
  // its group is dropped there, as before the register
  wire sw_take = sw_valid & ~clr_grp[sw_grp];

  // ---------------------------------------------------------------- write stage W1
  // A beat taken in cycle n advances its group's write pointer in n and is
  // written into the HBR in n+1 from these flops (kept copies, one per
  // HBR_NCP part of the tiles). A clear of the group in n+1 still lets the
  // RAM write happen: the row lies beyond the pointers the clear resets, is
  // never counted (the clear wins over the staged count) and is written
  // again before any read of it. The injection kind travels with the beat.
  reg [HBR_NCP-1:0] wv_w1;
  reg [HBR_NCP*ROW_W-1:0] wrow_w1;
  reg [HBR_NCP*HBE_W-1:0] wdata_w1;
  reg [GRP_W-1:0] wgrp_w1;
  reg [1:0] winj_w1;
  // write of the HBR in this cycle (the bound checker's staging push)
  wire wr_en = wv_w1[0];
  wire [GRP_W-1:0] wr_grp = wgrp_w1;

  // ---------------------------------------------------------------- read pipeline tags
  reg t1_valid_s1;
  reg [GRP_W-1:0] t1_grp_s1;
  reg t1_gen_s1;
  reg t2_valid_s2;
  reg [GRP_W-1:0] t2_grp_s2;
  reg t2_gen_s2;
  wire hbr_rvalid;
  wire [HBE_W-1:0] hbr_rdata;
  wire hbr_ce;
  wire hbr_ue;
  wire [ROW_W-1:0] hbr_raddr;
  reg ce_ev_q;
  reg ue_ev_q;
  reg [ROW_W-1:0] err_row_q;

  genvar gg;
  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_grp
      wire take_here = sw_take & (sw_grp == gg);
      wire wr_here = wr_en & (wr_grp == gg);
      wire issue = gnt[gg];

      // clr_grp (an input port) is left out of the request so that it does
      // not reach the HBR read port: a read granted in a clear cycle is
      // dropped by the generation check (t2_gen_s2), returns no lease (the
      // clear resets ret_q) and its credit is restored by the clear.
      assign req[gg] = (scnt_q[gg] != {SCNT_W{1'b0}}) & (cred_q[gg] != {CRED_W{1'b0}});
      assign hb_wr[gg]  = hbr_rvalid & t2_valid_s2 & (t2_grp_s2 == gg) &
                          (t2_gen_s2 == gen_q[gg]) & ~clr_grp[gg];
      assign hb_pop[gg] = hb_valid[gg] & hb_ready[gg];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gen_q[gg]  <= 1'b0;
          wptr_q[gg] <= {PTR_W{1'b0}};
          rptr_q[gg] <= {PTR_W{1'b0}};
          scnt_q[gg] <= {SCNT_W{1'b0}};
          cred_q[gg] <= CRED_FULL;
          ret_q[gg]  <= 1'b0;
        end else if (clr_grp[gg]) begin
          gen_q[gg]  <= ~gen_q[gg];
          wptr_q[gg] <= {PTR_W{1'b0}};
          rptr_q[gg] <= {PTR_W{1'b0}};
          scnt_q[gg] <= {SCNT_W{1'b0}};
          cred_q[gg] <= CRED_FULL;
          ret_q[gg]  <= 1'b0;
        end else begin
          ret_q[gg] <= issue;
          if (take_here) begin
            wptr_q[gg] <= wptr_q[gg] + {{(PTR_W - 1) {1'b0}}, 1'b1};
          end
          if (issue) begin
            rptr_q[gg] <= rptr_q[gg] + {{(PTR_W - 1) {1'b0}}, 1'b1};
          end
          case ({
            wr_here, issue
          })
            2'b10:   scnt_q[gg] <= scnt_q[gg] + {{(SCNT_W - 1) {1'b0}}, 1'b1};
            2'b01:   scnt_q[gg] <= scnt_q[gg] - {{(SCNT_W - 1) {1'b0}}, 1'b1};
            default: scnt_q[gg] <= scnt_q[gg];
          endcase
          case ({
            issue, hb_pop[gg]
          })
            2'b10:   cred_q[gg] <= cred_q[gg] - {{(CRED_W - 1) {1'b0}}, 1'b1};
            2'b01:   cred_q[gg] <= cred_q[gg] + {{(CRED_W - 1) {1'b0}}, 1'b1};
            default: cred_q[gg] <= cred_q[gg];
          endcase
        end
      end

      // output FIFO: staged beats ready for the group stream
      lsn_sync_fifo #(
          .WIDTH(HBE_W),
          .DEPTH(HB_DEPTH)
      ) u_head (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr     (clr_grp[gg]),
          .wr_valid(hb_wr[gg]),
          .wr_ready(hb_wr_ready[gg]),
          .wr_data (hbr_rdata),
          .rd_valid(hb_valid[gg]),
          .rd_ready(hb_ready[gg]),
          .rd_data (hb_rd_data[gg*HBE_W+:HBE_W]),
          .count   (hb_count[gg*CRED_W+:CRED_W])
      );

      assign hb_data[gg*DW+:DW] = hb_rd_data[gg*HBE_W+:DW];
      assign hb_end[gg]         = hb_rd_data[gg*HBE_W+DW];
      assign hb_err[gg]         = hb_rd_data[gg*HBE_W+DW+1];
    end
  endgenerate

  // ---------------------------------------------------------------- read scheduler
  lsn_rr_arb #(
      .N(NGRP)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .take   (rd_en),
      .gnt    (gnt),
      .gnt_idx(gnt_idx)
  );

  genvar gk;
  generate
    for (gk = 0; gk < HBR_NCP; gk = gk + 1) begin : g_w1
      // keep: equal copies by construction, one per part of the tiles;
      // synthesis must not merge them
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wv_w1[gk] <= 1'b0;
        end else begin
          wv_w1[gk] <= sw_take;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (sw_take) begin
          wrow_w1[gk*ROW_W+:ROW_W]  <= {sw_grp, wptr_q[sw_grp]};
          wdata_w1[gk*HBE_W+:HBE_W] <= sw_data;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (sw_take) begin
      wgrp_w1 <= sw_grp;
    end
  end

  // the injection kind of the beat, in the cycle of its HBR write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winj_w1 <= 2'b00;
    end else begin
      winj_w1 <= sw_take ? inj_ecc : 2'b00;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_s1 <= 1'b0;
      t2_valid_s2 <= 1'b0;
    end else begin
      t1_valid_s1 <= rd_en;
      t2_valid_s2 <= t1_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      t1_grp_s1 <= gnt_idx;
      t1_gen_s1 <= gen_q[gnt_idx];
    end
    if (t1_valid_s1) begin
      t2_grp_s2 <= t1_grp_s1;
      t2_gen_s2 <= t1_gen_s1;
    end
  end

  // ---------------------------------------------------------------- head-buffer RAM
  lsn_ram_1r1w_ecc #(
      .DEPTH (NGRP * REG_DEPTH),
      .DATA_W(HBE_W),
      .MB_ID (LSN_MB_ID_RHB),
      .NCP   (HBR_NCP)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      ({HBR_NCP{rd_en}}),
      .rd_addr    ({HBR_NCP{gnt_idx, rptr_q[gnt_idx]}}),
      .rvalid     (hbr_rvalid),
      .rdata      (hbr_rdata),
      .ce         (hbr_ce),
      .ue         (hbr_ue),
      .raddr      (hbr_raddr),
      .wr_en      (wv_w1),
      .wr_addr    (wrow_w1),
      .wdata      (wdata_w1),
      .inj_ecc    (winj_w1),
      .inj_done   (inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mbist_rdata)
  );

  // ---------------------------------------------------------------- ECC events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_ev_q <= 1'b0;
      ue_ev_q <= 1'b0;
    end else begin
      ce_ev_q <= hbr_rvalid & hbr_ce;
      ue_ev_q <= hbr_rvalid & hbr_ue;
    end
  end

  always @(posedge clk) begin
    if (hbr_rvalid) begin
      err_row_q <= hbr_raddr;
    end
  end

  // ---------------------------------------------------------------- outputs
  reg any_staged;
  integer i;

  always @(*) begin
    any_staged = 1'b0;
    for (i = 0; i < NGRP; i = i + 1) begin
      any_staged = any_staged | (scnt_q[i] != {SCNT_W{1'b0}});
    end
  end

  assign ret      = ret_q;
  assign ce_ev    = ce_ev_q;
  assign ue_ev    = ue_ev_q;
  assign err_addr = {{(40 - ROW_W - 1) {1'b0}}, 1'b1, err_row_q};  // 0x800 + row
  assign stg_idle = ~any_staged & ~(|hb_valid) & ~t1_valid_s1 & ~t2_valid_s2 & ~sw_valid & ~wr_en;

  // FIFO write readies and fill levels are guaranteed by the credits; they
  // are observed by the bound checker only.
  wire unused_ok = ^{hb_wr_ready, hb_count};

endmodule
