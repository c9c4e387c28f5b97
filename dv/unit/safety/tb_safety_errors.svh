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
// reads against the cycle model of safety_env.svh. fault_pend per source: a
// CE or UE source enabled, high in E, E+1 and E+2; disabled, never; a
// layer-class source, enabled or disabled, never; a clearing write in W raises
// it in W+1 only when a fault level falls. Directed cases: enabled and disabled
// layer-class events with a fault level high, disabled CE and UE events alone,
// together and with an enabled layer-class event; an ERR_ENABLE write in W that
// disables or enables a CE or UE source, with its event in W (the old enable
// holds) or in W+1 (the new one); ERR_ENABLE written by byte lanes (each lane
// alone, all but one, none), pend_en checked against the written value read
// back and events of the lane's sources. pend_en is compared with ERR_ENABLE's
// CE and UE bits every cycle (safety_env.svh). The soak must see each of
// fault_pend's terms alone high, and disabled CE or UE events with fault_pend
// low. lsn_safety_chk is bound.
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

// fault_pend record: one entry per cycle, the values before each edge
bit fp_rec = 1'b0;
logic fp_pend[$], fp_ev[$], fp_wr[$];
// soak: cycles with fault_pend high by its only term, and cycles with a disabled
// CE or UE event at the inputs while the model's fault_pend is low
bit fp_count = 1'b0;
int fp_n_sel = 0, fp_n_rec = 0, fp_n_pulse = 0, fp_n_lvl = 0, fp_n_dis = 0;

