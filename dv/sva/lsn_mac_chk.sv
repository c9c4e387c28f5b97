// ----------------------------------------------------------------------------
// lsn_mac_chk: bound checker of lsn_mac.
//
// Checks: product and hand-off slots within the 7 physical slots; hand_valid
// exactly 3 cycles after in_hand unless a flush came in between; zero flags
// of both sets all set after a flush; operand isolation (the multiplier's
// operands hold in every cycle without a product with in_wnz high; in_wnz
// low only with a zero bank word);
// in_int8 stable while a product or a hand-off is in the pipeline; INT16
// mode: set 1 of the hand-off zero, its zero flags and product register
// unchanged, no set-1 accumulate.
// ----------------------------------------------------------------------------
module lsn_mac_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         in_int8,
    input logic         in_mac,
    input logic [ 15:0] in_value,
    input logic [ 15:0] in_weight,
    input logic         in_wnz,
    input logic [  2:0] in_slot,
    input logic         in_hand,
    input logic [  2:0] in_hand_slot,
    input logic         hand_valid,
    input logic [127:0] hand_data,
    input logic         mul_go,
    input logic [ 15:0] op_a,
    input logic [ 15:0] op_b,
    input logic         mac_s1,
    input logic         hand_s1,
    input logic         mac_s2,
    input logic         hand_s2,
    input logic         mac1_s2,
    input logic [ 31:0] prod1_s2,
    input logic [  6:0] zf0_q,
    input logic [  6:0] zf1_q,
    input logic [  6:0] zf2_q,
    input logic [  6:0] zf3_q
);

  logic [2:0] hand_pipe;  // in_hand delayed, cleared by flush

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_mac |-> in_slot < 3'd7);

  a_hand_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_hand |-> in_hand_slot < 3'd7);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> (&zf0_q) && (&zf1_q) && (&zf2_q) && (&zf3_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_pipe <= 3'b000;
    end else begin
      hand_pipe <= flush ? 3'b000 : {hand_pipe[1:0], in_hand};
    end
  end

  a_hand_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hand_valid == hand_pipe[2]);

  // operand isolation: the partial-product inputs move only with mul_go; the
  // bank's codeword flag in_wnz is low only for a zero word
  a_wnz_zero_word :
  assert property (@(posedge clk) disable iff (!rst_n) in_mac && !in_wnz |-> in_weight == 16'd0);

  a_iso_zero_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) in_mac && !in_wnz && !flush |=> !mac_s1);

  a_iso_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_mac && in_wnz |-> mul_go && op_a == in_value && op_b == in_weight);

  a_iso_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !mul_go |-> $stable(op_a) && $stable(op_b));

  // the mode changes only while the pipeline holds no work
  a_int8_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mac_s1 || hand_s1 || mac_s2 || hand_s2) |-> $stable(
      in_int8
  ));

  // INT16 mode: set 1 hands off zero and holds still
  a_set1_zero :
  assert property (@(posedge clk) disable iff (!rst_n) hand_valid && !$past(
      in_int8
  ) |-> hand_data[127:64] == 64'd0);

  a_set1_still :
  assert property (@(posedge clk) disable iff (!rst_n) !in_int8 && !flush |=> $stable(
      zf2_q
  ) && $stable(
      zf3_q
  ) && $stable(
      prod1_s2
  ));

  a_set1_no_acc :
  assert property (@(posedge clk) disable iff (!rst_n) !in_int8 |-> !mac1_s2);

endmodule

bind lsn_mac lsn_mac_chk u_lsn_mac_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .in_int8     (in_int8),
    .in_mac      (in_mac),
    .in_value    (in_value),
    .in_weight   (in_weight),
    .in_wnz      (in_wnz),
    .in_slot     (in_slot),
    .in_hand     (in_hand),
    .in_hand_slot(in_hand_slot),
    .hand_valid  (hand_valid),
    .hand_data   (hand_data),
    .mul_go      (mul_go),
    .op_a        (op_a),
    .op_b        (op_b),
    .mac_s1      (mac_s1),
    .hand_s1     (hand_s1),
    .mac_s2      (mac_s2),
    .hand_s2     (hand_s2),
    .mac1_s2     (mac1_s2),
    .prod1_s2    (prod1_s2),
    .zf0_q       (zf0_q),
    .zf1_q       (zf1_q),
    .zf2_q       (zf2_q),
    .zf3_q       (zf3_q)
);
