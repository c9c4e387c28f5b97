// ----------------------------------------------------------------------------
// lsn_ram_1p_ecc: one-port RAM with SEC-DED, error injection, scan, MBIST.
//
// Function: lsn_secded_enc on the write data, lsn_ram_1p of DATA_W + CHK_W
//           bits, lsn_secded_dec on the RAM's codeword, a result register.
// Latency:  read in cycle n (en & ~we); the RAM drives the codeword in cycle
//           n+1 (SRAM stage, decoded there); the _s2 registers hold the
//           corrected word, ce, ue, raddr and rcode_nz (a set bit in the
//           codeword) in cycle n+2, where rvalid is high: every output is a
//           flop. One read per cycle; ce and ue are low while rvalid is low.
// Inject:   a functional write with inj_ecc != 0 stores the codeword with
//           bit 0 inverted (inj_ecc = 01) or bits 0 and 1 inverted
//           (inj_ecc[1] set); inj_done is high in that cycle.
// Test:     scan_en suppresses accesses; MBIST (mbist_id == MB_ID) reaches
//           the raw codeword and raises no rvalid.
// ----------------------------------------------------------------------------
module lsn_ram_1p_ecc #(
    parameter integer DEPTH  = 4096,
    parameter integer DATA_W = 16,
    parameter integer MB_ID  = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // functional port
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [       DATA_W-1:0] wdata,
    // read result, two cycles after the read
    output wire                     rvalid,
    output wire [       DATA_W-1:0] rdata,
    output wire                     ce,
    output wire                     ue,
    output wire [$clog2(DEPTH)-1:0] raddr,
    output wire                     rcode_nz,     // codeword not all-zero, from a flop
    // error injection
    input  wire [              1:0] inj_ecc,
    output wire                     inj_done,
    // test
    input  wire                     scan_en,
    // MBIST bus
    input  wire                     mbist_en,
    input  wire [              7:0] mbist_id,
    input  wire [             15:0] mbist_addr,
    input  wire                     mbist_we,
    input  wire [            143:0] mbist_wdata,
    output wire [            143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer AW = $clog2(DEPTH);
  localparam integer CHK_W = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 : (DATA_W <= 11) ? 5 :
      (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 : (DATA_W <= 120) ? 8 : 9;
  localparam integer CODE_W = DATA_W + CHK_W;

  generate
    if (DATA_W < 1 || CODE_W > LSN_MB_DW) begin : g_bad_width
      $error("lsn_ram_1p_ecc: DATA_W + CHK_W must be from 2 to LSN_MB_DW");
    end
  endgenerate

  localparam [LSN_MB_ID_W-1:0] MY_ID = MB_ID[LSN_MB_ID_W-1:0];

  wire              mb_sel;  // MBIST owns the RAM this cycle
  wire              rd_fn;  // functional read
  wire              wr_fn;  // functional write
  wire [CODE_W-1:0] code_enc;
  wire [CODE_W-1:0] inj_mask;
  wire [CODE_W-1:0] code_wr;
  wire [CODE_W-1:0] code_rd;
  reg               rd_s1;  // a read is in the SRAM stage
  reg  [    AW-1:0] raddr_s1;
  reg               rvalid_s2;  // the result registers hold a read
  reg  [    AW-1:0] raddr_s2;
  reg  [DATA_W-1:0] data_s2;
  reg               ce_s2;
  reg               ue_s2;
  reg               code_nz_s2;
  wire [DATA_W-1:0] dec_data;
  wire              dec_ce;
  wire              dec_ue;
  wire [ CHK_W-1:0] unused_syndrome;  // the wrapper reports ce/ue only

  assign mb_sel = mbist_en & (mbist_id == MY_ID);
  assign rd_fn  = en & ~we & ~scan_en & ~mb_sel;
  assign wr_fn  = en & we & ~scan_en & ~mb_sel;

  // ---------------------------------------------------------------- write path
  lsn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(wdata),
      .code(code_enc)
  );

  assign inj_mask = inj_ecc[1] ? {{(CODE_W - 2) {1'b0}}, 2'b11} :
      inj_ecc[0] ? {{(CODE_W - 1) {1'b0}}, 1'b1} : {CODE_W{1'b0}};
  assign code_wr = code_enc ^ inj_mask;
  assign inj_done = wr_fn & (|inj_ecc);

  // ---------------------------------------------------------------- RAM
  lsn_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W),
      .MB_ID(MB_ID)
  ) u_ram (
      .clk        (clk),
      .en         (en),
      .we         (we),
      .addr       (addr),
      .wdata      (code_wr),
      .rdata      (code_rd),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mbist_rdata)
  );

  // ---------------------------------------------------------------- read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1     <= 1'b0;
      rvalid_s2 <= 1'b0;
    end else begin
      rd_s1     <= rd_fn;
      rvalid_s2 <= rd_s1;
    end
  end

  // The decode and the OR of the codeword sit in the SRAM stage after the
  // macro's access, so users take the corrected word from a flop (a user
  // such as the MAC block puts a multiplier stage behind it). The all-zero
  // codeword is the code of zero data (lsn_secded_enc: every check bit is an
  // XOR of data bits).
  lsn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code    (code_rd),
      .data    (dec_data),
      .syndrome(unused_syndrome),
      .ce      (dec_ce),
      .ue      (dec_ue)
  );

  always @(posedge clk) begin
    if (rd_fn) begin
      raddr_s1 <= addr;
    end
    if (rd_s1) begin
      raddr_s2   <= raddr_s1;
      data_s2    <= dec_data;
      ce_s2      <= dec_ce;
      ue_s2      <= dec_ue;
      code_nz_s2 <= |code_rd;
    end
  end

  assign rvalid   = rvalid_s2;
  assign rdata    = data_s2;
  assign ce       = rvalid_s2 & ce_s2;
  assign ue       = rvalid_s2 & ue_s2;
  assign raddr    = raddr_s2;
  assign rcode_nz = code_nz_s2;

endmodule
