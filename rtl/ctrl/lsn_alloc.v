// ----------------------------------------------------------------------------
// lsn_alloc: pixel allocator. Routes the IDP pixel bus (up to 4 pixels of one
// column per cycle) into the lane FIFOs: pixel of channel c to lane c mod K,
// every column end (eoc, eos) to every lane, in order.
//
// Lane FIFO: four lsn_sync_fifo banks of FIFO_DEPTH/4 entries written
//       round-robin (write pointer wp, read pointer rp), so up to four
//       entries enter one lane per cycle. Entry layout PXE_* (lsn_defs.vh).
// Column end: the lane's last pixel of the bundle carries eoc/eos, or a
//       marker entry (is_pix = 0) when the lane has no pixel in the bundle.
// Handshake: px valid/ready through a skid buffer (px_ready from a flop); the
//       bundle is written when every bank of every lane can take an entry.
//       Slice s sees the head of lane s mod K; lane j pops on sl_pop[j].
// Latency: px handshake in cycle n -> entry on sl_valid from cycle n+2.
// flush: empties the skid buffer and every lane.
// ----------------------------------------------------------------------------
module lsn_alloc #(
    parameter integer LCW        = 409,                     // LC_W of lsn_defs.vh
    parameter integer C          = `LSN_NUM_SLICES,
    parameter integer FIFO_DEPTH = 32,                      // entries per lane
    parameter integer EW         = 42,                      // PXE_W of lsn_defs.vh
    parameter integer C_W        = (C > 1) ? $clog2(C) : 1
) (
    input  wire            clk,
    input  wire            rst_n,
    // sequencer
    input  wire            flush,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ LCW-1:0] layer_cfg,  // only CLUSTER_LOG2 is used
    // verilator lint_on UNUSEDSIGNAL
    // pixel bus from idp
    input  wire            px_valid,
    output wire            px_ready,
    input  wire [     3:0] px_pix,     // slot k holds a pixel
    input  wire [4*16-1:0] px_value,
    input  wire [4*10-1:0] px_chan,
    input  wire [ 4*3-1:0] px_row,
    input  wire [     9:0] px_col,
    input  wire            px_eoc,
    input  wire            px_eos,
    // lane heads to the slices
    output wire [   C-1:0] sl_valid,
    input  wire [   C-1:0] sl_pop,     // lane j pops on sl_pop[j] (lead slice)
    output wire [C*EW-1:0] sl_entry,
    // status
    output wire            alloc_idle
);

  `include "lsn_defs.vh"

  localparam integer NSLOT = LSN_IDP_SLOTS;  // pixels per bundle
  localparam integer NBANK = 4;  // banks per lane (= NSLOT)
  localparam integer BANK_DEPTH = FIFO_DEPTH / NBANK;
  localparam integer BUS_W = NSLOT * (1 + 16 + 10 + 3) + 10 + 2;
  localparam integer CNT_W = $clog2(BANK_DEPTH) + 1;

  generate
    if (LCW != LC_W) begin : g_bad_cfg_w
      $error("lsn_alloc: LCW differs from LC_W");
    end
    if (C != LSN_C) begin : g_bad_c
      $error("lsn_alloc: C differs from the configuration");
    end
    if (FIFO_DEPTH < 16 || (FIFO_DEPTH % NBANK) != 0) begin : g_bad_depth
      $error("lsn_alloc: FIFO_DEPTH must be a multiple of 4 and at least 16");
    end
    if (NSLOT != NBANK || EW != PXE_W || C < 2) begin : g_bad_slots
      $error("lsn_alloc: pixel-bus slots, entry width or C out of range");
    end
  endgenerate

  wire [LC_CLOG2_W-1:0] cfg_clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  reg  [           2:0] lane_mask;  // K - 1

  always @(*) begin
    case (cfg_clog2)
      2'd0:    lane_mask = 3'd0;
      2'd1:    lane_mask = 3'd1;
      2'd2:    lane_mask = 3'd3;
      default: lane_mask = 3'd7;
    endcase
  end

  // ------------------------------------------------------------ A1: skid buffer
  wire [BUS_W-1:0] bus_in;
  wire [BUS_W-1:0] bus_s1;
  wire             bus_valid_s1;
  wire             bus_fire_s1;  // the bundle is written into the lanes

  assign bus_in = {px_eos, px_eoc, px_col, px_row, px_chan, px_value, px_pix};

  lsn_skid_buf #(
      .WIDTH(BUS_W)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .in_valid (px_valid),
      .in_ready (px_ready),
      .in_data  (bus_in),
      .out_valid(bus_valid_s1),
      .out_ready(bus_fire_s1),
      .out_data (bus_s1)
  );

  wire [        NSLOT-1:0] pix_s1 = bus_s1[0+:NSLOT];
  wire [     NSLOT*16-1:0] value_s1 = bus_s1[NSLOT+:NSLOT*16];
  wire [     NSLOT*10-1:0] chan_s1 = bus_s1[NSLOT*17+:NSLOT*10];
  wire [      NSLOT*3-1:0] row_s1 = bus_s1[NSLOT*27+:NSLOT*3];
  wire [              9:0] col_s1 = bus_s1[NSLOT*30+:10];
  wire                     eoc_s1 = bus_s1[NSLOT*30+10];
  wire                     eos_s1 = bus_s1[NSLOT*30+11];

  // ------------------------------------------------------------ A2: lane write
  wire [      C*NBANK-1:0] bank_wr_ready;
  wire [      C*NBANK-1:0] bank_wr_valid;
  wire [C*NBANK*PXE_W-1:0] bank_wr_data;
  wire [      C*NBANK-1:0] bank_rd_valid;
  wire [      C*NBANK-1:0] bank_rd_ready;
  wire [C*NBANK*PXE_W-1:0] bank_rd_data;
  // verilator lint_off UNUSEDSIGNAL
  wire [C*NBANK*CNT_W-1:0] bank_count;  // fill levels: not needed, wr_ready suffices
  // verilator lint_on UNUSEDSIGNAL
  wire [            C-1:0] lane_valid;
  wire [      C*PXE_W-1:0] lane_head;
  wire [            C-1:0] lane_empty;

  // every bank has room for one entry: the worst case (4 in one lane) fits
  assign bus_fire_s1 = bus_valid_s1 & (&bank_wr_ready);

  genvar j;
  genvar b;
  generate
    for (j = 0; j < C; j = j + 1) begin : g_lane
      reg     [      NSLOT-1:0] match;  // slot k is a pixel of this lane
      reg     [      NSLOT-1:0] later;  // a matching slot follows slot k
      reg     [    NSLOT*2-1:0] rank;  // entry number of slot k
      reg     [            1:0] n_ent;  // entries of this lane in the bundle, modulo 4
      reg     [            1:0] bsel;  // bank of an entry
      reg     [NSLOT*PXE_W-1:0] ent;  // entry of slot k (or the marker in slot 0)
      reg     [      NSLOT-1:0] ent_v;
      reg     [      NBANK-1:0] bank_v;
      reg     [NBANK*PXE_W-1:0] bank_d;
      reg     [            1:0] wp_q;
      reg     [            1:0] rp_q;
      wire                      lane_on = ((j & 7) & ~lane_mask) == 0;  // j < K
      wire                      pop;
      integer                   k;
      integer                   n;

      // pixels of this lane, their order, and the end marker
      always @(*) begin
        for (k = 0; k < NSLOT; k = k + 1) begin
          match[k] = pix_s1[k] & lane_on & ((chan_s1[10*k+:3] & lane_mask) == (j & lane_mask));
        end
        later[NSLOT-1] = 1'b0;
        for (k = NSLOT - 2; k >= 0; k = k - 1) begin
          later[k] = later[k+1] | match[k+1];
        end
        n = 0;
        for (k = 0; k < NSLOT; k = k + 1) begin
          rank[2*k+:2] = n[1:0];
          n = n + {31'd0, match[k]};
        end
        for (k = 0; k < NSLOT; k = k + 1) begin
          ent[PXE_W*k+:PXE_W] = {
            1'b1,
            eoc_s1 & ~later[k],
            eos_s1 & ~later[k],
            col_s1,
            row_s1[3*k+:3],
            chan_s1[10*k+:10],
            value_s1[16*k+:16]
          };
          ent_v[k] = match[k];
        end
        // a column end with no pixel of this lane: one marker entry
        if (match == {NSLOT{1'b0}} && eoc_s1 && lane_on) begin
          ent[0+:PXE_W] = {1'b0, 1'b1, eos_s1, col_s1, 3'd0, 10'd0, 16'd0};
          ent_v[0] = 1'b1;
          rank[0+:2] = 2'd0;
          n = 1;
        end
        n_ent = n[1:0];
      end

      // entry with rank r goes to bank (wp + r) & 3
      always @(*) begin
        bank_v = {NBANK{1'b0}};
        bank_d = {NBANK * PXE_W{1'b0}};
        for (k = 0; k < NSLOT; k = k + 1) begin
          bsel = wp_q + rank[2*k+:2];
          if (ent_v[k]) begin
            bank_v[bsel] = 1'b1;
            bank_d[PXE_W*bsel+:PXE_W] = ent[PXE_W*k+:PXE_W];
          end
        end
      end

      assign pop = sl_pop[j] & lane_valid[j];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wp_q <= 2'd0;
          rp_q <= 2'd0;
        end else if (flush) begin
          wp_q <= 2'd0;
          rp_q <= 2'd0;
        end else begin
          if (bus_fire_s1) begin
            wp_q <= wp_q + n_ent;
          end
          if (pop) begin
            rp_q <= rp_q + 1'b1;
          end
        end
      end

      for (b = 0; b < NBANK; b = b + 1) begin : g_bank
        localparam integer IDX = j * NBANK + b;

        assign bank_wr_valid[IDX] = bus_fire_s1 & bank_v[b];
        assign bank_wr_data[PXE_W*IDX+:PXE_W] = bank_d[PXE_W*b+:PXE_W];
        assign bank_rd_ready[IDX] = pop & (rp_q == b);

        lsn_sync_fifo #(
            .WIDTH(PXE_W),
            .DEPTH(BANK_DEPTH)
        ) u_bank (
            .clk     (clk),
            .rst_n   (rst_n),
            .clr     (flush),
            .wr_valid(bank_wr_valid[IDX]),
            .wr_ready(bank_wr_ready[IDX]),
            .wr_data (bank_wr_data[PXE_W*IDX+:PXE_W]),
            .rd_valid(bank_rd_valid[IDX]),
            .rd_ready(bank_rd_ready[IDX]),
            .rd_data (bank_rd_data[PXE_W*IDX+:PXE_W]),
            .count   (bank_count[CNT_W*IDX+:CNT_W])
        );
      end

      wire [      NBANK-1:0] head_v = bank_rd_valid[j*NBANK+:NBANK];
      wire [NBANK*PXE_W-1:0] head_d = bank_rd_data[j*NBANK*PXE_W+:NBANK*PXE_W];

      assign lane_valid[j] = head_v[rp_q];
      assign lane_head[PXE_W*j+:PXE_W] = head_d[PXE_W*rp_q+:PXE_W];
      assign lane_empty[j] = ~(|bank_rd_valid[j*NBANK+:NBANK]);
    end
  endgenerate

  // ------------------------------------------------------------ slice heads
  genvar s;
  generate
    for (s = 0; s < C; s = s + 1) begin : g_slice
      localparam [C_W-1:0] SIDX = s;
      wire [C_W-1:0] lane = SIDX & lane_mask[C_W-1:0];

      assign sl_valid[s] = lane_valid[lane];
      assign sl_entry[PXE_W*s+:PXE_W] = lane_head[PXE_W*lane+:PXE_W];
    end
  endgenerate

  assign alloc_idle = ~bus_valid_s1 & (&lane_empty);

endmodule
