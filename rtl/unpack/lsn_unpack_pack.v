// ----------------------------------------------------------------------------
// lsn_unpack_pack: realign chunks into lines, ring pointer, tracker writes.
//
// Function: S3 shifts the chunk down to word 0 and zeroes the words past it;
//           S4 rotates it up by the line fill, completes lines (a row end
//           fills the last line with zeros) into the write queue
//           (lsn_unpack_wq) at the ring pointer wp, and writes the tracker
//           entry of every pair.
// Handshake: adv (to the parser and S3/S4): queue ready, ring not full for a
//           line queued now, no second line pending. push with push_ready.
// Free space: line tail_line-1 is never written. ovf_ev when a line waits for
//           space with tail_stable high and its row <= stripe_bot_row in
//           OVF_FILT consecutive cycles.
// ----------------------------------------------------------------------------
module lsn_unpack_pack #(
    parameter integer BW       = 8,              // words per beat
    parameter integer LINES    = `LSN_PM_LINES,
    parameter integer OVF_FILT = 4,
    parameter integer LCW      = 409             // LC_W of lsn_defs.vh
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // control
    input  wire                       clr,             // flush, streamed pass start, error
    input  wire                       restart,         // flush or streamed pass start
    // verilator lint_off UNUSEDSIGNAL
    input  wire [            LCW-1:0] layer_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // chunk from the parser
    output wire                       adv,
    input  wire                       c_valid,
    input  wire [          BW*16-1:0] c_words,
    input  wire [     $clog2(BW)-1:0] c_off,
    input  wire [   $clog2(BW+1)-1:0] c_end,
    input  wire                       c_first,
    input  wire                       c_last,
    input  wire [                9:0] c_row,
    input  wire [                2:0] c_grp,
    input  wire [               39:0] c_addr,
    // completed lines to the write queue
    output wire                       push,
    input  wire                       push_ready,
    output wire [$clog2(LINES)+141:0] push_data,       // {last, row[10], grp[3], addr, line}
    output wire                       wr_wrap_ev,      // the ring pointer wrapped
    // row starts
    output wire                       trk_wr_valid,
    output wire [                8:0] trk_wr_row,
    output wire [                2:0] trk_wr_grp,
    output wire [  $clog2(LINES)-1:0] trk_wr_line,
    // free space
    input  wire [  $clog2(LINES)-1:0] tail_line,
    input  wire                       tail_stable,
    input  wire [                9:0] stripe_bot_row,
    // status
    output wire                       ovf_ev,
    output wire [               39:0] ovf_addr,
    output wire                       stall_space,
    output wire                       busy
);
  `include "lsn_defs.vh"

  localparam integer LA_W = $clog2(LINES);
  localparam integer EW = $clog2(BW + 1);
  localparam integer LW = LSN_LINE_WORDS;  // 8 words per line
  localparam integer LINE_W = LSN_LINE_W;
  localparam integer CNT_W = 3;  // OVF_FILT counter

  generate
    if (LCW != LC_W) begin : g_bad_cfg_w
      $error("lsn_unpack_pack: LCW differs from LC_W");
    end
    if (BW != 4 && BW != 8) begin : g_bad_bw
      $error("lsn_unpack_pack: BW must be 4 or 8");
    end
    if (OVF_FILT < 2 || OVF_FILT > 7) begin : g_bad_filt
      $error("lsn_unpack_pack: OVF_FILT must be from 2 to 7");
    end
    if ((1 << LA_W) != LINES) begin : g_bad_lines
      $error("lsn_unpack_pack: LINES must be a power of two");
    end
  endgenerate


  // ---------------------------------------------------------------- S3: shift down, mask
  reg                 s3_v_q;
  reg     [BW*16-1:0] s3_w_q;
  reg     [   EW-1:0] s3_len_q;
  reg                 s3_first_q;
  reg                 s3_last_q;
  reg     [      9:0] s3_row_q;
  reg     [      2:0] s3_grp_q;
  reg     [     39:0] s3_addr_q;  // byte address of the chunk's first word

  wire    [   EW-1:0] c_len = c_end - {1'b0, c_off};
  reg     [BW*16-1:0] sh_w;
  integer             j;

  always @(*) begin
    sh_w = c_words >> (16 * c_off);
    for (j = 0; j < BW; j = j + 1) begin
      if (j >= c_len) begin
        sh_w[16*j+:16] = 16'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_v_q <= 1'b0;
    end else if (clr) begin
      s3_v_q <= 1'b0;
    end else if (adv) begin
      s3_v_q <= c_valid;
    end
  end

  always @(posedge clk) begin
    if (adv && c_valid) begin
      s3_w_q     <= sh_w;
      s3_len_q   <= c_len;
      s3_first_q <= c_first;
      s3_last_q  <= c_last;
      s3_row_q   <= c_row;
      s3_grp_q   <= c_grp;
      s3_addr_q  <= c_addr + {{(39 - $clog2(BW)) {1'b0}}, c_off, 1'b0};
    end
  end

  // ---------------------------------------------------------------- S4: rotate, merge
  reg     [LINE_W-1:0] acc_q;  // words below fill_q of the open line, zero above
  reg     [       2:0] fill_q;
  reg                  fpend_q;  // the last line of a row is still to queue
  reg     [       9:0] fp_row_q;
  reg     [       2:0] fp_grp_q;
  reg     [      39:0] fp_addr_q;
  reg     [  LA_W-1:0] wp_q;  // next line to queue

  wire    [LINE_W-1:0] ext_w = {{(LINE_W - BW * 16) {1'b0}}, s3_w_q};
  wire    [       3:0] rfill = 4'd8 - {1'b0, fill_q};
  wire    [LINE_W-1:0] rot = (ext_w << (16 * fill_q)) | (ext_w >> (16 * rfill));
  reg     [LINE_W-1:0] ge_mask;  // words at or above fill_q
  integer              p;

  always @(*) begin
    for (p = 0; p < LW; p = p + 1) begin
      ge_mask[16*p+:16] = (p >= fill_q) ? 16'hFFFF : 16'h0000;
    end
  end

  wire [LINE_W-1:0] line_cur = acc_q | (rot & ge_mask);
  wire [LINE_W-1:0] line_nxt = rot & ~ge_mask;
  wire [       3:0] fsum = {1'b0, fill_q} + {{(4 - EW) {1'b0}}, s3_len_q};
  wire              fs_ge8 = fsum[3];
  wire              s3_emit = s3_v_q & (fs_ge8 | s3_last_q);
  wire              need = fpend_q | s3_emit;  // a line is to be queued
  wire              q_ready = push_ready;
  wire              ring_full = ((wp_q + 1'b1) == tail_line);
  wire              can_q = q_ready & ~ring_full;
  assign push = need & can_q;

  assign adv  = ~clr & ~fpend_q & (~s3_emit | can_q);

  wire              s4_take = adv & s3_v_q;  // S4 consumes the S3 chunk

  reg  [LINE_W-1:0] q_line;
  reg               q_last;  // the line ends its pair
  reg  [       9:0] q_row;
  reg  [       2:0] q_grp;

  always @(*) begin
    q_line = line_cur;
    q_last = s3_last_q & ~(fs_ge8 & (fsum[2:0] != 3'd0));
    q_row  = s3_row_q;
    q_grp  = s3_grp_q;
    if (fpend_q) begin
      q_line = acc_q;
      q_last = 1'b1;
      q_row  = fp_row_q;
      q_grp  = fp_grp_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q   <= {LINE_W{1'b0}};
      fill_q  <= 3'd0;
      fpend_q <= 1'b0;
      wp_q    <= {LA_W{1'b0}};
    end else if (clr) begin
      acc_q   <= {LINE_W{1'b0}};
      fill_q  <= 3'd0;
      fpend_q <= 1'b0;
      if (restart) begin
        wp_q <= {LA_W{1'b0}};
      end
    end else begin
      if (push) begin
        wp_q <= wp_q + 1'b1;
      end
      if (fpend_q) begin
        if (push) begin
          acc_q   <= {LINE_W{1'b0}};
          fill_q  <= 3'd0;
          fpend_q <= 1'b0;
        end
      end else if (s4_take) begin
        if (fs_ge8) begin
          acc_q   <= (s3_last_q && fsum[2:0] == 3'd0) ? {LINE_W{1'b0}} : line_nxt;
          fill_q  <= fsum[2:0];
          fpend_q <= s3_last_q & (fsum[2:0] != 3'd0);
        end else if (s3_last_q) begin
          acc_q  <= {LINE_W{1'b0}};
          fill_q <= 3'd0;
        end else begin
          acc_q  <= line_cur;
          fill_q <= fsum[2:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s4_take && s3_last_q) begin
      fp_row_q  <= s3_row_q;
      fp_grp_q  <= s3_grp_q;
      fp_addr_q <= s3_addr_q;
    end
  end

  // ---------------------------------------------------------------- tracker write
  assign trk_wr_valid = s4_take & s3_first_q;
  assign trk_wr_row = s3_row_q[8:0];
  assign trk_wr_grp = s3_grp_q;
  assign trk_wr_line = wp_q;

  // ---------------------------------------------------------------- write queue entry
  assign push_data = {q_last, q_row, q_grp, wp_q, q_line};

  // ring wrap (to trk: the map no longer stays resident)
  reg wrap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_q <= 1'b0;
    end else if (restart) begin
      wrap_q <= 1'b0;
    end else begin
      wrap_q <= push & (wp_q == {LA_W{1'b1}});
    end
  end

  // ---------------------------------------------------------------- overflow
  reg  [CNT_W-1:0] ovf_cnt_q;
  reg              ovf_q;
  reg  [     39:0] ovf_addr_q;
  wire [      9:0] blk_row = fpend_q ? fp_row_q : s3_row_q;
  wire             ovf_cond = need & ring_full & tail_stable & (blk_row <= stripe_bot_row);
  wire             ovf_hit = ovf_cond & (ovf_cnt_q == OVF_FILT[CNT_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_cnt_q <= {CNT_W{1'b0}};
      ovf_q     <= 1'b0;
    end else if (clr) begin
      ovf_cnt_q <= {CNT_W{1'b0}};
      ovf_q     <= 1'b0;
    end else begin
      ovf_cnt_q <= ovf_cond ? ovf_cnt_q + 1'b1 : {CNT_W{1'b0}};
      ovf_q     <= ovf_hit;
    end
  end

  always @(posedge clk) begin
    if (ovf_hit) begin
      ovf_addr_q <= fpend_q ? fp_addr_q : s3_addr_q;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign wr_wrap_ev  = wrap_q;
  assign ovf_ev      = ovf_q;
  assign ovf_addr    = ovf_addr_q;
  assign stall_space = need & ring_full;
  assign busy        = s3_v_q | fpend_q;

endmodule