// runs only when +test selects this test
always @(posedge clk)
  if (test_case == "errors") begin
    if (fp_rec) begin
      fp_pend.push_back(fault_pend);
      fp_ev.push_back(|err_ev);
      fp_wr.push_back(sreg_wr && sreg_addr == 12'h080);
    end
    if (fp_count && fault_pend) begin
      logic t_sel, t_rec, t_pulse, t_lvl;
      t_sel   = |m_pend_ev;
      t_rec   = |(m_ev_s1 & FLT_M);
      t_pulse = m_fault_abort || m_irq_fault;
      t_lvl   = (m_fault_ce != |(m_status & CE_M)) || (m_fault_ue != |(m_status & UE_M));
      if (t_sel && !t_rec && !t_pulse && !t_lvl) fp_n_sel++;
      if (!t_sel && t_rec && !t_pulse && !t_lvl) fp_n_rec++;
      if (!t_sel && !t_rec && t_pulse && !t_lvl) fp_n_pulse++;
      if (!t_sel && !t_rec && !t_pulse && t_lvl) fp_n_lvl++;
    end
    if (fp_count && !m_fault_pend && |(err_ev & FLT_M & ~m_en)) fp_n_dis++;
  end

task automatic fp_start();
  fp_pend.delete();
  fp_ev.delete();
  fp_wr.delete();
  fp_rec = 1'b1;
endtask

// fault_pend from the cycle before the first recorded event (or clearing
// write) on: exp[k] is the expected value k-1 cycles after it.
task automatic fp_check(input string what, input bit is_write, input logic [4:0] exp);
  int e;
  int n;
  fp_rec = 1'b0;
  e = -1;
  n = fp_pend.size();
  for (int i = 0; i < n; i++) if (e < 0 && (is_write ? fp_wr[i] : fp_ev[i])) e = i;
  if (e < 1 || e + 3 >= n) begin
    fail($sformatf("fault_pend, %s: the %s was not recorded", what, is_write ? "write" : "event"));
    return;
  end
  for (int k = 0; k < 5; k++)
    if (fp_pend[e-1+k] !== exp[k])
      fail($sformatf(
           "fault_pend, %s: %b %0d cycle(s) after it, expected %b",
           what,
           fp_pend[e-1+k],
           k - 1,
           exp[k]
           ));
endtask

// fault_pend expectations, exp[k] for k-1 cycles after the event (E-1 .. E+3)
localparam logic [4:0] FP_ENABLED = 5'b01110;  // a CE/UE event, enabled: E, E+1, E+2
// a CE/UE event, disabled, or a layer-class event (no fault level changes): never
localparam logic [4:0] FP_NEVER = 5'b00000;

// One event (or set of events) v from a random cycle with ERR_ENABLE as it is;
// fault_pend from E-1 to E+3 must be exp.
task automatic fp_event(input string what, input logic [ES-1:0] v, input logic [4:0] exp);
  fp_start();
  repeat ($urandom_range(1, 3)) @(posedge clk);
  pulse_ev(v);
  repeat (6) @(posedge clk);
  fp_check(what, 1'b0, exp);
endtask

// One event (or set of events) v from a random cycle, with ERR_ENABLE = en
// while it goes through; fault_pend from E-1 to E+3 must be exp. ERR_ENABLE is
// all ones again afterwards.
task automatic fp_case(input string what, input logic [ES-1:0] v, input logic [ES-1:0] en,
                       input logic [4:0] exp);
  if (en != ES'(ES_ALL)) begin
    sreg_write(12'h084, 32'(en), 4'hF);
    repeat (2) @(posedge clk);
  end
  fp_event(what, v, exp);
  if (en != ES'(ES_ALL)) sreg_write(12'h084, ES_ALL, 4'hF);
endtask

// An ERR_ENABLE write in a cycle W from a random cycle, with ERR_ENABLE = en0 before
// it, and the events v in W + dly: dly 0 meets the write (the old enables hold for
// it), dly 1 comes in the first cycle with the written enables. fault_pend from E-1
// to E+3 must be exp. ERR_ENABLE is all ones again afterwards.
task automatic fp_wr_case(input string what, input logic [ES-1:0] v, input logic [ES-1:0] en0,
                          input logic [31:0] wdata, input logic [3:0] strb, input int dly,
                          input logic [4:0] exp);
  sreg_write(12'h084, 32'(en0), 4'hF);
  repeat (2) @(posedge clk);
  fp_start();
  repeat ($urandom_range(1, 3)) @(posedge clk);
  fork
    sreg_write(12'h084, wdata, strb);
    begin
      repeat (dly) @(posedge clk);
      pulse_ev(v);
    end
  join
  repeat (6) @(posedge clk);
  fp_check(what, 1'b0, exp);
  sreg_write(12'h084, ES_ALL, 4'hF);
endtask

// ERR_ENABLE written with PSTRB strb and data wdata from all ones: pend_en must then
// equal the value read back from ERR_ENABLE with the CE and UE mask, and the value
// the written lanes give; then the CE and UE sources of the lanes written with 0
// (disabled) never raise fault_pend and those of the other lanes (enabled) do in E,
// E+1 and E+2.
task automatic fp_lane_case(input logic [31:0] wdata, input logic [3:0] strb);
  logic [31:0] d, bm;
  logic e;
  logic [ES-1:0] en, off, on;
  bm = bmask(strb);
  en = ES'((ES_ALL & ~bm) | (wdata & bm));
  clear_all();
  repeat (4) @(posedge clk);
  sreg_write(12'h084, wdata, strb);
  sreg_read(12'h084, d, e);
  if (e || d !== 32'(en))
    fail($sformatf(
         "ERR_ENABLE written 0x%08h with PSTRB %b: reads 0x%08h slverr %b, expected 0x%08h",
         wdata,
         strb,
         d,
         e,
         32'(en)
         ));
  if (pend_en !== (ES'(d) & FLT_M) || pend_en !== (en & FLT_M))
    fail($sformatf(
         "ERR_ENABLE written 0x%08h with PSTRB %b: pend_en 0x%06h, ERR_ENABLE reads 0x%08h",
         wdata,
         strb,
         pend_en,
         d
         ));
  off = ~en & FLT_M;
  on  = en & FLT_M;
  if (off != '0)
    fp_event($sformatf("CE/UE sources 0x%06h disabled by PSTRB %b", off, strb), off, FP_NEVER);
  if (on != '0)
    fp_event($sformatf("CE/UE sources 0x%06h left enabled by PSTRB %b", on, strb), on, FP_ENABLED);
  sreg_write(12'h084, ES_ALL, 4'hF);
  clear_all();
  repeat (4) @(posedge clk);
endtask

// the lowest source of a class mask
function automatic int first_of(input logic [ES-1:0] m);
  for (int i = 0; i < ES; i++) if (m[i]) return i;
  return -1;
endfunction

task automatic test_fault_pend();
  int lyr, lyr2, ce, ue;
  for (int src = 0; src < ES; src++) begin
    bit flt;
    int o;
    flt = CE_M[src] || UE_M[src];
    if (flt == (LSN_ES_LAYER_MASK[src] == 1'b1))
      fail($sformatf("source %0d: in the layer class and a fault class, or in neither", src));
    // another source of the same class (CE, UE or layer)
    o = src;
    for (int i = 0; i < ES; i++)
    if (i != src && CE_M[i] == CE_M[src] && UE_M[i] == UE_M[src]) o = i;
    // ---------------- enable on, status empty: E, E+1, E+2 for a fault class; never for a layer
    clear_all();
    repeat (4) @(posedge clk);
    fp_case($sformatf("source %0d enabled", src), ES'(1) << src, ES'(ES_ALL),
            flt ? FP_ENABLED : FP_NEVER);
    // ---------------- enable on, the class's level already high: the same (pulse in E+2)
    fp_case($sformatf("source %0d enabled, status set", src), ES'(1) << src, ES'(ES_ALL),
            flt ? FP_ENABLED : FP_NEVER);
    // ---------------- a clear of another bit of the class: the level stays
    if (o == src) fail($sformatf("fault_pend: source %0d has no other source of its class", src));
    pulse_ev(ES'(1) << o);
    repeat (5) @(posedge clk);
    fp_start();
    @(posedge clk);
    sreg_write(12'h080, 32'd1 << o, 4'hF);
    repeat (4) @(posedge clk);
    fp_check($sformatf("clear of source %0d, source %0d still set", o, src), 1'b1, 5'b00000);
    // ---------------- the clear of the last bit of the class: high in W+1 for a fault class
    fp_start();
    @(posedge clk);
    sreg_write(12'h080, 32'd1 << src, 4'hF);
    repeat (4) @(posedge clk);
    fp_check($sformatf("clear of source %0d", src), 1'b1, {2'b00, flt, 2'b00});
    // ---------------- enable off: never, for every class
    fp_case($sformatf("source %0d disabled", src), ES'(1) << src, ES'(ES_ALL & ~(32'd1 << src)),
            FP_NEVER);
  end
  // ---------------------------------------------------------- directed cases
  lyr  = first_of(ES'(LSN_ES_LAYER_MASK));
  lyr2 = -1;
  for (int i = ES - 1; i >= 0; i--) if (LSN_ES_LAYER_MASK[i] && i != lyr) lyr2 = i;
  ce = first_of(CE_M);
  ue = first_of(UE_M);
  clear_all();
  repeat (4) @(posedge clk);
  // a layer-class event, enabled and disabled, with both fault levels high and settled
  pulse_ev((ES'(1) << ce) | (ES'(1) << ue));
  repeat (6) @(posedge clk);
  if (!fault_ce || !fault_ue)
    fail("fault_pend cases: fault levels not high before the layer cases");
  fp_case($sformatf("layer source %0d enabled, fault levels high", lyr), ES'(1) << lyr, ES'(ES_ALL),
          FP_NEVER);
  fp_case($sformatf("layer source %0d disabled, fault levels high", lyr2), ES'(1) << lyr2,
          ES'(ES_ALL & ~(32'd1 << lyr2)), FP_NEVER);
  fp_case("two layer sources, one enabled, one disabled, fault levels high",
          (ES'(1) << lyr) | (ES'(1) << lyr2), ES'(ES_ALL & ~(32'd1 << lyr2)), FP_NEVER);
  read_all();  // the enabled layer source's status bit is set, the disabled one's is not
  // disabled CE and UE events with the levels settled low: never, alone and together, also
  // with an enabled layer-class event in the same cycle
  clear_all();
  repeat (4) @(posedge clk);
  fp_case($sformatf("CE source %0d disabled", ce), ES'(1) << ce, ES'(ES_ALL) & ~CE_M, FP_NEVER);
  fp_case($sformatf("UE source %0d disabled", ue), ES'(1) << ue, ES'(ES_ALL) & ~UE_M, FP_NEVER);
  fp_case("every CE and UE source at once, all disabled", CE_M | UE_M, ~(CE_M | UE_M), FP_NEVER);
  fp_case($sformatf("CE %0d and UE %0d disabled, layer %0d enabled", ce, ue, lyr),
          (ES'(1) << ce) | (ES'(1) << ue) | (ES'(1) << lyr), ~(CE_M | UE_M), FP_NEVER);
  fp_case("every layer-class source, enabled", ES'(LSN_ES_LAYER_MASK), ES'(ES_ALL), FP_NEVER);
  fp_case("every layer-class source, disabled", ES'(LSN_ES_LAYER_MASK), ~ES'(LSN_ES_LAYER_MASK),
          FP_NEVER);
  read_all();  // nothing recorded by the disabled CE/UE events, no fault level
  if (fault_ce || fault_ue) fail("fault_pend cases: a disabled CE/UE event drove a fault level");
  clear_all();
  repeat (4) @(posedge clk);
  // an ERR_ENABLE write in W: an event in W takes the old enable, an event in W+1 the new one
  for (int i = 0; i < 2; i++) begin
    int s;
    logic [ES-1:0] b;
    s = (i == 0) ? ce : ue;
    b = ES'(1) << s;
    fp_wr_case($sformatf("source %0d disabled by a write in the event cycle", s), b, ES'(ES_ALL),
               ES_ALL & ~(32'd1 << s), 4'hF, 0, FP_ENABLED);
    fp_wr_case($sformatf("source %0d disabled by a write in the cycle before", s), b, ES'(ES_ALL),
               ES_ALL & ~(32'd1 << s), 4'hF, 1, FP_NEVER);
    fp_wr_case($sformatf("source %0d enabled by a write in the event cycle", s), b, ~b, ES_ALL,
               4'hF, 0, FP_NEVER);
    fp_wr_case($sformatf("source %0d enabled by a write in the cycle before", s), b, ~b, ES_ALL,
               4'hF, 1, FP_ENABLED);
    // the lane of the source alone, with data that would disable every source
    fp_wr_case($sformatf("source %0d disabled by its lane alone, write in the cycle before", s), b,
               ES'(ES_ALL), 32'd0, 4'(1 << (s / 8)), 1, FP_NEVER);
    fp_wr_case($sformatf("source %0d kept by the other lanes, write in the cycle before", s), b,
               ES'(ES_ALL), 32'd0, ~4'(1 << (s / 8)), 1, FP_ENABLED);
  end
  // ERR_ENABLE by byte lanes: each lane alone, all lanes but one, no lane
  for (int l = 0; l < 4; l++) begin
    fp_lane_case(32'd0, 4'(1 << l));
    fp_lane_case(32'd0, ~4'(1 << l));
    fp_lane_case($urandom, 4'(1 << l));
  end
  fp_lane_case(32'd0, 4'h0);
  fp_lane_case(32'd0, 4'hF);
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
  // ---------------------------------------------------------- fault_pend
  test_fault_pend();
  // ---------------------------------------------------------- random soak
  fp_count = 1'b1;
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
  fp_count = 1'b0;
  $display("%s: soak: fault_pend high by one term alone: %0d select, %0d record, %0d %s, %0d %s",
           NAME, fp_n_sel, fp_n_rec, fp_n_pulse, "pulse", fp_n_lvl, "level");
  $display("%s: soak: %0d cycles with a disabled CE/UE event and fault_pend expected low", NAME,
           fp_n_dis);
  if (fp_n_sel < 20 || fp_n_rec < 20 || fp_n_pulse < 20 || fp_n_lvl < 20)
    fail("soak: fault_pend was not seen high at least 20 times for each term alone");
  if (fp_n_dis < 20)
    fail("soak: fewer than 20 cycles with a disabled CE/UE event and fault_pend expected low");
  read_all();
  finish_test();
endtask
