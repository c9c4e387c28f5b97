// ----------------------------------------------------------------------------
// lsn_pre_pool: PRE 2x2 max-pool state in RAMs and chunk output.
//
// Function: the pool state P[g] (16 pixels per unit group) holds the running
//           maximum of the current pooling window; it is stored in two RAMs
//           (half h: pixels 8h..8h+7, SEC-DED codeword of 128 bits, 137 raw
//           bits) at word g. A unit with first takes its own values, others
//           the lane-wise signed maximum with P[g]. A unit with last writes
//           the result as a chunk (16 pixels, count, row end, pass end)
//           instead of into P[g]. Without POOL every unit has first and last.
// Pipeline: rd_* (the unit two stages before the pool stage) issues the
//           read of word g; the next stage decodes both halves and picks the
//           state written in the last two cycles instead when its g matches
//           (forwarding), registered; in_* (pool stage): max and write.
// Latency:  chunk_valid in the cycle of in_valid. ce_ev / ue_ev (registered)
//           one cycle after the decode, only for a decoded word that is used.
// Handshakes: none; the RAMs never see a read and a write of one word in a
//           cycle (the read is dropped and the value forwarded).
// Test:     MBIST ID LSN_MB_ID_PRE + 10, mbist_addr[5] half, [4:0] word.
// ----------------------------------------------------------------------------
module lsn_pre_pool #(
    parameter integer QW    = 3,   // unit-group index width
    parameter integer DEPTH = 32,  // RAM words (2^QW used)
    parameter integer EA_W  = 10   // event address width
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,             // flush: drop the reads in flight
    // read of the unit two stages before the pool stage
    input  wire             rd_valid,
    input  wire [   QW-1:0] rd_q,
    input  wire             rd_first,
    // rescaled unit (pool stage)
    input  wire             in_valid,
    input  wire [16*16-1:0] in_val,
    input  wire [   QW-1:0] in_q,
    input  wire             in_first,
    input  wire             in_last,
    input  wire [      4:0] in_cnt,
    input  wire             in_row_end,
    input  wire             in_pass_end,
    // chunk to the chunk FIFO (space reserved by the scheduler)
    output wire             chunk_valid,
    output wire [16*16-1:0] chunk_val,
    output wire [      4:0] chunk_cnt,
    output wire             chunk_row_end,
    output wire             chunk_pass_end,
    // SEC-DED events of the state read (from flops)
    output wire             ce_ev,
    output wire [ EA_W-1:0] ce_addr,
    output wire             ue_ev,
    output wire [ EA_W-1:0] ue_addr,
    // error injection (LSN_INJ_PRE)
    input  wire [      1:0] inj_ecc,
    output wire             inj_done,        // a state write used inj_ecc
    // test
    input  wire             scan_en,
    input  wire             mbist_en,
    input  wire [      7:0] mbist_id,
    input  wire [     15:0] mbist_addr,
    input  wire             mbist_we,
    input  wire [    143:0] mbist_wdata,
    output wire [    143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer NV = 16;
  localparam integer PIX_W = 16;
  localparam integer ST_W = NV * PIX_W;  // one group's state (256 bits)
  localparam integer DW = ST_W / 2;  // one half (128 bits)
  localparam integer CW = 137;  // SEC-DED codeword of DW bits
  localparam integer AW = $clog2(DEPTH);
  localparam integer POOL_ID = LSN_MB_ID_PRE + 10;

  generate
    if (QW < 1 || (1 << QW) > DEPTH || DEPTH > 32) begin : g_bad_depth
      $error("lsn_pre_pool: DEPTH must hold 2^QW words, at most 32");
    end
    if (EA_W < 9) begin : g_bad_ea
      $error("lsn_pre_pool: EA_W must be at least 9");
    end
  endgenerate

  // ------------------------------------------------------------ write (pool stage)
  reg [ST_W-1:0] held;
  reg [ST_W-1:0] win;
  wire wr_en = in_valid && !in_last;
  integer i;

  // ------------------------------------------------------------ read (two stages before)
  // no read of the word written in the same cycle: that state is forwarded
  wire rd_need = rd_valid && !rd_first;
  wire rd_en = rd_need && !(wr_en && (in_q == rd_q));

  // ------------------------------------------------------------ RAMs
  wire [    CW-1:0] inj_mask = inj_ecc[1] ? {{(CW - 2) {1'b0}}, 2'b11} :
      inj_ecc[0] ? {{(CW - 1) {1'b0}}, 1'b1} : {CW{1'b0}};
  wire [2*CW-1:0] ram_rdata;
  wire [2*144-1:0] mb_rdata_h;

  genvar gh;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
      localparam [0:0] HSEL = gh;
      wire [CW-1:0] code;

      lsn_secded_enc #(
          .DATA_W(DW)
      ) u_enc (
          .data(win[gh*DW+:DW]),
          .code(code)
      );

      lsn_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(CW),
          .MB_ID(POOL_ID)
      ) u_ram (
          .clk        (clk),
          .rd_en      (rd_en),
          .rd_addr    ({{(AW - QW) {1'b0}}, rd_q}),
          .rd_data    (ram_rdata[gh*CW+:CW]),
          .wr_en      (wr_en),
          .wr_addr    ({{(AW - QW) {1'b0}}, in_q}),
          .wr_data    (code ^ inj_mask),
          .scan_en    (scan_en),
          .mbist_en   (mbist_en && (mbist_addr[5] == HSEL)),
          .mbist_id   (mbist_id),
          .mbist_addr (mbist_addr),
          .mbist_we   (mbist_we),
          .mbist_wdata(mbist_wdata),
          .mbist_rdata(mb_rdata_h[gh*144+:144])
      );
    end
  endgenerate

  assign mbist_rdata = mb_rdata_h[143:0] | mb_rdata_h[287:144];
  assign inj_done    = wr_en && (|inj_ecc) && !scan_en;

  // ------------------------------------------------------------ decode stage
  reg            v_q;  // a unit in the decode stage needs the state
  reg            rd_q_issued;  // its read was issued
  reg [  QW-1:0] g_q;
  // the states written in the last two cycles (forwarding)
  reg            h1_v_q;
  reg [  QW-1:0] h1_g_q;
  reg [ST_W-1:0] h1_val_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q         <= 1'b0;
      rd_q_issued <= 1'b0;
      h1_v_q      <= 1'b0;
    end else begin
      v_q         <= rd_need && !clr;
      rd_q_issued <= rd_en;
      h1_v_q      <= wr_en && !clr;
    end
  end

  always @(posedge clk) begin
    if (rd_need) begin
      g_q <= rd_q;
    end
    if (wr_en) begin
      h1_g_q   <= in_q;
      h1_val_q <= win;
    end
  end

  wire [2*DW-1:0] dec_data;
  wire [     1:0] dec_ce;
  wire [     1:0] dec_ue;

  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_dec
      wire [8:0] unused_syndrome;  // the events use ce and ue only

      lsn_secded_dec #(
          .DATA_W(DW)
      ) u_dec (
          .code    (ram_rdata[gh*CW+:CW]),
          .data    (dec_data[gh*DW+:DW]),
          .syndrome(unused_syndrome),
          .ce      (dec_ce[gh]),
          .ue      (dec_ue[gh])
      );
    end
  endgenerate

  // the state written in this cycle (by the unit in the pool stage) or in
  // the previous one is newer than the word read
  wire            hit_now = wr_en && (in_q == g_q);
  wire            hit_prev = h1_v_q && (h1_g_q == g_q);
  wire            used = v_q && !hit_now && !hit_prev;
  reg  [ST_W-1:0] st_q;

  always @(posedge clk) begin
    if (v_q) begin
      st_q <= hit_now ? win : (hit_prev ? h1_val_q : dec_data);
    end
  end

  // events of a used word (its read was issued: no hit means no write of
  // the word in its read cycle)
  reg             ce_q;
  reg             ue_q;
  reg  [EA_W-1:0] ce_addr_q;
  reg  [EA_W-1:0] ue_addr_q;
  wire            ev_ok = used && rd_q_issued && !clr;
  // address: bit 8 set, bits 7:5 = 2 + half, bits 4:0 = the group
  wire [EA_W-1:0] addr_h0 = {{(EA_W - 9) {1'b0}}, 4'b1010, {(5 - QW) {1'b0}}, g_q};
  wire [EA_W-1:0] addr_h1 = {{(EA_W - 9) {1'b0}}, 4'b1011, {(5 - QW) {1'b0}}, g_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ce_q <= ev_ok && (|dec_ce);
      ue_q <= ev_ok && (|dec_ue);
    end
  end

  always @(posedge clk) begin
    if (ev_ok && (|dec_ce)) ce_addr_q <= dec_ce[0] ? addr_h0 : addr_h1;
    if (ev_ok && (|dec_ue)) ue_addr_q <= dec_ue[0] ? addr_h0 : addr_h1;
  end

  assign ce_ev   = ce_q;
  assign ce_addr = ce_addr_q;
  assign ue_ev   = ue_q;
  assign ue_addr = ue_addr_q;

  // ------------------------------------------------------------ pool stage
  // running maximum of the window; the state is datapath: a window always
  // starts with first, which writes P[g] before any unit reads it
  always @(*) begin
    held = st_q;
    for (i = 0; i < NV; i = i + 1) begin
      if (in_first || ($signed(in_val[i*PIX_W+:PIX_W]) > $signed(held[i*PIX_W+:PIX_W]))) begin
        win[i*PIX_W+:PIX_W] = in_val[i*PIX_W+:PIX_W];
      end else begin
        win[i*PIX_W+:PIX_W] = held[i*PIX_W+:PIX_W];
      end
    end
  end

  assign chunk_valid    = in_valid && in_last;
  assign chunk_val      = win;
  assign chunk_cnt      = in_cnt;
  assign chunk_row_end  = in_row_end;
  assign chunk_pass_end = in_pass_end;

endmodule
