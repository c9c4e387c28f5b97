// ----------------------------------------------------------------------------
// lsn_kmem_loader_chk: bound checker of lsn_kmem_loader.
//
// Checks: kd valid and payload stable until kd_ready; a beat is used only
// while a part loads; a weight beat enables blocks of one half, contiguous
// from the half's first block (or, a compressed pair, the low half whole and
// the high half so), and addresses a slice below C;
// with kw_half set the address is within the half; bias enables contiguous
// from bit 0; weight and bias beats never share a cycle; a write comes only
// from a loading state (one cycle later); kd_stop and kf_ev are single
// pulses; the running pass's done level never rises while a write of its
// own part is still to come (the level is set only after the part ended).
// The expander's registered terms of the beat decision (kernel memory page,
// Beat decision timing): the two lengths stored beside each word of a
// written beat are those of a step that starts at it, formed from the beat
// (seglen: INT8 1 + ceil(popcount/2), INT16 1 + popcount; lenlo: 1 +
// popcount of bits 7:0), for every word of the beat's slot, in the cycle
// after the write; the part offset of hp kept one step behind (the offset
// before the last step plus that step's length) has hp as its low six bits.
// ----------------------------------------------------------------------------
module lsn_kmem_loader_chk #(
    parameter int AXI_DW = 128,
    parameter int C      = 8,
    parameter int C_W    = 3,
    parameter int KB_AW  = 10,
    parameter int BW     = AXI_DW / 16,  // words per beat
    parameter int NWB    = 32            // expander buffer words
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              kd_valid,
    input logic              kd_ready,
    input logic [AXI_DW-1:0] kd_data,
    input logic              kd_last,
    input logic              kd_gen,
    input logic              kd_use,
    input logic              loading,
    input logic              nxt_q,
    input logic              kw_valid,
    input logic [   C_W-1:0] kw_slice,
    input logic [      15:0] kw_be,
    input logic [ KB_AW-1:0] kw_addr,
    input logic              kw_half,
    input logic              bias_valid,
    input logic [       3:0] bias_be,
    input logic              kl_pass_done,
    input logic              kd_stop,
    input logic              kf_ev,
    // expander: the written beat, the buffer's write pointer, the stored lengths, hp
    input logic              wx_clr,
    input logic              wx_bt_valid,
    input logic [AXI_DW-1:0] wx_bt_data,
    input logic [       5:0] wx_wp,
    input logic              wx_int8,
    input logic [       4:0] wx_seglen   [NWB],
    input logic [       3:0] wx_lenlo    [NWB],
    input logic [       5:0] wx_hp,
    input logic [      23:0] wx_hpa
);

  function automatic bit low_ones(input logic [7:0] m);
    return m != 8'd0 && ((m & (m + 8'd1)) == 8'd0);
  endfunction

  a_kd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kd_valid && !kd_ready) |=> kd_valid && $stable(
      kd_data
  ) && $stable(
      kd_last
  ) && $stable(
      kd_gen
  ));

  a_use_loading :
  assert property (@(posedge clk) disable iff (!rst_n) kd_use |-> loading);

  // one half, or a pair of chunks (compressed INT16): the low half whole
  a_kw_half :
  assert property (@(posedge clk) disable iff (!rst_n) kw_valid |->
      (kw_be[15:8] == 8'd0 && low_ones(
      kw_be[7:0]
  )) || ((kw_be[7:0] == 8'd0 || kw_be[7:0] == 8'hFF) && low_ones(
      kw_be[15:8]
  )));

  a_kw_slice :
  assert property (@(posedge clk) disable iff (!rst_n) kw_valid |-> int'(kw_slice) < C);

  a_kw_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) (kw_valid && kw_half) |-> !kw_addr[KB_AW-1]);

  a_bias_be :
  assert property (@(posedge clk) disable iff (!rst_n) bias_valid |-> low_ones({4'd0, bias_be}));

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(kw_valid && bias_valid));

  a_write_from_load :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (kw_valid || bias_valid) |-> $past(
      loading
  ));

  // a part loading for the running pass writes only while its level is low
  a_no_write_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kl_pass_done && !nxt_q) |-> !kw_valid && !bias_valid);

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kd_stop |=> !kd_stop);

  a_kf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kf_ev |=> !kf_ev);

  // ---------------------------------------------------------------- stored step lengths
  function automatic int pop16(input logic [15:0] w);
    int n;
    n = 0;
    for (int b = 0; b < 16; b++) n += int'(w[b]);
    return n;
  endfunction

  function automatic int pop8(input logic [7:0] w);
    int n;
    n = 0;
    for (int b = 0; b < 8; b++) n += int'(w[b]);
    return n;
  endfunction

  // the beat written in the cycle before: its slot's first word, data and the mode
  logic              wr_q;
  logic [       4:0] wr_base_q;
  logic [AXI_DW-1:0] wr_data_q;
  logic              wr_int8_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= 1'b0;
    end else begin
      wr_q <= wx_bt_valid && !wx_clr;
      if (wx_bt_valid) begin
        wr_base_q <= 5'(wx_wp[4:0] & 5'(~(BW - 1)));
        wr_data_q <= wx_bt_data;
        wr_int8_q <= wx_int8;
      end
    end
  end

  for (genvar k = 0; k < BW; k++) begin : g_len
    wire [15:0] w = wr_data_q[16*k+:16];
    wire [ 4:0] i = wr_base_q + 5'(k);
    a_seglen :
    assert property (@(posedge clk) disable iff (!rst_n || flush) wr_q |->
        int'(wx_seglen[i]) == (wr_int8_q ? 1 + (pop16(
        w
    ) + 1) / 2 : 1 + pop16(
        w
    )))
    else
      $error(
          "lsn_kmem_loader_chk: stored segment length %0d of buffer word %0d (%h, %s)",
          wx_seglen[i],
          i,
          w,
          wr_int8_q ? "INT8" : "INT16"
      );

    a_lenlo :
    assert property (@(posedge clk) disable iff (!rst_n || flush) wr_q |->
        int'(wx_lenlo[i]) == 1 + pop8(
        w[7:0]
    ))
    else
      $error(
          "lsn_kmem_loader_chk: stored half-0 length %0d of buffer word %0d (%h)", wx_lenlo[i], i, w
      );
  end

  a_hp_offset :
  assert property (@(posedge clk) disable iff (!rst_n) wx_hpa[5:0] == wx_hp)
  else $error("lsn_kmem_loader_chk: part offset of hp %0d, low bits not hp %0d", wx_hpa, wx_hp);

  c_len9 :
  cover property (@(posedge clk) disable iff (!rst_n) wr_q && !wr_int8_q &&
      wr_data_q[7:0] == 8'hFF);
  c_seg9_i8 :
  cover property (@(posedge clk) disable iff (!rst_n) wr_q && wr_int8_q &&
      wr_data_q[15:0] == 16'hFFFF);

endmodule

bind lsn_kmem_loader lsn_kmem_loader_chk #(
    .AXI_DW(AXI_DW),
    .C     (C),
    .C_W   (C_W),
    .KB_AW (KB_AW)
) u_lsn_kmem_loader_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .kd_valid    (kd_valid),
    .kd_ready    (kd_ready),
    .kd_data     (kd_data),
    .kd_last     (kd_last),
    .kd_gen      (kd_gen),
    .kd_use      (kd_use),
    .loading     (loading),
    .nxt_q       (nxt_q),
    .kw_valid    (kw_valid),
    .kw_slice    (kw_slice),
    .kw_be       (kw_be),
    .kw_addr     (kw_addr),
    .kw_half     (kw_half),
    .bias_valid  (bias_valid),
    .bias_be     (bias_be),
    .kl_pass_done(kl_pass_done),
    .kd_stop     (kd_stop),
    .kf_ev       (kf_ev),
    .wx_clr      (u_wexp.clr),
    .wx_bt_valid (u_wexp.bt_valid),
    .wx_bt_data  (u_wexp.bt_data),
    .wx_wp       (u_wexp.wp_q),
    .wx_int8     (u_wexp.int8),
    .wx_seglen   (u_wexp.seglen_q),
    .wx_lenlo    (u_wexp.lenlo_q),
    .wx_hp       (u_wexp.hp_q),
    .wx_hpa      (u_wexp.hpa)
);
