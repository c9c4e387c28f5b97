// ----------------------------------------------------------------------------
// tb_safety_inject: injection registers of lsn_safety (safety page,
// "Injection routing"; registers page ECC_INJECT, PAR_INJECT).
//
// SINGLE[k] / DOUBLE[k] drive inj_ecc[2k] / inj_ecc[2k+1] and PAR[p] drives
// inj_par[p] as levels. Models of the RAM units answer inj_done /
// inj_par_done after random delays while a request is up. With ONCE a done
// clears the kind's bits at the end of its cycle; without ONCE they stay.
// A register write in the cycle of a done overwrites only its PSTRB lanes.
// Everything is compared cycle by cycle with the model of safety_env.svh,
// plus direct checks of each kind, single and double, with and without ONCE.
//
// Test body of tb_safety (tb_safety.sv, +test=inject), included after safety_env.svh;
// test_inject() holds the statements of the test.
// ----------------------------------------------------------------------------

bit auto_done = 1'b0;
// Unit models: while a request is up, answer done now and then.
// runs only when +test selects this test
always @(posedge clk)
  if (test_case == "inject" && auto_done) begin
    for (int k = 0; k < NINJ; k++)
    inj_done[k] <= auto_done && (inj_ecc[2*k] || inj_ecc[2*k+1]) && ($urandom_range(0, 5) == 0);
    for (int p = 0; p < NPINJ; p++)
    inj_par_done[p] <= auto_done && inj_par[p] && ($urandom_range(0, 5) == 0);
  end

task automatic done_pulse_ecc(input int k);
  inj_done[k] <= 1'b1;
  @(posedge clk);
  inj_done[k] <= 1'b0;
  @(posedge clk);
endtask

task automatic done_pulse_par(input int p);
  inj_par_done[p] <= 1'b1;
  @(posedge clk);
  inj_par_done[p] <= 1'b0;
  @(posedge clk);
endtask

task automatic test_inject();
  logic [31:0] d;
  logic e;
  void'($urandom(32'h5AFE_0002));
  do_reset();
  // ---------------------------------------------------------- directed, per kind
  for (int k = 0; k < NINJ; k++) begin
    for (int dbl = 0; dbl < 2; dbl++) begin
      for (int once = 0; once < 2; once++) begin
        logic [31:0] v;
        v = (32'(once) << 16) | (dbl ? (32'd1 << (8 + k)) : (32'd1 << k));
        sreg_write(12'h094, v, 4'hF);
        if (inj_ecc !== (10'(1) << (2 * k + dbl)))
          fail($sformatf("kind %0d dbl %0d: inj_ecc=%b", k, dbl, inj_ecc));
        done_pulse_ecc(k);
        if (once && inj_ecc !== '0) fail($sformatf("kind %0d: ONCE not cleared by inj_done", k));
        if (!once && inj_ecc === '0) fail($sformatf("kind %0d: cleared without ONCE", k));
        // a done of another kind does not touch this one
        if (!once) begin
          done_pulse_ecc((k + 1) % NINJ);
          if (inj_ecc === '0) fail($sformatf("kind %0d cleared by another kind's done", k));
        end
        sreg_read(12'h094, d, e);
        sreg_write(12'h094, 0, 4'hF);
      end
    end
  end
  for (int p = 0; p < NPINJ; p++) begin
    for (int once = 0; once < 2; once++) begin
      sreg_write(12'h098, (32'(once) << 16) | (32'd1 << p), 4'hF);
      if (inj_par !== (3'(1) << p)) fail($sformatf("par %0d: inj_par=%b", p, inj_par));
      done_pulse_par(p);
      if (once && inj_par !== '0) fail($sformatf("par %0d: ONCE not cleared", p));
      if (!once && inj_par === '0) fail($sformatf("par %0d: cleared without ONCE", p));
      sreg_read(12'h098, d, e);
      sreg_write(12'h098, 0, 4'hF);
    end
  end
  // write in the same cycle as a done: written lanes win, others get the clear
  sreg_write(12'h094, 32'h0001_7F7F, 4'hF);  // every kind, single and double
  fork
    sreg_write(12'h094, 32'h0001_0003, 4'b0101);  // lane 0 written, lane 1 not
    begin
      inj_done <= '1;
      @(posedge clk);
      inj_done <= '0;
    end
  join
  sreg_read(12'h094, d, e);
  sreg_write(12'h094, 0, 4'hF);
  // ---------------------------------------------------------- random
  auto_done = 1'b1;
  for (int it = 0; it < 3000; it++) begin
    case ($urandom_range(
        0, 5
    ))
      0, 1: sreg_write(12'h094, $urandom, 4'($urandom));
      2: sreg_write(12'h098, $urandom, 4'($urandom));
      3: sreg_read(12'h094, d, e);
      4: sreg_read(12'h098, d, e);
      default: repeat ($urandom_range(1, 12)) @(posedge clk);
    endcase
  end
  auto_done = 1'b0;
  @(posedge clk);
  inj_done <= '0;
  inj_par_done <= '0;
  finish_test();
endtask
