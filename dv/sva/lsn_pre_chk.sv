// ----------------------------------------------------------------------------
// lsn_pre_chk: bound assertions for lsn_pre (PRE).
//
// Bundles: wd_valid and the payload stay stable until wd_ready (a flush may
// drop them); wd_count is 1..8; exactly one wd_last per pass, no bundle after
// it until the next pass_start; pre_pass_done rises only after the wd_last
// bundle was accepted. Credits: a model counter per slice starts at 4 (reset, flush),
// -1 per hand-off, +1 per credit_ret; it never exceeds 4 and a hand-off
// needs a credit (the credit_ret of the same cycle counts). Hand-offs come
// only from active slices. Internal: the chunk FIFO is never written full
// (the scheduler's slot count), its entry count matches its pointers, and
// its chunk register holds its chunk while the aligner stalls; a
// column-buffer RAM is read only at a buffer that holds a column and written
// only at a free one; the SEC-DED and parity events come with their flops
// defined. Outputs are never X after reset. INT8 mode (PRE page, INT8
// mode): no set-1 column-buffer RAM is written in INT16 mode; no unit is
// issued past the pass's last unit group; every pixel written into the chunk
// FIFO of an INT8 layer lies in [-128, 127] (until an uncorrectable
// pool-state word is used in the pass); every encoder group of an INT8
// layer has 1 + ceil(nnz/2) words (1..9) and a zero pad byte when nnz is odd.
// ----------------------------------------------------------------------------
module lsn_pre_chk #(
    parameter int C  = 8,
    parameter int GW = $clog2(C) + 1  // unit-group index width
) (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         pass_start,
    input logic [C-1:0] hand_valid,
    input logic [C-1:0] credit_ret,
    input logic         wd_valid,
    input logic         wd_ready,
    input logic [127:0] wd_words,
    input logic [  3:0] wd_count,
    input logic         wd_last,
    input logic         pre_pass_done,
    input logic         pre_idle,
    input logic         par_ev,
    input logic [C-1:0] active_q,
    input logic         ck_wr_valid,
    input logic         ck_wr_ready,
    // column buffers: per slice fill count (3 bits each), read select, write
    input logic [3*C-1:0] cb_fill,
    input logic [  C-1:0] cb_rd_sel,
    input logic [  C-1:0] cb_wr,
    // chunk FIFO: pointers, count, chunk register and the aligner's take
    input logic [    4:0] ck_wp,
    input logic [    4:0] ck_rp,
    input logic [    5:0] ck_cnt,
    input logic           ck_rd_valid,
    input logic           ck_rd_ready,
    input logic [  262:0] ck_rd_data,
    // SEC-DED events
    input logic           ecc_ce_ev,
    input logic           ecc_ue_ev,
    input logic [   39:0] ecc_ce_addr,
    input logic [   39:0] ecc_ue_addr,
    // INT8 mode
    input logic           int8,
    input logic [  C-1:0] cb_wr_set1,
    input logic           iss_valid,
    input logic [ GW-1:0] iss_g,
    input logic [ GW-1:0] g_last,
    input logic [  255:0] ck_wr_pix,
    input logic           grp_valid,
    input logic [17*16-1:0] grp_words,
    input logic [    4:0] grp_n,
    // pool state: an uncorrectable word used in this cycle's pool stage
    input logic           pool_ue
);

  localparam logic [2:0] CreditMax = 3'd4;  // column buffers per slice
  logic [2:0] credits   [C];
  logic       seen_last;

  // credit model of the slices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < C; s++) credits[s] <= CreditMax;
    end else if (flush) begin
      for (int s = 0; s < C; s++) credits[s] <= CreditMax;
    end else begin
      for (int s = 0; s < C; s++) begin
        credits[s] <= credits[s] + 3'(credit_ret[s]) - 3'(hand_valid[s]);
      end
    end
  end

  // one wd_last per pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_last <= 1'b0;
    end else if (flush || pass_start) begin
      seen_last <= 1'b0;
    end else if (wd_valid && wd_ready && wd_last) begin
      seen_last <= 1'b1;
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < C; gs++) begin : g_slice
      a_credit_max :
      assert property (@(posedge clk) disable iff (!rst_n) credits[gs] <= CreditMax)
      else $error("lsn_pre_chk: slice %0d holds more than %0d credits", gs, CreditMax);

      a_credit_ret_room :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
                       credit_ret[gs] && !hand_valid[gs] |-> credits[gs] < CreditMax)
      else $error("lsn_pre_chk: credit returned to slice %0d holding %0d", gs, CreditMax);

      a_handoff_credit :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
                       hand_valid[gs] |-> (credits[gs] != 3'd0) || credit_ret[gs])
      else $error("lsn_pre_chk: slice %0d handed off without a credit", gs);

      a_handoff_active :
      assert property (@(posedge clk) disable iff (!rst_n || flush) hand_valid[gs] |-> active_q[gs])
      else $error("lsn_pre_chk: hand-off from inactive slice %0d", gs);
    end
  endgenerate

  // ------------------------------------------------------------ column-buffer RAMs
  generate
    for (gs = 0; gs < C; gs++) begin : g_cb
      a_cb_read_held :
      assert property (@(posedge clk) disable iff (!rst_n) cb_rd_sel[gs] |-> cb_fill[3*gs+:3] != 3'd0)
      else $error("lsn_pre_chk: column-buffer RAMs of slice %0d read with no column held", gs);

      a_cb_write_free :
      assert property (@(posedge clk) disable iff (!rst_n) cb_wr[gs] |-> cb_fill[3*gs+:3] < CreditMax)
      else $error("lsn_pre_chk: column-buffer RAMs of slice %0d written with every buffer full", gs);

      a_cb_fill_max :
      assert property (@(posedge clk) disable iff (!rst_n) cb_fill[3*gs+:3] <= CreditMax)
      else $error("lsn_pre_chk: slice %0d holds more than %0d columns", gs, CreditMax);
    end
  endgenerate

  // ------------------------------------------------------------ chunk FIFO
  a_ck_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) ck_cnt <= 6'd32)
  else $error("lsn_pre_chk: chunk FIFO count %0d above 32", ck_cnt);

  a_ck_count_ptrs :
  assert property (@(posedge clk) disable iff (!rst_n) ck_cnt[4:0] == 5'(ck_wp - ck_rp))
  else $error("lsn_pre_chk: chunk FIFO count %0d disagrees with its pointers", ck_cnt);

  a_ck_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   ck_rd_valid && !ck_rd_ready |=> ck_rd_valid && $stable(
      ck_rd_data
  ))
  else $error("lsn_pre_chk: chunk register changed while the aligner stalled");

  a_ecc_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ecc_ce_ev |-> !$isunknown(ecc_ce_addr)) and (ecc_ue_ev |-> !$isunknown(
      ecc_ue_addr
  )))
  else $error("lsn_pre_chk: X on a SEC-DED event address");

  // ------------------------------------------------------------ INT8 mode
  a_set1_int16 :
  assert property (@(posedge clk) disable iff (!rst_n) !int8 |-> cb_wr_set1 == '0)
  else $error("lsn_pre_chk: set-1 column-buffer RAM written in INT16 mode");

  a_unit_group :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> iss_g <= g_last)
  else $error("lsn_pre_chk: unit group %0d issued past the last %0d", iss_g, g_last);

  logic [15:0] pix_range_bad;
  always_comb begin
    for (int i = 0; i < 16; i++) begin
      pix_range_bad[i] = ck_wr_pix[16*i+8+:8] != {8{ck_wr_pix[16*i+7]}};
    end
  end

  // An uncorrectable pool-state word passes uncorrected into the maximum
  // (PRE page, Error behaviour): its unit's chunk (written in the cycle of
  // the pool's event flag) and every later one of the pass may hold it.
  logic pool_ue_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pool_ue_seen <= 1'b0;
    else if (flush || pass_start) pool_ue_seen <= 1'b0;
    else if (pool_ue) pool_ue_seen <= 1'b1;
  end

  a_int8_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   int8 && ck_wr_valid && !pool_ue && !pool_ue_seen |-> pix_range_bad == '0)
  else $error("lsn_pre_chk: INT8 chunk pixel outside [-128, 127]");

  logic [4:0] grp_nnz;
  logic [4:0] grp_n_exp;
  logic [7:0] grp_pad;
  always_comb begin
    grp_nnz = 5'($countones(grp_words[15:0]));
    grp_n_exp = 5'd1 + ((grp_nnz + 5'd1) >> 1);
    grp_pad = grp_words[16*(grp_n_exp-1)+8+:8];
  end

  a_int8_group :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   int8 && grp_valid |-> grp_n == grp_n_exp && grp_n <= 5'd9 &&
                   (!grp_nnz[0] || grp_pad == 8'd0))
  else $error("lsn_pre_chk: INT8 group of %0d words for %0d values, or a non-zero pad byte",
              grp_n, grp_nnz);

  a_wd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wd_valid && !wd_ready && !flush |=>
                   wd_valid && $stable(
      wd_words
  ) && $stable(
      wd_count
  ) && $stable(
      wd_last
  ))
  else $error("lsn_pre_chk: wd bundle changed or dropped before wd_ready");

  a_wd_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wd_valid |-> (wd_count >= 4'd1) && (wd_count <= 4'd8))
  else $error("lsn_pre_chk: wd_count %0d outside 1..8", wd_count);

  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush || pass_start)
                   wd_valid && wd_ready |-> !seen_last)
  else $error("lsn_pre_chk: bundle after the wd_last of the pass");

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pre_pass_done) |-> seen_last)
  else $error("lsn_pre_chk: pre_pass_done without a wd_last bundle");

  a_chunk_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ck_wr_valid |-> ck_wr_ready)
  else $error("lsn_pre_chk: chunk FIFO written while full");

  a_idle_no_bundle :
  assert property (@(posedge clk) disable iff (!rst_n) pre_idle |-> !wd_valid)
  else $error("lsn_pre_chk: idle with a bundle pending");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wd_valid, credit_ret, pre_pass_done, pre_idle, par_ev, ecc_ce_ev, ecc_ue_ev}
  ))
  else $error("lsn_pre_chk: X on a control output");

  a_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid |-> !$isunknown(
      {wd_count, wd_last}
  ))
  else $error("lsn_pre_chk: X on wd_count or wd_last");

