// ----------------------------------------------------------------------------
// tb_safety_errors: error collection of lsn_safety against the safety page.
//
// Reset values and every unmapped address of 0x080..0x1FF; each of the 21
// sources with its enable on and off (status, capture of source, tag and
// address, fault level, fault_abort, irq_fault_ev); the fault latency per
// source, measured in cycles from the event to the fault output, printed
// and checked <= 16 (and against the 3 cycles of the page); faults held
// until the class's bits are cleared; two sources in the same cycle (lowest
// captured) and a later second error (not captured); CE_COUNT saturation
// (the count is preset near 2^32 by a hierarchical deposit, white-box) and
// clear; a random soak of events, enables, W1C writes with random PSTRB and
// reads against the cycle model of safety_env.svh. lsn_safety_chk is bound.
//
// Test body of tb_safety (tb_safety.sv, +test=errors), included after safety_env.svh;
// test_errors() holds the statements of the test.
// ----------------------------------------------------------------------------

bit force_ce_req = 1'b0;
logic [31:0] force_ce_val;
// Preset of the model's CE_COUNT, applied at the edge where the DUT's
// register is forced (see deposit_ce).
// runs only when +test selects this test
always @(posedge clk) if (test_case == "errors" && force_ce_req) m_ce_cnt <= force_ce_val;

task automatic deposit_ce(input logic [31:0] v);
  @(negedge clk);
  force dut.ce_cnt_q = v;
  force_ce_val = v;
  force_ce_req = 1'b1;
  @(posedge clk);
  @(negedge clk);
  release dut.ce_cnt_q;
  force_ce_req = 1'b0;
endtask

task automatic pulse_ev(input logic [ES-1:0] v);
  for (int i = 0; i < ES; i++) err_addr[40*i+:40] <= {$urandom, $urandom};
  layer_tag <= 16'($urandom);
  err_ev <= v;
  @(posedge clk);
  err_ev <= '0;
endtask

