// ----------------------------------------------------------------------------
// lsn_wcomp_builder: the memory builder with the compressed-weight encoder,
// written from the descriptor page (INT8 and compressed weights) and the
// kernel memory page (INT8 and compressed blobs), not from the RTL.
//
// compress_weights() turns the dense weight part of one pass (int16 words,
// little-endian, or INT8 bytes, in blob order with the rows' padding) into
// its compressed form: 16-entry segments, each a 16-bit map (bit b set: entry
// 16s+b is not zero) followed at once by the non-zero entries in increasing
// bit order, as 16-bit words (INT16) or as bytes two per word, low byte
// first, the high byte of an odd count's last word zero (INT8). A sequence
// whose length is not a multiple of 16 entries ends in a shorter segment
// whose unused map bits are zero. The result is zero-padded to a multiple of
// 16 bytes (the pass's biases before it are 16-byte multiples, so the part
// ends on a 16-byte boundary). A test sets env.bld to an instance of this
// class for layers with WCOMP.
// ----------------------------------------------------------------------------
class lsn_wcomp_builder extends lsn_mem_builder;
  virtual function void compress_weights(const ref bit [7:0] dense[$], input bit int8,
                                         ref bit [7:0] q[$]);
    int esz = int8 ? 1 : 2;
    int n = dense.size() / esz;  // entries
    q.delete();
    for (int s = 0; s < n; s += 16) begin
      bit [15:0] m = '0;
      bit [15:0] v[$];
      bit [7:0] b[$];
      for (int k = 0; k < 16 && s + k < n; k++) begin
        bit [15:0] e = int8 ? {8'h00, dense[s+k]} : {dense[2*(s+k)+1], dense[2*(s+k)]};
        if (e != 0) begin
          m[k] = 1'b1;
          if (int8) b.push_back(e[7:0]);
          else v.push_back(e);
        end
      end
      q.push_back(m[7:0]);
      q.push_back(m[15:8]);
      if (int8) begin
        foreach (b[i]) q.push_back(b[i]);
        if (b.size() % 2 == 1) q.push_back(8'h00);  // pad byte
      end else
        foreach (v[i]) begin
          q.push_back(v[i][7:0]);
          q.push_back(v[i][15:8]);
        end
    end
    while (q.size() % 16 != 0) q.push_back(8'h00);
  endfunction
endclass
