// ----------------------------------------------------------------------------
// lsn_pixmem: banked pixel memory, one writer and NFSM readers, SEC-DED.
//
// Function: BANKS lsn_ram_1p_ecc banks of LINES/BANKS x 128 bits; line a is in
//           bank a[BANK_W-1:0]. Per bank an lsn_rr_arb over the writer (index
//           0) and the readers (index f+1); one access per bank per cycle.
// Handshake: req/gnt, gnt combinational from req in the same cycle.
// Latency:  grant in cycle g, bank register at edge g+1, SRAM access in g+1,
//           codeword register, decode: rd_valid[f] and rd_data (corrected,
//           from the decoder through a bank select) in cycle g+3
//           (LSN_PM_RD_LAT); rd_ue[f] flags an uncorrectable line with it.
// Errors:   ce_ev / ue_ev from flops one cycle after the decode, err_addr =
//           line address (lowest bank, ue first). inj_ecc goes to the bank
//           written in its SRAM cycle; inj_done is the OR of the banks.
// MBIST:    MB_NCP copies of the MBIST bus: 1 (every bank on one bus) or
//           BANKS (bank b on copy b, partitions page, MBIST bus copies).
// ----------------------------------------------------------------------------
module lsn_pixmem #(
    parameter integer BANKS = `LSN_PM_BANKS,
    parameter integer LINES = `LSN_PM_LINES,
    parameter integer NFSM = 8,
    parameter integer MB_NCP = 1  // MBIST bus copies: 1 or BANKS
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // write port (unpacker)
    input  wire                          pm_wr_req,
    output wire                          pm_wr_gnt,
    input  wire [     $clog2(LINES)-1:0] pm_wr_addr,
    input  wire [                 127:0] pm_wr_data,
    // read ports (idp row FSMs)
    input  wire [              NFSM-1:0] rd_req,
    output wire [              NFSM-1:0] rd_gnt,
    input  wire [NFSM*$clog2(LINES)-1:0] rd_addr,
    output wire [              NFSM-1:0] rd_valid,
    output wire [          NFSM*128-1:0] rd_data,
    output wire [              NFSM-1:0] rd_ue,
    // ECC errors
    output wire                          ce_ev,
    output wire                          ue_ev,
    output wire [                  39:0] err_addr,
    input  wire [                   1:0] inj_ecc,
    output wire                          inj_done,
    // test
    input  wire                          scan_en,
    input  wire [            MB_NCP-1:0] mbist_en,
    input  wire [          MB_NCP*8-1:0] mbist_id,
    input  wire [         MB_NCP*16-1:0] mbist_addr,
    input  wire [            MB_NCP-1:0] mbist_we,
    input  wire [        MB_NCP*144-1:0] mbist_wdata,
    output wire [                 143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer LA_W = $clog2(LINES);
  localparam integer BANK_W = $clog2(BANKS);
  localparam integer BA_W = LA_W - BANK_W;  // address inside a bank
  localparam integer BLINES = LINES / BANKS;
  localparam integer NREQ = NFSM + 1;  // writer + readers
  localparam integer RD_LAT = LSN_PM_RD_LAT;
  localparam integer LINE_W = LSN_LINE_W;

  generate
    if (BANKS < 2 || BANKS > 16 || (1 << BANK_W) != BANKS) begin : g_bad_banks
      $error("lsn_pixmem: BANKS must be a power of two from 2 to 16");
    end
    if ((1 << LA_W) != LINES || BLINES < 2) begin : g_bad_lines
      $error("lsn_pixmem: LINES must be a power of two with LINES/BANKS >= 2");
    end
    if (NFSM < 1 || NFSM > 15) begin : g_bad_nfsm
      $error("lsn_pixmem: NFSM must be from 1 to 15");
    end
    if (MB_NCP != 1 && MB_NCP != BANKS) begin : g_bad_ncp
      $error("lsn_pixmem: MB_NCP must be 1 or BANKS");
    end
    if (RD_LAT != 3 || LSN_RAM_ECC_LAT != 2) begin : g_bad_lat
      $error("lsn_pixmem: the pipeline gives 1 + LSN_RAM_ECC_LAT = LSN_PM_RD_LAT = 3");
    end
  endgenerate

  // ---------------------------------------------------------------- request decode
  // req_all[b*NREQ + i]: requester i asks bank b
  wire [BANKS*NREQ-1:0] req_all;
  wire [BANKS*NREQ-1:0] gnt_all;
  wire [ NREQ*LA_W-1:0] any_addr;  // requester addresses, writer first
  wire [      NREQ-1:0] any_req;

  assign any_req  = {rd_req, pm_wr_req};
  assign any_addr = {rd_addr, pm_wr_addr};

  genvar b;
  genvar i;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_req_b
      for (i = 0; i < NREQ; i = i + 1) begin : g_req_i
        assign req_all[b*NREQ+i] = any_req[i] & (any_addr[i*LA_W+:BANK_W] == b[BANK_W-1:0]);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- arbiters
  reg  [     BANKS-1:0] en_s1;  // bank access registered for the SRAM cycle
  reg  [     BANKS-1:0] we_s1;
  reg  [BANKS*BA_W-1:0] ba_s1;
  reg  [    LINE_W-1:0] wdata_s1;  // one write per cycle: one data register
  reg  [BANKS*BA_W-1:0] ba_d;
  wire [     BANKS-1:0] bank_req;
  wire [     BANKS-1:0] bank_wr;  // the writer holds bank b's grant

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_arb
      wire [NREQ-1:0] req_b = req_all[b*NREQ+:NREQ];
      wire [NREQ-1:0] gnt_b;
      // the grant index is not needed: the one-hot grant selects directly
      // verilator lint_off UNUSEDSIGNAL
      wire [$clog2(NREQ)-1:0] gnt_idx_b;
      // verilator lint_on UNUSEDSIGNAL

      assign bank_req[b] = |req_b;

      lsn_rr_arb #(
          .N(NREQ)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (req_b),
          .take   (bank_req[b]),
          .gnt    (gnt_b),
          .gnt_idx(gnt_idx_b)
      );

      assign gnt_all[b*NREQ+:NREQ] = gnt_b;
      assign bank_wr[b] = gnt_b[0];

      // bank address of the granted requester (AND-OR select)
      integer k;
      always @(*) begin
        ba_d[b*BA_W+:BA_W] = {BA_W{1'b0}};
        for (k = 0; k < NREQ; k = k + 1) begin
          if (gnt_b[k]) begin
            ba_d[b*BA_W+:BA_W] = ba_d[b*BA_W+:BA_W] | any_addr[k*LA_W+BANK_W+:BA_W];
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- grants out
  reg     [NFSM-1:0] rd_gnt_d;
  reg                wr_gnt_d;
  integer            bb;
  integer            ff;

  always @(*) begin
    wr_gnt_d = 1'b0;
    rd_gnt_d = {NFSM{1'b0}};
    for (bb = 0; bb < BANKS; bb = bb + 1) begin
      wr_gnt_d = wr_gnt_d | gnt_all[bb*NREQ];
      for (ff = 0; ff < NFSM; ff = ff + 1) begin
        rd_gnt_d[ff] = rd_gnt_d[ff] | gnt_all[bb*NREQ+ff+1];
      end
    end
  end

  assign pm_wr_gnt = wr_gnt_d;
  assign rd_gnt    = rd_gnt_d;

  // ---------------------------------------------------------------- bank register (cycle g -> g+1)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_s1 <= {BANKS{1'b0}};
    end else begin
      en_s1 <= bank_req;
    end
  end

  always @(posedge clk) begin
    if (|bank_req) begin
      we_s1 <= bank_wr;
      ba_s1 <= ba_d;
    end
    if (pm_wr_gnt) begin
      wdata_s1 <= pm_wr_data;
    end
  end

  // ---------------------------------------------------------------- banks
  wire [       BANKS-1:0] b_rvalid;
  wire [BANKS*LINE_W-1:0] b_rdata;
  wire [       BANKS-1:0] b_ce;
  wire [       BANKS-1:0] b_ue;
  wire [  BANKS*BA_W-1:0] b_raddr;
  wire [       BANKS-1:0] b_inj_done;
  wire [   BANKS*144-1:0] b_mb_rdata;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam integer MK = (MB_NCP == 1) ? 0 : b;  // the bank's MBIST copy
      // the injection request reaches only the bank written in this cycle
      wire [1:0] inj_b = (en_s1[b] & we_s1[b]) ? inj_ecc : 2'b00;
      // the codeword-zero flag is for users that select ahead of the decode
      // verilator lint_off UNUSEDSIGNAL
      wire       unused_rcode_nz;
      // verilator lint_on UNUSEDSIGNAL

      lsn_ram_1p_ecc #(
          .DEPTH (BLINES),
          .DATA_W(LINE_W),
          .MB_ID (LSN_MB_ID_PM + b)
      ) u_ram (
          .clk        (clk),
          .rst_n      (rst_n),
          .en         (en_s1[b]),
          .we         (we_s1[b]),
          .addr       (ba_s1[b*BA_W+:BA_W]),
          .wdata      (wdata_s1),
          .rvalid     (b_rvalid[b]),
          .rdata      (b_rdata[b*LINE_W+:LINE_W]),
          .ce         (b_ce[b]),
          .ue         (b_ue[b]),
          .raddr      (b_raddr[b*BA_W+:BA_W]),
          .rcode_nz   (unused_rcode_nz),
          .inj_ecc    (inj_b),
          .inj_done   (b_inj_done[b]),
          .scan_en    (scan_en),
          .mbist_en   (mbist_en[MK]),
          .mbist_id   (mbist_id[MK*8+:8]),
          .mbist_addr (mbist_addr[MK*16+:16]),
          .mbist_we   (mbist_we[MK]),
          .mbist_wdata(mbist_wdata[MK*144+:144]),
          .mbist_rdata(b_mb_rdata[b*144+:144])
      );
    end
  endgenerate

  assign inj_done = |b_inj_done;

  reg [143:0] mb_or;
  always @(*) begin
    mb_or = 144'd0;
    for (bb = 0; bb < BANKS; bb = bb + 1) begin
      mb_or = mb_or | b_mb_rdata[bb*144+:144];
    end
  end
  assign mbist_rdata = mb_or;

  // ---------------------------------------------------------------- read return
  // Per reader: (granted, bank) delayed to the decode cycle g+3.
  reg [NFSM*RD_LAT-1:0] rv_q;  // stage t of reader f at [f*RD_LAT + t]
  reg [NFSM*RD_LAT*BANK_W-1:0] rb_q;
  reg [NFSM*BANK_W-1:0] rd_bank_now;
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_q <= {NFSM * RD_LAT{1'b0}};
    end else begin
      for (ff = 0; ff < NFSM; ff = ff + 1) begin
        rv_q[ff*RD_LAT] <= rd_gnt_d[ff];
        for (t = 1; t < RD_LAT; t = t + 1) begin
          rv_q[ff*RD_LAT+t] <= rv_q[ff*RD_LAT+t-1];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (ff = 0; ff < NFSM; ff = ff + 1) begin
      if (rd_gnt_d[ff]) begin
        rb_q[(ff*RD_LAT)*BANK_W+:BANK_W] <= rd_addr[ff*LA_W+:BANK_W];
      end
      for (t = 1; t < RD_LAT; t = t + 1) begin
        if (rv_q[ff*RD_LAT+t-1]) begin
          rb_q[(ff*RD_LAT+t)*BANK_W+:BANK_W] <= rb_q[(ff*RD_LAT+t-1)*BANK_W+:BANK_W];
        end
      end
    end
  end

  reg [NFSM*LINE_W-1:0] rd_data_d;
  reg [NFSM-1:0] rd_valid_d;
  reg [NFSM-1:0] rd_ue_d;

  always @(*) begin
    rd_data_d = {NFSM * LINE_W{1'b0}};
    rd_ue_d   = {NFSM{1'b0}};
    for (ff = 0; ff < NFSM; ff = ff + 1) begin
      rd_valid_d[ff] = rv_q[ff*RD_LAT+RD_LAT-1];
      rd_bank_now[ff*BANK_W+:BANK_W] = rb_q[(ff*RD_LAT+RD_LAT-1)*BANK_W+:BANK_W];
      for (bb = 0; bb < BANKS; bb = bb + 1) begin
        if (rd_bank_now[ff*BANK_W+:BANK_W] == bb[BANK_W-1:0]) begin
          rd_data_d[ff*LINE_W+:LINE_W] = b_rdata[bb*LINE_W+:LINE_W];
          rd_ue_d[ff] = rd_valid_d[ff] & b_ue[bb];
        end
      end
    end
  end

  assign rd_valid = rd_valid_d;
  assign rd_data  = rd_data_d;
  assign rd_ue    = rd_ue_d;

  // ---------------------------------------------------------------- error events
  reg            ce_ev_q;
  reg            ue_ev_q;
  reg [LA_W-1:0] err_line_q;
  reg            any_ce;
  reg            any_ue;
  reg [LA_W-1:0] ce_line;
  reg [LA_W-1:0] ue_line;

  // lowest bank first: search from the top so the lowest assignment wins
  always @(*) begin
    any_ce  = 1'b0;
    any_ue  = 1'b0;
    ce_line = {LA_W{1'b0}};
    ue_line = {LA_W{1'b0}};
    for (bb = BANKS - 1; bb >= 0; bb = bb - 1) begin
      if (b_ce[bb]) begin
        any_ce  = 1'b1;
        ce_line = {b_raddr[bb*BA_W+:BA_W], bb[BANK_W-1:0]};
      end
      if (b_ue[bb]) begin
        any_ue  = 1'b1;
        ue_line = {b_raddr[bb*BA_W+:BA_W], bb[BANK_W-1:0]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_ev_q <= 1'b0;
      ue_ev_q <= 1'b0;
    end else begin
      ce_ev_q <= any_ce;
      ue_ev_q <= any_ue;
    end
  end

  always @(posedge clk) begin
    if (any_ce || any_ue) begin
      err_line_q <= any_ue ? ue_line : ce_line;
    end
  end

  assign ce_ev    = ce_ev_q;
  assign ue_ev    = ue_ev_q;
  assign err_addr = {{(40 - LA_W) {1'b0}}, err_line_q};

  // b_rvalid is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire unused_ok = &{1'b0, b_rvalid};
  // verilator lint_on UNUSEDSIGNAL

endmodule