task automatic read_all();
  logic [31:0] d;
  logic e;
  for (int a = 'h080; a <= 'h0A0; a += 4) sreg_read(12'(a), d, e);
endtask

task automatic clear_all();
  sreg_write(12'h080, ES_ALL, 4'hF);
endtask

task automatic test_errors();
  logic [31:0] d;
  logic e;
  int lat_ce[ES], lat_ue[ES];
  void'($urandom(32'h5AFE_0001));
  do_reset();
  // ---------------------------------------------------------- reset values
  for (int a = 'h080; a <= 'h154; a += 4) begin
    sreg_read(12'(a), d, e);
    if (!e) begin
      logic [31:0] rv;
      rv = (a == 'h084) ? ((32'd1 << ES) - 1) : (a == 'h100) ? 32'h1 : 32'h0;
      if (d !== rv) fail($sformatf("reset value of 0x%03h: 0x%08h expected 0x%08h", a, d, rv));
    end
  end
  // ---------------------------------------------------------- unmapped addresses
  for (int a = 'h080; a < 'h200; a += 4) begin
    bit mapped;
    mapped = (a <= 'h0A0) || (a == 'h100) || (a >= 'h110 && a <= 'h154);
    sreg_read(12'(a), d, e);
    if (e !== !mapped) fail($sformatf("read 0x%03h slverr %b, mapped %b", a, e, mapped));
    if (!mapped) sreg_write(12'(a), $urandom, 4'hF);
  end
  for (int i = 0; i < 40; i++) begin
    int a;
    a = 'h080 + 4 * $urandom_range(0, 'h5F) + $urandom_range(1, 3);
    sreg_read(12'(a), d, e);
    if (e !== 1'b1) fail($sformatf("read 0x%03h (bits 1:0 set) without slverr", a));
    sreg_write(12'(a), $urandom, 4'($urandom));
  end
  read_all();
  // ---------------------------------------------------------- per source, enable on
  for (int src = 0; src < ES; src++) begin
    longint e_cyc, f_cyc;
    bit is_ce, is_ue;
    is_ce = CE_M[src];
    is_ue = UE_M[src];
    clear_all();
    repeat (4) @(posedge clk);
    e_cyc = cyc + 1;  // the event is sampled at the next edge
    pulse_ev(ES'(1) << src);
    f_cyc = -1;
    for (int t = 0; t < 30; t++) begin
      if (f_cyc < 0 && ((is_ce && fault_ce) || (is_ue && fault_ue))) f_cyc = cyc;
      @(posedge clk);
    end
    if (is_ce || is_ue) begin
      if (f_cyc < 0) fail($sformatf("source %0d: no fault output within 30 cycles", src));
      else begin
        $display("%s: source %2d (%s): event to fault_%s %0d cycles", NAME, src,
                 is_ce ? "CE" : "UE", is_ce ? "ce" : "ue", f_cyc - e_cyc);
        if (f_cyc - e_cyc > 16)
          fail($sformatf("source %0d: fault latency %0d > 16", src, f_cyc - e_cyc));
        if (f_cyc - e_cyc != 3)
          fail($sformatf("source %0d: fault latency %0d, the page gives 3", src, f_cyc - e_cyc));
      end
    end else if (fault_ce || fault_ue) fail($sformatf("layer source %0d drove a fault", src));
    read_all();  // status, capture (source, tag, address), fault status
    // held while set: another 100 cycles, then cleared with the lane of the bit
    repeat (100) @(posedge clk);
    if ((is_ce && !fault_ce) || (is_ue && !fault_ue))
      fail($sformatf("source %0d: fault not held", src));
    sreg_write(12'h080, 32'd1 << src, 4'(1 << (src / 8)));
    repeat (4) @(posedge clk);
    read_all();
    // enable off: nothing happens
    sreg_write(12'h084, ES_ALL & ~(32'd1 << src), 4'hF);
    pulse_ev(ES'(1) << src);
    repeat (8) @(posedge clk);
    if (fault_ce || fault_ue) fail($sformatf("disabled source %0d drove a fault", src));
    read_all();
    sreg_write(12'h084, ES_ALL, 4'hF);
  end
  // W1C with the wrong lane clears nothing
  pulse_ev(ES'(1) << LSN_ES_AXI_RERR);
  repeat (3) @(posedge clk);
  sreg_write(12'h080, ES_ALL, 4'b1011);  // lane 1 (bits 15:8) not written
  read_all();
  clear_all();
  // ---------------------------------------------------------- two sources, one cycle
  for (int i = 0; i < 30; i++) begin
    int a, b;
    a = $urandom_range(0, ES - 1);
    b = $urandom_range(0, ES - 1);
    clear_all();
    repeat (2) @(posedge clk);
    pulse_ev((ES'(1) << a) | (ES'(1) << b));
    repeat (3) @(posedge clk);
    read_all();
    // a second error later is not captured
    pulse_ev(ES'(1) << $urandom_range(0, ES - 1));
    repeat (3) @(posedge clk);
    read_all();
  end
  // an event in the cycle of the clearing write of the last bit
  clear_all();
  pulse_ev(ES'(1) << LSN_ES_PM_CE);
  repeat (3) @(posedge clk);
  fork
    sreg_write(12'h080, 32'd1 << LSN_ES_PM_CE, 4'hF);
    begin
      @(posedge clk);
      pulse_ev(ES'(1) << LSN_ES_KM_UE);  // its E+1 meets the write... (model decides)
    end
  join
  repeat (3) @(posedge clk);
  read_all();
  // ---------------------------------------------------------- CE_COUNT
  clear_all();
  sreg_write(12'h09C, 0, 4'h0);  // any write clears, whatever PSTRB
  read_all();
  deposit_ce(32'hFFFF_FFFD);
  pulse_ev((ES'(1) << LSN_ES_PM_CE) | (ES'(1) << LSN_ES_KM_CE));
  repeat (3) @(posedge clk);
  read_all();
  pulse_ev(CE_M);
  repeat (3) @(posedge clk);
  read_all();
  sreg_read(12'h09C, d, e);
  if (d !== 32'hFFFF_FFFF) fail($sformatf("CE_COUNT not saturated: 0x%08h", d));
  sreg_write(12'h09C, 32'h0, 4'h1);
  read_all();
  // ---------------------------------------------------------- random soak
  for (int it = 0; it < 6000; it++) begin
    int op;
    op = $urandom_range(0, 19);
    if (op < 9) begin
      logic [ES-1:0] v;
      v = '0;
      for (int k = 0; k < $urandom_range(1, 3); k++) v[$urandom_range(0, ES-1)] = 1'b1;
      pulse_ev(v);
    end else if (op < 11) begin
      sreg_write(12'h080, $urandom & ES_ALL, 4'($urandom));
    end else if (op == 11) begin
      sreg_write(12'h084, ($urandom_range(0, 3) == 0) ? $urandom : ES_ALL, 4'($urandom));
    end else if (op == 12) begin
      sreg_write(12'h09C, $urandom, 4'($urandom));
    end else if (op == 13) begin
      sreg_write(12'(12'h080 + 4 * $urandom_range(2, 8)), $urandom, 4'($urandom));  // RO
    end else if (op < 18) begin
      sreg_read(12'(12'h080 + 4 * $urandom_range(0, 8)), d, e);
    end else begin
      repeat ($urandom_range(1, 20)) @(posedge clk);
    end
  end
  read_all();
  finish_test();
endtask
