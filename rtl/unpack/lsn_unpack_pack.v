// ----------------------------------------------------------------------------
// lsn_unpack_pack: realign chunks into lines, ring pointer, tracker writes.
//
// Function: S3 shifts the chunk down to word 0 and zeroes the words past it;
//           S4 rotates it up by the line fill, completes lines (a row end
//           fills the last line with zeros) into the write queue at the ring
//           pointer wp, and writes the tracker entry of every pair. The queue
//           head drives the pixel-memory write port; each grant moves the
//           writer position (wr_row, wr_grp, wr_line).
// Handshake: adv (to the parser and S3/S4) comes from flops: queue not full,
//           ring not full for a line queued now, no second line pending.
//           pm_wr_req/pm_wr_gnt (req held until gnt except on clr).
// Free space: line tail_line-1 is never written. ovf_ev when a line waits for
//           space with tail_stable high and its row <= stripe_bot_row in
//           OVF_FILT consecutive cycles.
// ----------------------------------------------------------------------------
module lsn_unpack_pack #(
    parameter integer BW       = 8,              // words per beat
    parameter integer LINES    = `LSN_PM_LINES,
    parameter integer OVF_FILT = 4,
    parameter integer WQ_DEPTH = 4,
    parameter integer LCW      = 409             // LC_W of lsn_defs.vh
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // control
    input  wire                     clr,             // flush, streamed pass start, error
    input  wire                     restart,         // flush or streamed pass start
    // verilator lint_off UNUSEDSIGNAL
    input  wire [          LCW-1:0] layer_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // chunk from the parser
    output wire                     adv,
    input  wire                     c_valid,
    input  wire [        BW*16-1:0] c_words,
    input  wire [   $clog2(BW)-1:0] c_off,
    input  wire [ $clog2(BW+1)-1:0] c_end,
    input  wire                     c_first,
    input  wire                     c_last,
    input  wire [              9:0] c_row,
    input  wire [              2:0] c_grp,
    input  wire [             39:0] c_addr,
    // pixel-memory write port
    output wire                     pm_wr_req,
    input  wire                     pm_wr_gnt,
    output wire [$clog2(LINES)-1:0] pm_wr_addr,
    output wire [            127:0] pm_wr_data,
    // writer position
    output wire [              9:0] wr_row,
    output wire [              2:0] wr_grp,
    output wire [$clog2(LINES)-1:0] wr_line,
    output wire                     wr_wrap_ev,
    // row starts
    output wire                     trk_wr_valid,
    output wire [              8:0] trk_wr_row,
    output wire [              2:0] trk_wr_grp,
    output wire [$clog2(LINES)-1:0] trk_wr_line,
    // free space
    input  wire [$clog2(LINES)-1:0] tail_line,
    input  wire                     tail_stable,
    input  wire [              9:0] stripe_bot_row,
    // status
    output wire                     ovf_ev,
    output wire [             39:0] ovf_addr,
    output wire                     stall_space,
    output wire                     pass_done,
    output wire                     busy
);
  `include "lsn_defs.vh"

  localparam integer LA_W = $clog2(LINES);
  localparam integer EW = $clog2(BW + 1);
  localparam integer LW = LSN_LINE_WORDS;  // 8 words per line
  localparam integer LINE_W = LSN_LINE_W;
  localparam integer QW = 1 + 10 + 3 + LA_W + LINE_W;  // {last, row, grp, addr, data}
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
    if (WQ_DEPTH < 2) begin : g_bad_wq
      $error("lsn_unpack_pack: WQ_DEPTH must be at least 2");
    end
    if ((1 << LA_W) != LINES) begin : g_bad_lines
      $error("lsn_unpack_pack: LINES must be a power of two");
    end
  endgenerate

  wire    [      9:0] h_m1 = layer_cfg[LC_H_M1+:LC_H_M1_W];
  wire    [      2:0] ngrp_m1 = layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W];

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
  wire              q_ready;
  wire              ring_full = ((wp_q + 1'b1) == tail_line);
  wire              can_q = q_ready & ~ring_full;
  wire              push = need & can_q;

  assign adv = ~clr & ~fpend_q & (~s3_emit | can_q);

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
  assign trk_wr_row   = s3_row_q[8:0];
  assign trk_wr_grp   = s3_grp_q;
  assign trk_wr_line  = wp_q;

  // ---------------------------------------------------------------- write queue
  wire                      q_v;
  wire [            QW-1:0] q_head;
  // the fill level is not needed: q_ready is the queue's not-full flag
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(WQ_DEPTH):0] q_count;
  // verilator lint_on UNUSEDSIGNAL

  lsn_sync_fifo #(
      .WIDTH(QW),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(push),
      .wr_ready(q_ready),
      .wr_data ({q_last, q_row, q_grp, wp_q, q_line}),
      .rd_valid(q_v),
      .rd_ready(pm_wr_gnt),
      .rd_data (q_head),
      .count   (q_count)
  );

  assign pm_wr_req  = q_v;
  assign pm_wr_data = q_head[LINE_W-1:0];
  assign pm_wr_addr = q_head[LINE_W+:LA_W];

  wire [     2:0] h_grp = q_head[LINE_W+LA_W+:3];
  wire [     9:0] h_row = q_head[LINE_W+LA_W+3+:10];
  wire            h_last = q_head[QW-1];
  wire            pop = q_v & pm_wr_gnt;

  // ---------------------------------------------------------------- writer position
  // The position moves to the next pair only once that pair's tracker entry
  // is written (trk_cnt counts entries written for the current pair and
  // later ones), so the idp never looks up a start that is not there yet.
  reg  [LA_W-1:0] wl_q;
  reg  [     9:0] wrow_q;
  reg  [     2:0] wgrp_q;
  reg  [     4:0] trk_cnt_q;
  reg             pend_q;  // the current pair is complete, next entry not written
  reg             done_q;
  reg             wrap_q;

  wire            map_last = pop & h_last & (h_row == h_m1) & (h_grp == ngrp_m1);
  wire            want_mv = (pop & h_last & ~map_last) | pend_q;
  wire [     4:0] cnt_tmp = trk_cnt_q + {4'd0, trk_wr_valid};
  wire            can_mv = (cnt_tmp >= 5'd2);
  wire            mv = want_mv & can_mv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_q      <= {LA_W{1'b0}};
      wrow_q    <= 10'd0;
      wgrp_q    <= 3'd0;
      trk_cnt_q <= 5'd0;
      pend_q    <= 1'b0;
      done_q    <= 1'b0;
      wrap_q    <= 1'b0;
    end else if (restart) begin
      wl_q      <= {LA_W{1'b0}};
      wrow_q    <= 10'd0;
      wgrp_q    <= 3'd0;
      trk_cnt_q <= 5'd0;
      pend_q    <= 1'b0;
      done_q    <= 1'b0;
      wrap_q    <= 1'b0;
    end else begin
      wrap_q <= push & (wp_q == {LA_W{1'b1}});
      if (pop) begin
        wl_q <= pm_wr_addr + 1'b1;
      end
      trk_cnt_q <= mv ? cnt_tmp - 5'd1 : cnt_tmp;
      pend_q    <= want_mv & ~can_mv;
      if (map_last) begin
        wrow_q <= h_row + 10'd1;
        wgrp_q <= 3'd0;
        done_q <= 1'b1;
      end else if (mv) begin
        if (wgrp_q == ngrp_m1) begin
          wrow_q <= wrow_q + 10'd1;
          wgrp_q <= 3'd0;
        end else begin
          wgrp_q <= wgrp_q + 3'd1;
        end
      end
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
  assign wr_row      = wrow_q;
  assign wr_grp      = wgrp_q;
  assign wr_line     = wl_q;
  assign wr_wrap_ev  = wrap_q;
  assign ovf_ev      = ovf_q;
  assign ovf_addr    = ovf_addr_q;
  assign stall_space = need & ring_full;
  assign pass_done   = done_q;
  assign busy        = s3_v_q | fpend_q | q_v;

endmodule
