// ----------------------------------------------------------------------------
// lsn_unpack_nx: next-segment positions of the words of one beat.
//
// Function: for every word j of a BW-word beat, pc[j] = popcount(word j), the
//           value-list length v[j] = pc[j] (INT16) or ceil(pc[j]/2) (INT8:
//           two values per word) and nx[j] = j + 1 + v[j]: the position of
//           the next segment if word j is a segment. nxoh[j*BW + t] =
//           (nx[j] == t) for t in 0..BW-1 (the next segment lies in the same
//           beat). INT8 only: odd[j] (pc[j] odd: the list ends in a pad byte)
//           and pbad[j] (odd[j], the pad word nx[j]-1 lies in the beat and its
//           high byte is not zero); both zero in INT16 mode.
// Latency:  combinational (a 16-bit popcount, a 5-bit add and compares per
//           word); the user registers the result (beat register).
// ----------------------------------------------------------------------------
module lsn_unpack_nx #(
    parameter integer BW = 8  // words per beat
) (
    input  wire             int8,   // INT8 layer
    input  wire [BW*16-1:0] words,  // word j in bits 16j+15:16j
    output reg  [ BW*5-1:0] nx,     // nx[j] in bits 5j+4:5j
    output reg  [BW*BW-1:0] nxoh,   // nx[j] == t at bit j*BW + t
    output reg  [   BW-1:0] odd,    // INT8: the list of a segment at j ends in a pad byte
    output reg  [   BW-1:0] pbad    // INT8: ... and that pad byte is in the beat, not zero
);

  localparam integer NX_W = 5;

  generate
    if (BW != 4 && BW != 8) begin : g_bad_bw
      $error("lsn_unpack_nx: BW must be 4 or 8");
    end
  endgenerate

  integer j;
  integer t;
  integer b;
  reg [NX_W-1:0] pc;
  reg [NX_W-1:0] vl;
  reg [BW-1:0] hbnz;  // high byte of word t not zero

  always @(*) begin
    for (t = 0; t < BW; t = t + 1) begin
      hbnz[t] = |words[16*t+8+:8];
    end
  end

  always @(*) begin
    nx   = {BW * NX_W{1'b0}};
    nxoh = {BW * BW{1'b0}};
    odd  = {BW{1'b0}};
    pbad = {BW{1'b0}};
    for (j = 0; j < BW; j = j + 1) begin
      pc = {NX_W{1'b0}};
      for (b = 0; b < 16; b = b + 1) begin
        pc = pc + {{(NX_W - 1) {1'b0}}, words[16*j+b]};
      end
      // INT8: j + 1 + ceil(pc/2) = j + 1 + (pc >> 1) + pc[0], one add with
      // pc[0] as a carry
      vl = int8 ? {1'b0, pc[NX_W-1:1]} : pc;
      nx[NX_W*j+:NX_W] = vl + j[NX_W-1:0] + 1'b1 + {{(NX_W - 1) {1'b0}}, int8 & pc[0]};
      odd[j] = int8 & pc[0];
      for (t = 0; t < BW; t = t + 1) begin
        nxoh[j*BW+t] = (nx[NX_W*j+:NX_W] == t[NX_W-1:0]);
        // the pad word is nx - 1 = t
        if (nx[NX_W*j+:NX_W] == (t[NX_W-1:0] + 1'b1)) pbad[j] = pbad[j] | (odd[j] & hbnz[t]);
      end
    end
  end

endmodule
