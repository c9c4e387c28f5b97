// ----------------------------------------------------------------------------
// lsn_pre_biasrf: PRE bias file, two bias banks of M entries of int32 with
// parity, in 16 RAMs.
//
// Function: entry e of bias bank k is RAM e mod 16 (lsn_ram_1r1w, 33 bits)
//           at word {k, e >> 4} as {parity, value} (even parity). The loader
//           writes up to four entries of bank bias_bank per beat (bias_base
//           + j for bias_be[j], dropped when the index is M or more); the
//           four are in four RAMs. While inj_par is high every entry written
//           gets the inverted parity bit, and inj_par_done pulses in that
//           write cycle. A read request (req_*, issued with the unit in s0)
//           is delayed LEAD-2 cycles, reads word {req_bank, g} of all 16
//           RAMs, and the 16 words are registered; the parity of the entries
//           enabled by the unit's count is checked on the registered words.
// Latency:  rd_data LEAD cycles after req_valid; par_ev one cycle after
//           rd_data (registered), par_addr = lowest failing entry.
// Hazard:   no write and read of one word in the same cycle (the loader
//           writes a pass's biases before its first hand-off, or the bank
//           that the running pass does not read).
// Test:     MBIST ID LSN_MB_ID_PRE + 9, mbist_addr[10:7] bank, [6:0] word.
// ----------------------------------------------------------------------------
module lsn_pre_biasrf #(
    parameter integer M     = 256,  // entries per bias bank
    parameter integer GW    = 4,    // map-group index width, M = 16 * 2^GW
    parameter integer DEPTH = 128,  // words per RAM (2*M/16 used)
    parameter integer LEAD  = 4     // cycles from req_valid to rd_data (>= 3)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,           // drop the reads in flight
    // write port (lsn_kmem_loader)
    input  wire             bias_valid,
    input  wire [      7:0] bias_base,     // entry of bias_data word 0
    input  wire             bias_bank,     // bias bank written
    input  wire [      3:0] bias_be,
    input  wire [    127:0] bias_data,
    input  wire             inj_par,
    output wire             inj_par_done,
    // read request with the unit (stage s0)
    input  wire             req_valid,
    input  wire [   GW-1:0] req_grp,       // entries 16*req_grp ..
    input  wire [      4:0] req_cnt,       // valid maps of the unit, 1..16
    input  wire             req_bank,      // bias bank of the running pass
    // biases of the unit, LEAD cycles later
    output wire [16*32-1:0] rd_data,
    // parity errors
    output wire             par_ev,
    output wire [     39:0] par_addr,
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

  localparam integer NV = 16;  // entries per read, banks
  localparam integer VAL_W = 32;
  localparam integer WW = VAL_W + 1;  // bank word: {parity, value}
  localparam integer NW = 4;  // entries per write beat
  localparam integer IDX_W = 9;  // bias_base + j without overflow
  localparam integer EW = GW + 4;  // entry index width
  localparam integer AW = $clog2(DEPTH);
  localparam integer WA_W = GW + 1;  // used word address {bank, group}
  localparam integer ND = LEAD - 2;  // delay stages before the read
  localparam integer RQ_W = GW + 6;  // delayed request: {bank, cnt, grp}
  localparam integer M_I = M;
  localparam [IDX_W-1:0] IDX_LIMIT = M_I[IDX_W-1:0];

  generate
    if (M != NV * (1 << GW)) begin : g_bad_m
      $error("lsn_pre_biasrf: M must be 16 * 2^GW");
    end
    if (M > 256) begin : g_bad_max
      $error("lsn_pre_biasrf: M above 256 does not fit bias_base");
    end
    if (DEPTH < 4 * M / NV || DEPTH > 128 || (DEPTH & (DEPTH - 1)) != 0 || AW <= WA_W)
    begin : g_bad_d
      $error("lsn_pre_biasrf: DEPTH must be a power of two above 2*M/16, at most 128");
    end
    if (LEAD < 3) begin : g_bad_lead
      $error("lsn_pre_biasrf: LEAD must be at least 3");
    end
  endgenerate

  // ------------------------------------------------------------ write
  reg     [NW*IDX_W-1:0] wr_idx;
  reg     [      NW-1:0] wr_ok;
  reg     [   NW*WW-1:0] wr_word;
  integer                j1;

  always @(*) begin
    for (j1 = 0; j1 < NW; j1 = j1 + 1) begin
      wr_idx[j1*IDX_W+:IDX_W] = {1'b0, bias_base} + j1[IDX_W-1:0];
      wr_ok[j1] = bias_valid && bias_be[j1] && (wr_idx[j1*IDX_W+:IDX_W] < IDX_LIMIT);
      wr_word[j1*WW+:WW] = {(^bias_data[j1*VAL_W+:VAL_W]) ^ inj_par, bias_data[j1*VAL_W+:VAL_W]};
    end
  end

  assign inj_par_done = bias_valid && inj_par && (|bias_be);

  // ------------------------------------------------------------ read request delay
  reg  [     ND-1:0] dv_q;
  reg  [ND*RQ_W-1:0] drq_q;
  wire               rd_en = dv_q[ND-1];
  wire [     GW-1:0] rd_grp = drq_q[(ND-1)*RQ_W+:GW];
  wire [        4:0] rd_cnt = drq_q[(ND-1)*RQ_W+GW+:5];
  wire               rd_bank = drq_q[(ND-1)*RQ_W+GW+5];

  genvar gd;
  generate
    for (gd = 0; gd < ND; gd = gd + 1) begin : g_dly
      wire            in_v;
      wire [RQ_W-1:0] in_rq;

      if (gd == 0) begin : g_first
        assign in_v  = req_valid;
        assign in_rq = {req_bank, req_cnt, req_grp};
      end else begin : g_next
        assign in_v  = dv_q[gd-1];
        assign in_rq = drq_q[(gd-1)*RQ_W+:RQ_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dv_q[gd] <= 1'b0;
        end else begin
          dv_q[gd] <= in_v && !clr;
        end
      end

      always @(posedge clk) begin
        if (in_v) begin
          drq_q[gd*RQ_W+:RQ_W] <= in_rq;
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------ banks
  wire [ NV*WW-1:0] bank_rd;
  wire [NV*144-1:0] bank_mb;

  genvar gb;
  generate
    for (gb = 0; gb < NV; gb = gb + 1) begin : g_bank
      localparam [3:0] BIDX = gb;
      reg                b_wr;
      reg     [  WW-1:0] b_data;
      reg     [WA_W-1:0] b_word;
      integer            j2;

      // entry j of the beat goes to bank (bias_base + j) mod 16: at most one
      always @(*) begin
        b_wr   = 1'b0;
        b_data = {WW{1'b0}};
        b_word = {WA_W{1'b0}};
        for (j2 = 0; j2 < NW; j2 = j2 + 1) begin
          if (wr_ok[j2] && (wr_idx[j2*IDX_W+:4] == BIDX)) begin
            b_wr   = 1'b1;
            b_data = wr_word[j2*WW+:WW];
            b_word = {bias_bank, wr_idx[j2*IDX_W+4+:GW]};
          end
        end
      end

      lsn_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WW),
          .MB_ID(LSN_MB_ID_PRE + 9)
      ) u_ram (
          .clk        (clk),
          .rd_en      (rd_en),
          .rd_addr    ({{(AW - WA_W) {1'b0}}, rd_bank, rd_grp}),
          .rd_data    (bank_rd[gb*WW+:WW]),
          .wr_en      (b_wr),
          .wr_addr    ({{(AW - WA_W) {1'b0}}, b_word}),
          .wr_data    (b_data),
          .scan_en    (scan_en),
          .mbist_en   (mbist_en && (mbist_addr[10:7] == BIDX)),
          .mbist_id   (mbist_id),
          .mbist_addr (mbist_addr),
          .mbist_we   (mbist_we),
          .mbist_wdata(mbist_wdata),
          .mbist_rdata(bank_mb[gb*144+:144])
      );
    end
  endgenerate

  reg     [143:0] mb_or;
  integer         b3;

  always @(*) begin
    mb_or = 144'd0;
    for (b3 = 0; b3 < NV; b3 = b3 + 1) begin
      mb_or = mb_or | bank_mb[b3*144+:144];
    end
  end

  assign mbist_rdata = mb_or;

  // ------------------------------------------------------------ read register
  reg                 rd_s1_q;  // the banks show the words read last cycle
  reg     [   GW-1:0] grp_s1_q;
  reg     [      4:0] cnt_s1_q;
  reg                 rd_valid_q;
  reg     [NV*WW-1:0] rd_word_q;
  reg     [   NV-1:0] rd_mask_q;
  reg     [   GW-1:0] rd_grp_q;
  integer             i3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1_q    <= 1'b0;
      rd_valid_q <= 1'b0;
    end else begin
      rd_s1_q    <= rd_en && !clr;
      rd_valid_q <= rd_s1_q && !clr;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      grp_s1_q <= rd_grp;
      cnt_s1_q <= rd_cnt;
    end
    if (rd_s1_q) begin
      rd_word_q <= bank_rd;
      rd_grp_q  <= grp_s1_q;
      for (i3 = 0; i3 < NV; i3 = i3 + 1) begin
        rd_mask_q[i3] <= (i3 < cnt_s1_q);
      end
    end
  end

  // ------------------------------------------------------------ parity check
  reg     [      NV-1:0] par_bad;
  reg     [         3:0] bad_idx;
  reg     [NV*VAL_W-1:0] rd_val;
  integer                i4;
  integer                e5;

  always @(*) begin
    for (i4 = 0; i4 < NV; i4 = i4 + 1) begin
      par_bad[i4] = rd_mask_q[i4] && (^rd_word_q[i4*WW+:WW]);
      rd_val[i4*VAL_W+:VAL_W] = rd_word_q[i4*WW+:VAL_W];
    end
  end

  // lowest failing entry of the read
  always @(*) begin
    bad_idx = 4'd0;
    for (e5 = NV - 1; e5 >= 0; e5 = e5 - 1) begin
      if (par_bad[e5]) begin
        bad_idx = e5[3:0];
      end
    end
  end

  reg          par_ev_q;
  reg [EW-1:0] par_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_ev_q  <= 1'b0;
      par_idx_q <= {EW{1'b0}};
    end else begin
      par_ev_q <= rd_valid_q && (|par_bad) && !clr;
      if (rd_valid_q && (|par_bad)) begin
        par_idx_q <= {rd_grp_q, bad_idx};
      end
    end
  end

  assign rd_data  = rd_val;
  assign par_ev   = par_ev_q;
  assign par_addr = {{(40 - EW) {1'b0}}, par_idx_q};

endmodule
