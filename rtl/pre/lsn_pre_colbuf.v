// ----------------------------------------------------------------------------
// lsn_pre_colbuf: PRE column buffers in RAMs, NCB per slice, and the credits.
//
// Function: slice s writes its hand-off into buffer wp[s] (a ring pointer) of
//           its 16 RAMs (set t, row r, quarter k: 4 values of 32 bits,
//           SEC-DED, 137 raw bits; set 1 only in INT8 mode); all active
//           slices hold column n in buffer n mod NCB (one read pointer). A
//           read of unit group g reads, in the slices of its group, the
//           row-rd_row RAMs of set 0 (INT16) or of quarters 2h, 2h+1 of both
//           sets (INT8, h = g & 1) at buffer rp; consume frees the column and
//           credit_ret of every active slice pulses in the next cycle. While
//           inj_ecc is set every written codeword has bit 0 (01) or bits 0
//           and 1 (1x) inverted; inj_done in that cycle.
// Latency:  RAM output (ram_rdata) in the cycle after rd_en, held until the
//           next read of that RAM; credit one cycle after consume.
// Handshakes: hand-off is a valid with NCB credits; a hand-off from an
//           inactive slice or with every buffer full is ignored.
// Test:     MBIST ID LSN_MB_ID_PRE + s for slice s, mbist_addr[8:5] =
//           {t, r, k} selects the RAM, [4:0] the word; scan_en to every RAM.
// ----------------------------------------------------------------------------
module lsn_pre_colbuf #(
    parameter integer C   = `LSN_NUM_SLICES,
    parameter integer GW  = $clog2(C) + 1,    // unit-group index width
    parameter integer NCB = 4,                // column buffers (credits) per slice
    parameter integer CBD = 32                // RAM words (NCB used)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clr,          // flush or pass start: empty
    input  wire                   flush,        // also drops pending credits
    // configuration of the pass
    input  wire [            1:0] clog2,        // CLUSTER_LOG2
    input  wire                   int8,         // INT8 mode: both accumulator sets
    input  wire [          C-1:0] active,       // slices active in this pass
    // hand-off from the slices
    input  wire [          C-1:0] hand_valid,
    input  wire [   C*16*128-1:0] hand_data,
    output wire [          C-1:0] credit_ret,
    // read port (scheduler, stage s0)
    input  wire                   rd_en,
    input  wire [         GW-1:0] rd_g,         // unit group of the unit
    input  wire                   rd_row,       // conv row of the unit
    input  wire                   consume,      // last read of the column
    output wire [$clog2(NCB)-1:0] rd_ptr,       // buffer being read (rp)
    // RAM outputs, slice s set t row r quarter k: bits 137*(16s+8t+4r+k) ..
    output wire [   C*16*137-1:0] ram_rdata,
    // status
    output wire                   col_ready,    // every active slice holds the column
    output wire                   col_partial,  // some, not all, active slices hold it
    output wire                   empty,        // no column held
    // error injection (LSN_INJ_PRE)
    input  wire [            1:0] inj_ecc,
    output wire                   inj_done,
    // test
    input  wire                   scan_en,
    input  wire                   mbist_en,
    input  wire [            7:0] mbist_id,
    input  wire [           15:0] mbist_addr,
    input  wire                   mbist_we,
    input  wire [          143:0] mbist_wdata,
    output wire [          143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer SW = LSN_C_W;  // slice index width
  localparam integer BLK_W = LSN_HAND_W;  // hand-off bits per MAC block
  localparam integer VAL_W = 32;  // one partial sum
  localparam integer COL_W = LSN_MPS * BLK_W;  // one slice column (1024 bits)
  localparam integer DW = 4 * VAL_W;  // RAM data word: 4 values (128 bits)
  localparam integer CW = 137;  // SEC-DED codeword of DW bits
  localparam integer NRAM = 16;  // RAMs per slice: 2 sets x 2 rows x 4 quarters
  localparam integer PW = $clog2(NCB);  // buffer pointer width
  localparam integer FW = $clog2(NCB + 1);  // fill count width: 0..NCB
  localparam integer AW = $clog2(CBD);  // RAM word address width
  localparam [FW-1:0] FILL_FULL = NCB[FW-1:0];
  localparam [FW-1:0] FILL_ONE = {{(FW - 1) {1'b0}}, 1'b1};
  localparam [PW-1:0] PTR_ONE = {{(PW - 1) {1'b0}}, 1'b1};

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0) begin : g_bad_c
      $error("lsn_pre_colbuf: C must be 2, 4 or 8");
    end
    if (GW != $clog2(C) + 1) begin : g_bad_gw
      $error("lsn_pre_colbuf: GW must be log2(C) + 1");
    end
    if (BLK_W != 128) begin : g_bad_hand
      $error("lsn_pre_colbuf: the hand-off must carry 128 bits per MAC block");
    end
    if (C != LSN_C || LSN_MPS != 16) begin : g_bad_cfg
      $error("lsn_pre_colbuf: C must equal LSN_NUM_SLICES, 16 MAC blocks per slice");
    end
    if (NCB != 4) begin : g_bad_ncb
      $error("lsn_pre_colbuf: NCB must be 4 (the controllers' credits)");
    end
    if (CBD < 2 * NCB || CBD > 32 || (CBD & (CBD - 1)) != 0) begin : g_bad_cbd
      $error("lsn_pre_colbuf: CBD must be a power of two from 2 * NCB to 32");
    end
  endgenerate

  reg     [ FW*C-1:0] fill_q;  // slice s: bits FW*s+FW-1:FW*s, 0..NCB columns held
  reg     [ FW*C-1:0] fill_d;
  reg     [ PW*C-1:0] wp_q;  // slice s: buffer of its next hand-off
  reg     [ PW*C-1:0] wp_d;
  reg     [   PW-1:0] rp_q;  // buffer of the column being read, all slices
  reg     [    C-1:0] credit_q;
  wire    [    C-1:0] wr;
  reg     [    C-1:0] held;
  reg     [    C-1:0] rd_sel;  // slice s belongs to the unit's slice group
  wire    [   SW-1:0] rd_q;  // slice group of the unit: g (INT16) or g >> 1 (INT8)
  wire    [   CW-1:0] inj_mask;
  wire    [C*144-1:0] mb_rdata_sl;
  wire    [    C-1:0] wr_set1;  // some set-1 RAM of slice s written (checker)

  integer             s0;
  integer             s1;
  integer             s2;
  integer             s3;

  // a hand-off needs a free buffer: fill NCB means the slice had no credit
  genvar gs;
  generate
    for (gs = 0; gs < C; gs = gs + 1) begin : g_wr
      assign wr[gs] = hand_valid[gs] & active[gs] & (fill_q[FW*gs+:FW] != FILL_FULL);
    end
  endgenerate

  // ------------------------------------------------------------ pointers and fills
  // write pointers step by one buffer per hand-off, wrapping at NCB
  always @(*) begin
    for (s0 = 0; s0 < C; s0 = s0 + 1) begin
      wp_d[PW*s0+:PW] = wp_q[PW*s0+:PW];
      if (clr) begin
        wp_d[PW*s0+:PW] = {PW{1'b0}};
      end else if (wr[s0]) begin
        wp_d[PW*s0+:PW] = wp_q[PW*s0+:PW] + PTR_ONE;
      end
    end
  end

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
      wp_q     <= {PW * C{1'b0}};
      rp_q     <= {PW{1'b0}};
      credit_q <= {C{1'b0}};
    end else begin
      fill_q   <= fill_d;
      wp_q     <= wp_d;
      rp_q     <= clr ? {PW{1'b0}} : (consume ? rp_q + PTR_ONE : rp_q);
      // the RAMs took the read address at this edge, so the buffer may be
      // rewritten from the next cycle; flush drops the credits (the
      // controllers go back to NCB credits on flush)
      credit_q <= flush ? {C{1'b0}} : (consume ? active : {C{1'b0}});
    end
  end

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
  assign rd_ptr      = rp_q;

  // the slices of group rd_q: s >> CLUSTER_LOG2 == rd_q
  assign rd_q        = int8 ? rd_g[SW:1] : rd_g[SW-1:0];

  always @(*) begin
    for (s3 = 0; s3 < C; s3 = s3 + 1) begin
      rd_sel[s3] = rd_en && ((s3[SW-1:0] >> clog2) == rd_q);
    end
  end

  // ------------------------------------------------------------ RAMs
  assign inj_mask = inj_ecc[1] ? {{(CW - 2) {1'b0}}, 2'b11} :
      inj_ecc[0] ? {{(CW - 1) {1'b0}}, 1'b1} : {CW{1'b0}};
  assign inj_done = (|wr) && (|inj_ecc) && !scan_en;

  // RAMs read by a unit: row rd_row; INT16 set 0, all quarters; INT8 both
  // sets, quarters 2h and 2h+1 (h = rd_g[0])
  wire [NRAM-1:0] rd_ram;

  genvar gn;
  generate
    for (gn = 0; gn < NRAM; gn = gn + 1) begin : g_rdsel
      // RAM gn = 8t + 4r + k: bit 3 the set, bit 2 the row, bit 1 the half
      localparam [3:0] RIDX = gn;
      wire set_ok = int8 ? (rd_g[0] == RIDX[1]) : !RIDX[3];
      assign rd_ram[gn] = (rd_row == RIDX[2]) && set_ok;
    end
  endgenerate

  genvar gr;
  generate
    for (gs = 0; gs < C; gs = gs + 1) begin : g_slice
      wire    [NRAM*144-1:0] mb_rdata_ram;
      reg     [     144-1:0] mb_or;
      integer                n;

      for (gr = 0; gr < NRAM; gr = gr + 1) begin : g_ram
        // RAM gr = 8t + 4r + k holds set t, row r of blocks 4k..4k+3
        localparam integer SET = gr / 8;
        localparam integer ROW = (gr / 4) % 2;
        localparam integer QTR = gr % 4;
        localparam [3:0] SEL = gr;
        wire [DW-1:0] data;
        wire [CW-1:0] code;
        wire          mb_en;
        genvar gt;

        for (gt = 0; gt < 4; gt = gt + 1) begin : g_val
          assign data[gt*VAL_W+:VAL_W] =
              hand_data[gs*COL_W+(4*QTR+gt)*BLK_W+(2*SET+ROW)*VAL_W+:VAL_W];
        end

        lsn_secded_enc #(
            .DATA_W(DW)
        ) u_enc (
            .data(data),
            .code(code)
        );

        assign mb_en = mbist_en && (mbist_addr[8:5] == SEL);
        // the set-1 RAMs hold still in INT16 mode
        wire wr_ram = wr[gs] && (int8 || !SEL[3]);

        lsn_ram_1r1w #(
            .DEPTH(CBD),
            .WIDTH(CW),
            .MB_ID(LSN_MB_ID_PRE + gs)
        ) u_ram (
            .clk        (clk),
            .rd_en      (rd_sel[gs] && rd_ram[gr]),
            .rd_addr    ({{(AW - PW) {1'b0}}, rp_q}),
            .rd_data    (ram_rdata[(NRAM*gs+gr)*CW+:CW]),
            .wr_en      (wr_ram),
            .wr_addr    ({{(AW - PW) {1'b0}}, wp_q[PW*gs+:PW]}),
            .wr_data    (code ^ inj_mask),
            .scan_en    (scan_en),
            .mbist_en   (mb_en),
            .mbist_id   (mbist_id),
            .mbist_addr (mbist_addr),
            .mbist_we   (mbist_we),
            .mbist_wdata(mbist_wdata),
            .mbist_rdata(mb_rdata_ram[gr*144+:144])
        );
      end

      always @(*) begin
        mb_or = 144'd0;
        for (n = 0; n < NRAM; n = n + 1) begin
          mb_or = mb_or | mb_rdata_ram[n*144+:144];
        end
      end

      assign mb_rdata_sl[gs*144+:144] = mb_or;
      assign wr_set1[gs] = |{g_ram[15].wr_ram, g_ram[14].wr_ram, g_ram[13].wr_ram,
                             g_ram[12].wr_ram, g_ram[11].wr_ram, g_ram[10].wr_ram,
                             g_ram[9].wr_ram, g_ram[8].wr_ram};
    end
  endgenerate

  reg     [143:0] mb_or_all;
  integer         s4;

  always @(*) begin
    mb_or_all = 144'd0;
    for (s4 = 0; s4 < C; s4 = s4 + 1) begin
      mb_or_all = mb_or_all | mb_rdata_sl[s4*144+:144];
    end
  end

  assign mbist_rdata = mb_or_all;

  // the set-1 write flags are for the bound checker
  wire unused_chk = &{1'b0, wr_set1};

endmodule
