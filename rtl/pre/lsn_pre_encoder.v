// ----------------------------------------------------------------------------
// lsn_pre_encoder: PRE segment encoder, 16 pixels to {mask, non-zero values}.
//
// Function: e1: non-zero flags and their prefix sums (4 levels of 5-bit
//           adds, Kogge-Stone); e2: compaction: word 0 is the sparsity mask
//           (bit b = pixel b non-zero), then the values in prefix order:
//           INT16 word 1+p = the pixel whose exclusive prefix is p; INT8 byte
//           p & 1 of word 1 + (p >> 1) = bits 7:0 of that pixel (an odd
//           count leaves a zero pad byte). The group has 1 + popcount
//           (INT16) or 1 + ceil(popcount/2) (INT8) words; an all-zero
//           segment is the mask alone.
// Latency:  2 cycles (e1, e2 registers).
// Handshakes: valid/ready through both stages; a stage loads when it is
//           empty or its content moves on.
// ----------------------------------------------------------------------------
module lsn_pre_encoder (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,        // flush
    input  wire             int8,       // INT8 segments (static during a layer)
    // segments
    input  wire             seg_valid,
    output wire             seg_ready,
    input  wire [16*16-1:0] seg_val,
    input  wire             seg_last,
    // word groups
    output wire             grp_valid,
    input  wire             grp_ready,
    output wire [17*16-1:0] grp_words,  // word k in bits 16k+15:16k
    output wire [      4:0] grp_n,      // 1..17 (INT8: 1..9)
    output wire             grp_last,   // last group of the pass
    output wire             idle
);

  localparam integer NV = 16;
  localparam integer PIX_W = 16;
  localparam integer PS_W = 5;  // prefix sum 0..16
  localparam integer NL = 4;  // prefix levels, log2(NV)
  localparam integer NWRD = NV + 1;

  reg     [            NV-1:0] nz;
  wire    [(NL+1)*NV*PS_W-1:0] pfx;  // level l in bits of slice l
  reg     [      NV*PIX_W-1:0] e1_val_q;
  reg     [            NV-1:0] e1_nz_q;
  reg     [       NV*PS_W-1:0] e1_pos_q;  // exclusive prefix of each pixel
  reg     [          PS_W-1:0] e1_cnt_q;  // non-zero pixels
  reg                          e1_last_q;
  reg                          e1_valid_q;
  reg     [    NWRD*PIX_W-1:0] e2_words_q;
  reg     [          PS_W-1:0] e2_n_q;
  reg                          e2_last_q;
  reg                          e2_valid_q;
  reg     [       NV*PS_W-1:0] pos_d;
  reg     [    NWRD*PIX_W-1:0] words_d;
  reg     [      NV*PIX_W-1:0] slot_d;  // slot p: the pixel with prefix p
  reg     [          PS_W-1:0] n_d;

  wire                         e1_load;
  wire                         e2_load;

  integer                      i1;
  integer                      i2;
  integer                      i3;
  integer                      w2;
  integer                      w3;

  genvar gl;
  genvar gp;

  assign e2_load   = e1_valid_q && (!e2_valid_q || grp_ready);
  assign e1_load   = seg_valid && (!e1_valid_q || e2_load);
  assign seg_ready = !e1_valid_q || e2_load;

  // ------------------------------------------------------------ e1: prefix
  always @(*) begin
    for (i1 = 0; i1 < NV; i1 = i1 + 1) begin
      nz[i1] = (seg_val[i1*PIX_W+:PIX_W] != {PIX_W{1'b0}});
    end
  end

  // level l (bits of slice l of pfx) adds the sum 2^l places down; level NL
  // is the inclusive prefix
  generate
    for (gp = 0; gp < NV; gp = gp + 1) begin : g_pfx0
      assign pfx[gp*PS_W+:PS_W] = {{(PS_W - 1) {1'b0}}, nz[gp]};
    end
    for (gl = 0; gl < NL; gl = gl + 1) begin : g_lvl
      for (gp = 0; gp < NV; gp = gp + 1) begin : g_pix
        localparam integer DST = ((gl + 1) * NV + gp) * PS_W;
        localparam integer SRC = (gl * NV + gp) * PS_W;
        if (gp >= (1 << gl)) begin : g_add
          localparam integer FAR = (gl * NV + gp - (1 << gl)) * PS_W;
          assign pfx[DST+:PS_W] = pfx[SRC+:PS_W] + pfx[FAR+:PS_W];
        end else begin : g_pass
          assign pfx[DST+:PS_W] = pfx[SRC+:PS_W];
        end
      end
    end
  endgenerate

  // exclusive prefix: inclusive prefix of the pixel before
  always @(*) begin
    pos_d[0+:PS_W] = {PS_W{1'b0}};
    for (i2 = 1; i2 < NV; i2 = i2 + 1) begin
      pos_d[i2*PS_W+:PS_W] = pfx[(NL*NV+i2-1)*PS_W+:PS_W];
    end
  end

  // ------------------------------------------------------------ e2: compaction
  // one AND-OR per slot, then the word of each position: slot w-1 (INT16)
  // or the low bytes of slots 2w-2 and 2w-1 (INT8); slots past the count
  // are zero, so an odd INT8 count gets a zero pad byte
  always @(*) begin
    slot_d = {NV * PIX_W{1'b0}};
    for (w2 = 0; w2 < NV; w2 = w2 + 1) begin
      for (i3 = 0; i3 < NV; i3 = i3 + 1) begin
        if (e1_nz_q[i3] && (e1_pos_q[i3*PS_W+:PS_W] == w2[PS_W-1:0])) begin
          slot_d[w2*PIX_W+:PIX_W] = slot_d[w2*PIX_W+:PIX_W] | e1_val_q[i3*PIX_W+:PIX_W];
        end
      end
    end
  end

  always @(*) begin
    words_d = {NWRD * PIX_W{1'b0}};
    words_d[0+:PIX_W] = e1_nz_q;
    for (w3 = 1; w3 < NWRD; w3 = w3 + 1) begin
      if (!int8) begin
        words_d[w3*PIX_W+:PIX_W] = slot_d[(w3-1)*PIX_W+:PIX_W];
      end else if (w3 <= NV / 2) begin
        words_d[w3*PIX_W+:PIX_W] = {slot_d[(2*w3-1)*PIX_W+:8], slot_d[(2*w3-2)*PIX_W+:8]};
      end
    end
    // words of the group: the mask and one per value (INT16) or per two
    n_d = int8 ? ((e1_cnt_q + 5'd1) >> 1) + 5'd1 : e1_cnt_q + 5'd1;
  end

  // ------------------------------------------------------------ registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else if (clr) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      if (e1_load) begin
        e1_valid_q <= 1'b1;
      end else if (e2_load) begin
        e1_valid_q <= 1'b0;
      end
      if (e2_load) begin
        e2_valid_q <= 1'b1;
      end else if (grp_ready) begin
        e2_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (e1_load) begin
      e1_val_q  <= seg_val;
      e1_nz_q   <= nz;
      e1_pos_q  <= pos_d;
      e1_cnt_q  <= pfx[(NL*NV+NV-1)*PS_W+:PS_W];
      e1_last_q <= seg_last;
    end
    if (e2_load) begin
      e2_words_q <= words_d;
      e2_n_q     <= n_d;
      e2_last_q  <= e1_last_q;
    end
  end

  assign grp_valid = e2_valid_q;
  assign grp_words = e2_words_q;
  assign grp_n     = e2_n_q;
  assign grp_last  = e2_last_q;
  assign idle      = !e1_valid_q && !e2_valid_q;

endmodule
