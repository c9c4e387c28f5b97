// ----------------------------------------------------------------------------
// lsn_pre_fill: PRE column-buffer fill counts, credits and read command.
//
// Function: counts the columns each slice holds in its column buffers (+1
//           per hand-off of an active slice with a free buffer, -1 per
//           consume) and keeps the one read pointer rp of all slices
//           (column n in buffer n mod NCB). consume advances rp and returns
//           one credit to every active slice in the next cycle. The
//           scheduler's unit (rd_en, rd_g, rd_row) and consume are
//           registered with rp as the read command of the column RAMs.
// Latency:  credit_ret and rc_* one cycle after consume / rd_en (flops).
// Handshakes: hand-off is a valid with NCB credits; a hand-off from an
//           inactive slice or with every buffer full is not counted. flush
//           drops the pending credits (the controllers reset theirs) and the
//           read command.
// ----------------------------------------------------------------------------
module lsn_pre_fill #(
    parameter integer C   = `LSN_NUM_SLICES,
    parameter integer GW  = $clog2(C) + 1,    // unit-group index width
    parameter integer NCB = 4                 // column buffers (credits) per slice
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clr,          // flush or pass start: empty
    input  wire                   flush,        // also drops pending credits
    // configuration of the pass
    input  wire [            1:0] clog2,        // CLUSTER_LOG2
    input  wire                   int8,         // INT8 mode
    input  wire [          C-1:0] active,       // slices active in this pass
    // hand-off from the slices
    input  wire [          C-1:0] hand_valid,
    output wire [          C-1:0] credit_ret,
    // unit of the scheduler (stage s0)
    input  wire                   rd_en,
    input  wire [         GW-1:0] rd_g,         // unit group of the unit
    input  wire                   rd_row,       // conv row of the unit
    input  wire                   consume,      // last read of the column
    // read command to the column RAMs (s1, from flops)
    output wire                   rc_valid,
    output wire [         GW-1:0] rc_g,
    output wire                   rc_row,
    output wire [$clog2(NCB)-1:0] rc_ptr,
    output wire                   rc_consume,
    // status
    output wire                   col_ready,    // every active slice holds the column
    output wire                   col_partial,  // some, not all, active slices hold it
    output wire                   empty         // no column held
);

  localparam integer SW = $clog2(C);  // slice index width
  localparam integer PW = $clog2(NCB);  // buffer pointer width
  localparam integer FW = $clog2(NCB + 1);  // fill count width: 0..NCB
  localparam [FW-1:0] FILL_FULL = NCB[FW-1:0];
  localparam [FW-1:0] FILL_ONE = {{(FW - 1) {1'b0}}, 1'b1};
  localparam [PW-1:0] PTR_ONE = {{(PW - 1) {1'b0}}, 1'b1};

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0) begin : g_bad_c
      $error("lsn_pre_fill: C must be 2, 4 or 8");
    end
    if (GW != SW + 1) begin : g_bad_gw
      $error("lsn_pre_fill: GW must be log2(C) + 1");
    end
    if (NCB != 4) begin : g_bad_ncb
      $error("lsn_pre_fill: NCB must be 4 (the controllers' credits)");
    end
  endgenerate

  reg     [FW*C-1:0] fill_q;  // slice s: bits FW*s+FW-1:FW*s, 0..NCB columns held
  reg     [FW*C-1:0] fill_d;
  reg     [  PW-1:0] rp_q;  // buffer of the column being read, all slices
  reg     [   C-1:0] credit_q;
  wire    [   C-1:0] wr;  // hand-offs counted (the column RAMs write them)
  reg     [   C-1:0] held;
  reg     [   C-1:0] rd_sel;  // slices read by the unit (bound checker)
  wire    [   C-1:0] wr_set1;  // set-1 RAMs of slice s written (bound checker)
  wire    [  SW-1:0] rd_q;  // slice group of the unit: g (INT16) or g >> 1 (INT8)

  integer            s1;
  integer            s2;
  integer            s3;

  // a hand-off needs a free buffer: fill NCB means the slice had no credit
  genvar gs;
  generate
    for (gs = 0; gs < C; gs = gs + 1) begin : g_wr
      assign wr[gs] = hand_valid[gs] & active[gs] & (fill_q[FW*gs+:FW] != FILL_FULL);
    end
  endgenerate

  assign wr_set1 = wr & {C{int8}};

  // fill count per slice: +1 on a hand-off, -1 when the column is consumed
  always @(*) begin
    for (s1 = 0; s1 < C; s1 = s1 + 1) begin
      fill_d[FW*s1+:FW] = fill_q[FW*s1+:FW];
      if (clr) begin
        fill_d[FW*s1+:FW] = {FW{1'b0}};
      end else if (wr[s1] && !(consume && active[s1])) begin
        fill_d[FW*s1+:FW] = fill_q[FW*s1+:FW] + FILL_ONE;
      end else if (!wr[s1] && consume && active[s1]) begin
        fill_d[FW*s1+:FW] = fill_q[FW*s1+:FW] - FILL_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q   <= {FW * C{1'b0}};
      rp_q     <= {PW{1'b0}};
      credit_q <= {C{1'b0}};
    end else begin
      fill_q   <= fill_d;
      rp_q     <= clr ? {PW{1'b0}} : (consume ? rp_q + PTR_ONE : rp_q);
      // the column RAMs take the column's last read address in the next
      // cycle, and a slice's next hand-off into the buffer comes at least 8
      // cycles after its credit; flush drops the credits (the controllers go
      // back to NCB credits on flush)
      credit_q <= flush ? {C{1'b0}} : (consume ? active : {C{1'b0}});
    end
  end

  // ------------------------------------------------------------ read command
  reg          rc_valid_q;
  reg          rc_consume_q;
  reg [GW-1:0] rc_g_q;
  reg          rc_row_q;
  reg [PW-1:0] rc_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid_q   <= 1'b0;
      rc_consume_q <= 1'b0;
    end else begin
      rc_valid_q   <= rd_en && !flush;
      rc_consume_q <= consume && !clr;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rc_g_q   <= rd_g;
      rc_row_q <= rd_row;
      rc_ptr_q <= rp_q;
    end
  end

  assign rc_valid   = rc_valid_q;
  assign rc_g       = rc_g_q;
  assign rc_row     = rc_row_q;
  assign rc_ptr     = rc_ptr_q;
  assign rc_consume = rc_consume_q;

  // ------------------------------------------------------------ status
  always @(*) begin
    for (s2 = 0; s2 < C; s2 = s2 + 1) begin
      held[s2] = (fill_q[FW*s2+:FW] != {FW{1'b0}});
    end
  end

  assign col_ready   = (|active) && ((held & active) == active);
  assign col_partial = (|(held & active)) && !col_ready;
  assign empty       = ~|held;
  assign credit_ret  = credit_q;

  // the slices of group rd_q: s >> CLUSTER_LOG2 == rd_q
  assign rd_q        = int8 ? rd_g[SW:1] : rd_g[SW-1:0];

  always @(*) begin
    for (s3 = 0; s3 < C; s3 = s3 + 1) begin
      rd_sel[s3] = rd_en && ((s3[SW-1:0] >> clog2) == rd_q);
    end
  end

  // the read selects and set-1 write flags are for the bound checker
  wire unused_chk = &{1'b0, rd_sel, wr_set1};

endmodule
