// ----------------------------------------------------------------------------
// lsn_unpack_chain: segment chains of one beat for every start offset.
//
// Function: for every start offset s (a segment at word s) and k = 1..BW,
//           whether the k-th segment from s lies in the beat (vld), its
//           position (pos), the end of its values (nxe = position of the word
//           after them, may pass the beat), its padding flag (pb), its
//           INT8 odd-count flag (od) and the OR of the INT8 pad-byte flags of
//           segments 1..k (pbp); per s the segment count (nseg_oh, one-hot:
//           count == k at bit k-1), the value words still owed after the beat
//           (owed) and the odd flag of the beat's last segment (odl).
//           oh[s][1] = onehot(s); oh[s][k+1][t] = OR_j oh[s][k][j] & nxoh[j][t].
// Latency:  combinational: a ripple of BW AND-OR levels on registered inputs
//           (the beat register), then one-hot selects.
// Index:    entry (s, k) at i = s*BW + k-1; fields of width w at [i*w +: w].
// ----------------------------------------------------------------------------
module lsn_unpack_chain #(
    parameter integer BW = 8,                // words per beat
    parameter integer PW = (BW > 4) ? 3 : 2  // position width, $clog2(BW)
) (
    input  wire [   BW*BW-1:0] nxoh,     // next segment of word j at t: j*BW + t
    input  wire [    BW*5-1:0] nx,       // next-segment position of word j
    input  wire [      BW-1:0] padbad,   // word j has a padding bit set
    input  wire [      BW-1:0] odd,      // INT8: the list of word j ends in a pad byte
    input  wire [      BW-1:0] pbyte,    // INT8: ... a non-zero pad byte in the beat
    output reg  [   BW*BW-1:0] vld,      // k-th segment from s present
    output reg  [ BW*BW*5-1:0] nxe,      // end of the k-th segment's values
    output reg  [BW*BW*PW-1:0] pos,      // position of the k-th segment
    output reg  [   BW*BW-1:0] pb,       // padding flag of the k-th segment
    output reg  [   BW*BW-1:0] od,       // odd flag of the k-th segment
    output reg  [   BW*BW-1:0] pbk,      // pad-byte flag of the k-th segment
    output reg  [   BW*BW-1:0] pbp,      // pad-byte flag of any of segments 1..k
    output reg  [   BW*BW-1:0] nseg_oh,  // segments from s: count == k
    output reg  [    BW*5-1:0] owed,     // values owed after the beat, per s
    output reg  [      BW-1:0] odl       // odd flag of the last segment, per s
);

  localparam integer NX_W = 5;

  generate
    if ((BW != 4 && BW != 8) || (1 << PW) != BW) begin : g_bad_bw
      $error("lsn_unpack_chain: BW must be 4 or 8 and PW = log2(BW)");
    end
  endgenerate

  reg [BW-1:0] oh[0:BW*BW-1];  // one-hot position of the k-th segment from s
  integer s;
  integer k;
  integer t;
  integer j;
  integer i;

  // the chain: each level moves every candidate position to its next segment
  always @(*) begin
    for (s = 0; s < BW; s = s + 1) begin
      for (t = 0; t < BW; t = t + 1) begin
        oh[s*BW][t] = (t == s);
      end
      for (k = 1; k < BW; k = k + 1) begin
        for (t = 0; t < BW; t = t + 1) begin
          oh[s*BW+k][t] = 1'b0;
          for (j = 0; j < t; j = j + 1) begin
            oh[s*BW+k][t] = oh[s*BW+k][t] | (oh[s*BW+k-1][j] & nxoh[j*BW+t]);
          end
        end
      end
    end
  end

  // per (s, k): present, position, end, padding flag
  always @(*) begin
    vld = {BW * BW{1'b0}};
    nxe = {BW * BW * NX_W{1'b0}};
    pos = {BW * BW * PW{1'b0}};
    pb  = {BW * BW{1'b0}};
    od  = {BW * BW{1'b0}};
    pbk = {BW * BW{1'b0}};
    for (i = 0; i < BW * BW; i = i + 1) begin
      vld[i] = |oh[i];
      for (t = 0; t < BW; t = t + 1) begin
        if (oh[i][t]) begin
          nxe[i*NX_W+:NX_W] = nxe[i*NX_W+:NX_W] | nx[t*NX_W+:NX_W];
          pos[i*PW+:PW] = pos[i*PW+:PW] | t[PW-1:0];
          pb[i] = pb[i] | padbad[t];
          od[i] = od[i] | odd[t];
          pbk[i] = pbk[i] | pbyte[t];
        end
      end
    end
  end

  // pad-byte flags of the first k segments (an OR per prefix, not a ripple)
  always @(*) begin
    for (s = 0; s < BW; s = s + 1) begin
      for (k = 0; k < BW; k = k + 1) begin
        pbp[s*BW+k] = 1'b0;
        for (j = 0; j <= k; j = j + 1) begin
          pbp[s*BW+k] = pbp[s*BW+k] | pbk[s*BW+j];
        end
      end
    end
  end

  // per s: count (the last present k) and values owed after the beat
  always @(*) begin
    nseg_oh = {BW * BW{1'b0}};
    owed    = {BW * NX_W{1'b0}};
    odl     = {BW{1'b0}};
    for (s = 0; s < BW; s = s + 1) begin
      for (k = 0; k < BW; k = k + 1) begin
        if (k == BW - 1) begin
          nseg_oh[s*BW+k] = vld[s*BW+k];
        end else begin
          nseg_oh[s*BW+k] = vld[s*BW+k] & ~vld[s*BW+k+1];
        end
        if (nseg_oh[s*BW+k]) begin
          owed[s*NX_W+:NX_W] = owed[s*NX_W+:NX_W] | (nxe[(s*BW+k)*NX_W+:NX_W] - BW[NX_W-1:0]);
          odl[s] = odl[s] | od[s*BW+k];
        end
      end
    end
  end

endmodule
