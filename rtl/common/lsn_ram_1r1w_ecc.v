// ----------------------------------------------------------------------------
// lsn_ram_1r1w_ecc: 1R1W RAM with SEC-DED, error injection, scan, MBIST.
//
// Function: lsn_secded_enc on the write data, lsn_ram_1r1w of DATA_W + CHK_W
//           bits, a codeword register, lsn_secded_dec.
// Latency:  read in cycle n (rd_en); the RAM drives the codeword in cycle
//           n+1 (SRAM stage); the _s2 register holds it in cycle n+2, where
//           rvalid is high and rdata (corrected), ce, ue and raddr come from
//           the decoder (decode stage; the user registers them). One read
//           and one write per cycle; ce and ue are low while rvalid is low.
// Inject:   a functional write with inj_ecc != 0 stores the codeword with
//           bit 0 inverted (inj_ecc = 01) or bits 0 and 1 inverted
//           (inj_ecc[1] set); inj_done is high in that cycle.
// Test:     scan_en suppresses accesses; MBIST (mbist_id == MB_ID) reaches
//           the raw codeword and raises no rvalid.
// Copies:   NCP equal copies of the port inputs, one encoder per write copy
//           (lsn_ram_1r1w, Copies); the read pipeline follows copy 0.
// ----------------------------------------------------------------------------
module lsn_ram_1r1w_ecc #(
    parameter integer DEPTH  = 256,
    parameter integer DATA_W = 128,
    parameter integer MB_ID  = 0,
    parameter integer NCP    = 1    // port copies (a power of two)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // read port (NCP copies)
    input  wire [              NCP-1:0] rd_en,
    input  wire [NCP*$clog2(DEPTH)-1:0] rd_addr,
    // read result, two cycles after the read
    output wire                         rvalid,
    output wire [           DATA_W-1:0] rdata,
    output wire                         ce,
    output wire                         ue,
    output wire [    $clog2(DEPTH)-1:0] raddr,
    // write port (NCP copies)
    input  wire [              NCP-1:0] wr_en,
    input  wire [NCP*$clog2(DEPTH)-1:0] wr_addr,
    input  wire [       NCP*DATA_W-1:0] wdata,
    // error injection
    input  wire [                  1:0] inj_ecc,
    output wire                         inj_done,
    // test
    input  wire                         scan_en,
    // MBIST bus
    input  wire                         mbist_en,
    input  wire [                  7:0] mbist_id,
    input  wire [                 15:0] mbist_addr,
    input  wire                         mbist_we,
    input  wire [                143:0] mbist_wdata,
    output wire [                143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer AW = $clog2(DEPTH);
  localparam integer CHK_W = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 : (DATA_W <= 11) ? 5 :
      (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 : (DATA_W <= 120) ? 8 : 9;
  localparam integer CODE_W = DATA_W + CHK_W;

  generate
    if (DATA_W < 1 || CODE_W > LSN_MB_DW) begin : g_bad_width
      $error("lsn_ram_1r1w_ecc: DATA_W + CHK_W must be from 2 to LSN_MB_DW");
    end
  endgenerate

  localparam [LSN_MB_ID_W-1:0] MY_ID = MB_ID[LSN_MB_ID_W-1:0];

  wire                  mb_sel;  // MBIST owns the RAM this cycle
  wire                  rd_fn;  // functional read
  wire                  wr_fn;  // functional write
  wire [    CODE_W-1:0] inj_mask;
  wire [NCP*CODE_W-1:0] code_wr;
  wire [    CODE_W-1:0] code_rd;
  reg                   rd_s1;  // a read is in the SRAM stage
  reg  [        AW-1:0] raddr_s1;
  reg                   rvalid_s2;  // the decode stage holds a read
  reg  [        AW-1:0] raddr_s2;
  reg  [    CODE_W-1:0] code_s2;
  wire                  dec_ce;
  wire                  dec_ue;
  wire [     CHK_W-1:0] unused_syndrome;  // the wrapper reports ce/ue only

  assign mb_sel = mbist_en & (mbist_id == MY_ID);
  assign rd_fn = rd_en[0] & ~scan_en & ~mb_sel;
  assign wr_fn = wr_en[0] & ~scan_en & ~mb_sel;

  // ---------------------------------------------------------------- write path
  assign inj_mask = inj_ecc[1] ? {{(CODE_W - 2) {1'b0}}, 2'b11} :
      inj_ecc[0] ? {{(CODE_W - 1) {1'b0}}, 1'b1} : {CODE_W{1'b0}};
  assign inj_done = wr_fn & (|inj_ecc);

  genvar gk;
  generate
    for (gk = 0; gk < NCP; gk = gk + 1) begin : g_k
      wire [CODE_W-1:0] code_enc;

      lsn_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data(wdata[gk*DATA_W+:DATA_W]),
          .code(code_enc)
      );

      assign code_wr[gk*CODE_W+:CODE_W] = code_enc ^ inj_mask;
    end
  endgenerate

  // ---------------------------------------------------------------- RAM
  lsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W),
      .MB_ID(MB_ID),
      .NCP  (NCP)
  ) u_ram (
      .clk        (clk),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rd_data    (code_rd),
      .wr_en      (wr_en),
      .wr_addr    (wr_addr),
      .wr_data    (code_wr),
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

  always @(posedge clk) begin
    if (rd_fn) begin
      raddr_s1 <= rd_addr[AW-1:0];
    end
    if (rd_s1) begin
      raddr_s2 <= raddr_s1;
      code_s2  <= code_rd;
    end
  end

  lsn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code    (code_s2),
      .data    (rdata),
      .syndrome(unused_syndrome),
      .ce      (dec_ce),
      .ue      (dec_ue)
  );

  assign rvalid = rvalid_s2;
  assign ce     = rvalid_s2 & dec_ce;
  assign ue     = rvalid_s2 & dec_ue;
  assign raddr  = raddr_s2;

endmodule
