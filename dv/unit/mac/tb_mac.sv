// ----------------------------------------------------------------------------
// tb_mac: vector bench of lsn_mac (the MAC array page).
//
// Reads one vector per cycle from +vectors (written by dv/unit/mac/run_mac.py
// from its model of the MAC array page): inputs rst_n, flush, in_int8,
// in_mac, in_value, in_weight, in_orow, in_slot, in_hand, in_hand_slot and the
// expected hand_valid / hand_data (128 bits: {set 1 row 1, set 1 row 0, set 0
// row 1, set 0 row 0}) visible in that cycle. Inputs change after the falling
// edge; outputs are compared just after it, before the new inputs act.
// hand_data is compared only when hand_valid is expected.
// Probes (signals the MAC page names): the multiplier operands op_a / op_b
// equal in_value / in_weight in a cycle with a product on a non-zero bank word
// and keep the previous cycle's value in every other cycle (operand
// isolation); in INT16 mode the set-1 state holds still: the product register
// prod1_s2, the accumulators acc2_q / acc3_q and the zero flags zf2_q / zf3_q
// (register names of the MAC page).
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_mac;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         flush = 1'b0;
  logic         in_int8 = 1'b0;
  logic         in_mac = 1'b0;
  logic [ 15:0] in_value = '0;
  logic [ 15:0] in_weight = '0;
  logic         in_orow = 1'b0;
  logic [  2:0] in_slot = '0;
  logic         in_hand = 1'b0;
  logic [  2:0] in_hand_slot = '0;
  logic         hand_valid;
  logic [127:0] hand_data;

  lsn_mac dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_int8     (in_int8),
      .in_mac      (in_mac),
      .in_value    (in_value),
      .in_weight   (in_weight),
      .in_wnz      (in_weight != 16'd0),
      .in_orow     (in_orow),
      .in_slot     (in_slot),
      .in_hand     (in_hand),
      .in_hand_slot(in_hand_slot),
      .hand_valid  (hand_valid),
      .hand_data   (hand_data)
  );

  always #5 clk = ~clk;

  string vpath;
  string name;
  int fd;
  int ncycles;
  int errors = 0;
  int hands = 0;
  int hands8 = 0;
  int iso_checks = 0;
  int hold_checks = 0;
  int cyc;
  logic [3:0] v_rst, v_flush, v_int8, v_mac, v_orow, v_slot, v_hand, v_hslot, e_hv;
  logic [15:0] v_value, v_weight;
  logic [127:0] e_hd;
  // probe state: operands and prod1_s2 of the cycle before (sampled 2 ns after the
  // falling edge, with that cycle's inputs applied), INT16 cycles in a row
  logic [15:0] prev_a, prev_b;
  logic [31:0] prev_p1;
  logic [31:0] prev_acc2[7];
  logic [31:0] prev_acc3[7];
  logic [6:0] prev_zf2, prev_zf3;
  bit prev_ok = 0;
  int int16_run = 0;

  task automatic report(input string msg);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cyc, msg);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vpath)) $fatal(1, "TEST FAILED tb_mac: no +vectors");
    if (!$value$plusargs("ncycles=%d", ncycles)) ncycles = 0;
    if (!$value$plusargs("name=%s", name)) name = "mac";
    fd = $fopen(vpath, "r");
    if (fd == 0) $fatal(1, "TEST FAILED %s: cannot open %s", name, vpath);
    for (cyc = 0; cyc < ncycles; cyc++) begin
      @(negedge clk);
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h",
              v_rst,
              v_flush,
              v_int8,
              v_mac,
              v_value,
              v_weight,
              v_orow,
              v_slot,
              v_hand,
              v_hslot,
              e_hv,
              e_hd
          ) != 12) begin
        $display("TEST FAILED %s: vector file ends at cycle %0d", name, cyc);
        $finish;
      end
      #1;
      if (hand_valid !== e_hv[0]) begin
        report($sformatf("hand_valid expected %0d got %0d", e_hv[0], hand_valid));
      end else if (e_hv[0] && hand_data !== e_hd) begin
        report($sformatf("hand_data expected %032h got %032h", e_hd, hand_data));
      end
      hands += int'(e_hv[0]);
      hands8 += int'(e_hv[0] && e_hd[127:64] != '0);
      rst_n        = v_rst[0];
      flush        = v_flush[0];
      in_int8      = v_int8[0];
      in_mac       = v_mac[0];
      in_value     = v_value;
      in_weight    = v_weight;
      in_orow      = v_orow[0];
      in_slot      = v_slot[2:0];
      in_hand      = v_hand[0];
      in_hand_slot = v_hslot[2:0];
      #1;
      // operand isolation: go = in_mac & (in_weight != 0)
      if (rst_n && prev_ok) begin
        if (in_mac && in_weight != 16'h0000) begin
          if (dut.op_a !== in_value || dut.op_b !== in_weight)
            report($sformatf(
                   "product cycle: op_a %04h op_b %04h, expected %04h %04h",
                   dut.op_a,
                   dut.op_b,
                   in_value,
                   in_weight
                   ));
        end else begin
          iso_checks++;
          if (dut.op_a !== prev_a || dut.op_b !== prev_b)
            report($sformatf(
                   "no product on a non-zero word: op_a %04h op_b %04h moved from %04h %04h",
                   dut.op_a,
                   dut.op_b,
                   prev_a,
                   prev_b
                   ));
        end
      end
      // INT16 mode: the set-1 product register holds still
      if (rst_n && prev_ok && int16_run >= 3) begin
        hold_checks++;
        if (dut.prod1_s2 !== prev_p1)
          report($sformatf("INT16 mode: prod1_s2 changed from %08h to %08h", prev_p1, dut.prod1_s2
                 ));
        if (dut.zf2_q !== prev_zf2 || dut.zf3_q !== prev_zf3)
          report($sformatf(
                 "INT16 mode: set-1 zero flags changed from %07b %07b to %07b %07b",
                 prev_zf2,
                 prev_zf3,
                 dut.zf2_q,
                 dut.zf3_q
                 ));
        for (int k = 0; k < 7; k++)
        if (dut.acc2_q[k] !== prev_acc2[k] || dut.acc3_q[k] !== prev_acc3[k])
          report($sformatf("INT16 mode: set-1 accumulator of slot %0d changed", k));
      end
      prev_a   = dut.op_a;
      prev_b   = dut.op_b;
      prev_p1  = dut.prod1_s2;
      prev_zf2 = dut.zf2_q;
      prev_zf3 = dut.zf3_q;
      for (int k = 0; k < 7; k++) begin
        prev_acc2[k] = dut.acc2_q[k];
        prev_acc3[k] = dut.acc3_q[k];
      end
      prev_ok   = rst_n;
      int16_run = in_int8 ? 0 : int16_run + 1;
    end
    $fclose(fd);
    $display("%0d cycles, %0d hand-offs (%0d with set 1 non-zero), %0d isolation and %0d INT16 %s",
             cyc, hands, hands8, iso_checks, hold_checks, "hold checks");
    if (errors == 0 && hands > 0)
      $display("TEST PASSED %s (%0d cycles, %0d hand-offs)", name, cyc, hands);
    else $display("TEST FAILED %s: %0d mismatches, %0d hand-offs", name, errors, hands);
    $finish;
  end

endmodule