endmodule

bind lsn_pre lsn_pre_chk #(
    .C (C),
    .GW(GW)
) u_lsn_pre_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .pass_start   (pass_start),
    .hand_valid   (hand_valid),
    .credit_ret   (credit_ret),
    .wd_valid     (wd_valid),
    .wd_ready     (wd_ready),
    .wd_words     (wd_words),
    .wd_count     (wd_count),
    .wd_last      (wd_last),
    .pre_pass_done(pre_pass_done),
    .pre_idle     (pre_idle),
    .par_ev       (par_ev),
    .active_q     (u_red.active_q),
    .ck_wr_valid  (u_act.ck_wr_valid),
    .ck_wr_ready  (u_act.ck_wr_ready),
    .cb_fill      (u_red.u_fill.fill_q),
    .cb_rd_sel    (u_red.u_fill.rd_sel),
    .cb_wr        (u_red.u_fill.wr),
    .ck_wp        (u_act.u_ckfifo.wp_q),
    .ck_rp        (u_act.u_ckfifo.rp_q),
    .ck_cnt       (u_act.u_ckfifo.cnt_q),
    .ck_rd_valid  (ck_valid),
    .ck_rd_ready  (ck_ready),
    .ck_rd_data   (ck_data),
    .ecc_ce_ev    (ecc_ce_ev),
    .ecc_ue_ev    (ecc_ue_ev),
    .ecc_ce_addr  (ecc_ce_addr),
    .ecc_ue_addr  (ecc_ue_addr),
    .int8         (cfg_int8),
    .cb_wr_set1   (u_red.u_fill.wr_set1),
    .iss_valid    (u_red.iss_valid),
    .iss_g        (u_red.iss_g),
    .g_last       (u_red.g_last_q),
    .ck_wr_pix    (u_act.ck_wr_data[255:0]),
    .grp_valid    (u_out.grp_valid),
    .grp_words    (u_out.grp_words),
    .grp_n        (u_out.grp_n),
    .pool_ue      (u_act.pool_ue_ev)
);
