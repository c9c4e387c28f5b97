// ----------------------------------------------------------------------------
// lsn_kmem_wexp_chk: bound checker of lsn_kmem_wexp, the expander of the
// kernel loader (kernel memory page, Compressed path).
//
// Checks: a beat is written only with room (the loader's bt_valid follows
// bt_room), so the 32-word buffer never holds more than 32 words and the
// write pointer stays a multiple of the beat's words; a step of H issues only
// with all its words buffered; a padding step is at most 7 words; ex_done is
// a single pulse; nothing is written, parsed or extracted in a clear cycle's
// next cycle (clr drops everything).
// ----------------------------------------------------------------------------
module lsn_kmem_wexp_chk #(
    parameter int BW = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       clr,
    input logic       bt_room,
    input logic       bt_valid,
    input logic [5:0] avail,
    input logic [5:0] wp,
    input logic       h_go,
    input logic [5:0] need,
    input logic       x_v,
    input logic       x_pad,
    input logic [5:0] x_len,
    input logic       ck_valid,
    input logic       ex_done
);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) bt_valid |-> bt_room)
  else $error("lsn_kmem_wexp: a beat written without room");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) avail <= 6'd32)
  else $error("lsn_kmem_wexp: %0d words buffered, above the 32-word buffer", avail);

  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wp) % BW == 0)
  else $error("lsn_kmem_wexp: write pointer %0d not at a beat slot", wp);

  a_step_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) h_go |-> avail >= need)
  else $error("lsn_kmem_wexp: a step issued with %0d of its %0d words", avail, need);

  a_pad_len :
  assert property (@(posedge clk) disable iff (!rst_n) (x_v && x_pad) |-> x_len < 6'd8)
  else $error("lsn_kmem_wexp: padding step of %0d words", x_len);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ex_done |=> !ex_done)
  else $error("lsn_kmem_wexp: ex_done longer than one cycle");

  a_clr_drops :
  assert property (@(posedge clk) disable iff (!rst_n) clr |=> !x_v && !ck_valid && avail == 0)
  else $error("lsn_kmem_wexp: a step, a chunk or buffered words after a clear");

endmodule

bind lsn_kmem_wexp lsn_kmem_wexp_chk #(
    .BW(AXI_DW / 16)
) u_lsn_kmem_wexp_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clr     (clr),
    .bt_room (bt_room),
    .bt_valid(bt_valid),
    .avail   (avail),
    .wp      (wp_q),
    .h_go    (h_go),
    .need    (need),
    .x_v     (x_v_q),
    .x_pad   (x_kind_q == K_PAD),
    .x_len   (x_len_q),
    .ck_valid(ck_valid),
    .ex_done (ex_done)
);
