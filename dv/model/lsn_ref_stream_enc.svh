// ----------------------------------------------------------------------------
// lsn_ref_stream_enc: feature-map stream encoder (map -> words -> bytes).
//
// A row of an [H][W][N] map is the pixel sequence i = x*N + c, cut into
// segments of 16 pixels; each segment is its mask (bit b = pixel 16s+b is
// non-zero) followed by its non-zero values in increasing bit order; the
// padding bits of a short last segment stay zero. Rows follow each other
// without a gap (feature-map stream page; PRE page, encoder). Bytes are the
// words little-endian. INT8 streams (int8 set; stream format page, INT8
// streams): the segment's k values are bytes, two per word, low byte first,
// the high byte of the last word zero when k is odd (1 + ceil(k/2) words).
// ----------------------------------------------------------------------------
class lsn_ref_stream_enc;
  static function lsn_word_q_t encode(lsn_ref_fmap fm, bit int8 = 1'b0);
    lsn_word_q_t words;
    int npix = fm.w * fm.n;
    for (int y = 0; y < fm.h; y++) begin
      int row0 = y * npix;
      for (int s = 0; s < (npix + 15) / 16; s++) begin
        bit [15:0] mask = '0;
        bit [7:0] vb[$];
        int at = words.size();
        words.push_back(16'h0000);
        for (int b = 0; b < 16 && 16 * s + b < npix; b++) begin
          shortint v = fm.d[row0+16*s+b];
          if (v != 0) begin
            mask[b] = 1'b1;
            if (int8) vb.push_back(8'(v));
            else words.push_back(16'(v));
          end
        end
        words[at] = mask;
        for (int j = 0; j < vb.size(); j += 2)
          words.push_back({(j + 1 < vb.size()) ? vb[j+1] : 8'h00, vb[j]});
      end
    end
    return words;
  endfunction

  static function lsn_byte_q_t to_bytes(const ref lsn_word_q_t words);
    lsn_byte_q_t q;
    foreach (words[i]) begin
      q.push_back(words[i][7:0]);
      q.push_back(words[i][15:8]);
    end
    return q;
  endfunction

  static function lsn_byte_q_t encode_bytes(lsn_ref_fmap fm, bit int8 = 1'b0);
    lsn_word_q_t words = encode(fm, int8);
    return to_bytes(words);
  endfunction
endclass
