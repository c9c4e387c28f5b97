// ----------------------------------------------------------------------------
// lsn_kbank: kernel bank of one MAC block, DEPTH x 16-bit words with SEC-DED
// in two halves of DEPTH/2 words (two lsn_ram_1p_ecc), so that a pass reads
// one half while the loader writes the other (next-pass kernel prefetch).
//
// Function: an access goes to half (half | addr MSB), word addr[AW-2:0]; a
//           bank used whole (rd_half = wr_half = 0) is one RAM of DEPTH
//           words. A read of one half and a write of the other in one cycle
//           both happen; a read and a write of the same half in one cycle
//           are illegal (the write wins, the checker flags it).
// Latency:  read in cycle n: rd_valid, rd_data (corrected), ce_ev, ue_ev and
//           err_addr ({half, word}) in cycle n+2 (SRAM access, then
//           registered decode), from the half that was read; rd_nz with
//           them (the read's codeword has a set bit: low only for a zero
//           word), from flops, ahead of the decode.
// Injection: inj_ecc corrupts every write while non-zero; inj_done is high
//           in that write cycle (common-cell rule).
// MBIST:    MB_ID = LSN_MB_ID_KB + global block index (set by the slice);
//           both halves answer to it, the MBIST address MSB selects the half.
// ----------------------------------------------------------------------------
module lsn_kbank #(
    parameter integer DEPTH = `LSN_KB_WORDS,
    parameter integer MB_ID = 128  // LSN_MB_ID_KB + block index
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // read port (compute)
    input  wire                     rd_en,
    input  wire                     rd_half,      // half read by the pass; 0: address MSB
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire                     rd_valid,
    output wire [             15:0] rd_data,
    output wire                     rd_nz,        // codeword not all-zero (0: zero word)
    // write port (kernel load)
    input  wire                     wr_en,
    input  wire                     wr_half,      // half written; 0: address MSB
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [             15:0] wr_data,
    // ECC events, valid with rd_valid
    output wire                     ce_ev,
    output wire                     ue_ev,
    output wire [$clog2(DEPTH)-1:0] err_addr,
    // error injection
    input  wire [              1:0] inj_ecc,
    output wire                     inj_done,
    // test
    input  wire                     scan_en,
    input  wire                     mbist_en,
    input  wire [              7:0] mbist_id,
    input  wire [             15:0] mbist_addr,
    input  wire                     mbist_we,
    input  wire [            143:0] mbist_wdata,
    output wire [            143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer AW = $clog2(DEPTH);
  localparam integer HAW = AW - 1;  // word address within a half
  localparam integer HDEPTH = DEPTH / 2;
  localparam integer WORD_W = 16;

  generate
    if (DEPTH < 4 || DEPTH > (1 << LSN_MB_AW) || DEPTH != (1 << AW)) begin : g_bad_depth
      $error("lsn_kbank: DEPTH must be a power of two from 4 to 2^LSN_MB_AW");
    end
    if (MB_ID < 0 || MB_ID >= (1 << LSN_MB_ID_W)) begin : g_bad_id
      $error("lsn_kbank: MB_ID out of range");
    end
  endgenerate

  // ---------------------------------------------------------------- half select
  wire           rd_h;  // half of the read
  wire           wr_h;  // half of the write
  wire [HAW-1:0] rd_word;
  wire [HAW-1:0] wr_word;

  assign rd_h    = rd_half | rd_addr[AW-1];
  assign wr_h    = wr_half | wr_addr[AW-1];
  assign rd_word = rd_addr[HAW-1:0];
  assign wr_word = wr_addr[HAW-1:0];

  // ---------------------------------------------------------------- MBIST select
  // While MBIST selects the bank, both halves ignore the functional port, as
  // the single RAM did; only the addressed half makes the raw access.
  localparam [LSN_MB_ID_W-1:0] MY_ID = MB_ID[LSN_MB_ID_W-1:0];
  wire                mb_bank = mbist_en & (mbist_id == MY_ID);

  // ---------------------------------------------------------------- halves
  wire [         1:0] h_rvalid;
  wire [         1:0] h_rnz;
  wire [2*WORD_W-1:0] h_rdata;
  wire [         1:0] h_ce;
  wire [         1:0] h_ue;
  wire [   2*HAW-1:0] h_raddr;
  wire [         1:0] h_inj_done;
  wire [   2*144-1:0] h_mb_rdata;

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      localparam [0:0] HIDX = h;
      wire           rd_sel = rd_en & (rd_h == HIDX);
      wire           wr_sel = wr_en & (wr_h == HIDX);
      wire [HAW-1:0] addr = wr_sel ? wr_word : rd_word;
      wire           mb_en = mbist_en & (mbist_addr[AW-1] == HIDX);

      lsn_ram_1p_ecc #(
          .DEPTH (HDEPTH),
          .DATA_W(WORD_W),
          .MB_ID (MB_ID)
      ) u_ram (
          .clk        (clk),
          .rst_n      (rst_n),
          .en         ((rd_sel | wr_sel) & ~mb_bank),
          .we         (wr_sel),
          .addr       (addr),
          .wdata      (wr_data),
          .rvalid     (h_rvalid[h]),
          .rdata      (h_rdata[WORD_W*h+:WORD_W]),
          .ce         (h_ce[h]),
          .ue         (h_ue[h]),
          .raddr      (h_raddr[HAW*h+:HAW]),
          .rcode_nz   (h_rnz[h]),
          .inj_ecc    (inj_ecc),
          .inj_done   (h_inj_done[h]),
          .scan_en    (scan_en),
          .mbist_en   (mb_en),
          .mbist_id   (mbist_id),
          .mbist_addr (mbist_addr),
          .mbist_we   (mbist_we),
          .mbist_wdata(mbist_wdata),
          .mbist_rdata(h_mb_rdata[144*h+:144])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- read result
  // One half holds the read in its decode stage; its read-valid flop selects
  // the word, so the select settles before the decoder's output.
  assign rd_valid = |h_rvalid;
  assign rd_data  = h_rvalid[1] ? h_rdata[WORD_W+:WORD_W] : h_rdata[0+:WORD_W];
  assign rd_nz    = h_rvalid[1] ? h_rnz[1] : h_rnz[0];
  assign ce_ev    = |h_ce;
  assign ue_ev    = |h_ue;
  assign err_addr = h_rvalid[1] ? {1'b1, h_raddr[HAW+:HAW]} : {1'b0, h_raddr[0+:HAW]};
  assign inj_done = |h_inj_done;
  // a half's MBIST read data is zero unless that half was read
  assign mbist_rdata = h_mb_rdata[0+:144] | h_mb_rdata[144+:144];

endmodule
