// ----------------------------------------------------------------------------
// lsn_test_directed: runs a Python layer case. Loads the memory image given
// by +mem=<file>, runs the chain from +head=<hex> (chain-head descriptor),
// checks it with the scoreboard against the SystemVerilog model, and dumps
// every descriptor and every pass's output region (its whole group stride)
// to +dump=<file> in the memory-image format for tests/cases/check_case.py,
// preceded by comment lines with the nine performance counters after the
// chain ("#perf <name> <value>", PERF_CTRL.SNAPSHOT) and the AXI memory
// model's counts ("#axi n_r|n_w|n_ar|n_aw <value>", "#axi chain_bus_cycles"
// from the doorbell to the interrupt). Memory-model plusargs of the case
// (run_top.py takes them from the case's JSON): +rd_latency=<bus cycles>,
// +p_rvalid=<%>, +p_wready=<%>, and a slow input range +slow_lo=<hex>
// +slow_hi=<hex> +slow_latency=<bus cycles> +slow_p_rvalid=<%>.
// ----------------------------------------------------------------------------
class lsn_test_directed extends lsn_test_base;
  longint unsigned perf[9];

  static function string perf_name(int i);
    case (i)
      0: return "BUSY";
      1: return "MAC_ACTIVE";
      2: return "STALL_INPUT";
      3: return "STALL_OUTPUT";
      4: return "STALL_KERNEL";
      5: return "STALL_BARRIER";
      6: return "ZERO_SKIP";
      7: return "RD_BEATS";
      default: return "WR_BEATS";
    endcase
  endfunction

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  // Every counter's shadow after one SNAPSHOT (registers page: BUSY_LO at
  // 0x110, each counter 8 bytes on, LO then HI).
  task automatic read_perf();
    bit [31:0] lo, hi;
    env.apb.wr(LSN_R_PERF_CTRL,
               (32'h1 << LSN_F_PERF_CTRL_ENABLE) | (32'h1 << LSN_F_PERF_CTRL_SNAPSHOT));
    for (int i = 0; i < 9; i++) begin
      env.apb.rd(LSN_R_PERF_BUSY_LO + 12'(8 * i), lo);
      env.apb.rd(LSN_R_PERF_BUSY_HI + 12'(8 * i), hi);
      perf[i] = {hi, lo};
    end
  endtask

  // Memory-model settings of the case, from plusargs.
  function void bench_settings();
    int unsigned v, lat, pct;
    bit [39:0] lo, hi;
    if ($value$plusargs("rd_latency=%d", v)) env.mem.rd_latency = v;
    if ($value$plusargs("p_rvalid=%d", v)) env.mem.p_rvalid = v;
    if ($value$plusargs("p_wready=%d", v)) env.mem.p_wready = v;
    if ($value$plusargs("slow_lo=%h", lo) && $value$plusargs("slow_hi=%h", hi) &&
        $value$plusargs("slow_latency=%d", lat) && $value$plusargs("slow_p_rvalid=%d", pct)) begin
      env.mem.add_rd_slow(lo, hi, lat, pct);
      $display("[%s] slow input range %010h..%010h: latency %0d, RVALID %0d%%", name, lo, hi,
               lat, pct);
    end
    $display("[%s] memory model: read latency %0d, RVALID %0d%%, WREADY %0d%%", name,
             env.mem.rd_latency, env.mem.p_rvalid, env.mem.p_wready);
  endfunction

  task run();
    string mem_path, dump_path;
    bit [39:0] head = 40'h0;
    longint unsigned budget = 20000;
    int n;
    bit ok;
    if (!$value$plusargs("mem=%s", mem_path)) begin
      fail("no +mem=<image> given");
      return;
    end
    if (!$value$plusargs("head=%h", head)) begin
      fail("no +head=<hex> given");
      return;
    end
    env.start();
    env.init();
    env.mem.rd_latency = 40;
    env.mem.p_arready = 80;
    env.mem.p_rvalid = 85;
    env.mem.p_awready = 80;
    env.mem.p_wready = 85;
    env.mem.p_bvalid = 80;
    bench_settings();
    n = env.mem.load_image(mem_path);
    if (n <= 0) begin
      fail($sformatf("memory image %s missing or unreadable", mem_path));
      return;
    end
    env.sb.predict(env.snapshot(), head);
    foreach (env.sb.res[i]) begin
      lsn_ref_desc d = env.sb.res[i].desc;
      budget += 4 * longint'(d.h) * d.w * d.nin * d.kh * d.kw * d.npass + 64 * d.nout * d.nin *
          d.kh * d.kw / LSN_BEAT_WORDS + 200 * d.h * d.npass;
    end
    env.mem.clear_counters();
    env.kick(head);
    env.finish_chain(budget, ok);
    if (ok) env.check_chain();
    begin
      // Performance counters of the whole chain (enabled from reset): busy core
      // cycles and MAC-block products; the fraction is over busy cycles,
      // kernel and input loads included.
      longint unsigned busy, mac;
      read_perf();
      busy = perf[0];
      mac  = perf[1];
      $display("[%s] busy %0d core cycles, %0d MAC-block products, MAC-active %.2f%% of busy cycles",
               name, busy, mac, (busy == 0) ? 0.0 : 100.0 * real'(mac) / (real'(busy) * LSN_M));
      for (int i = 2; i < 9; i++) $display("[%s]   %s %0d", name, perf_name(i), perf[i]);
    end
    if ($value$plusargs("dump=%s", dump_path)) begin
      int fd = $fopen(dump_path, "w");
      if (fd == 0) fail($sformatf("cannot write %s", dump_path));
      else begin
        for (int i = 0; i < 9; i++) $fdisplay(fd, "#perf %s %0d", perf_name(i), perf[i]);
        $fdisplay(fd, "#axi n_r %0d", env.mem.n_r);
        $fdisplay(fd, "#axi n_w %0d", env.mem.n_w);
        $fdisplay(fd, "#axi n_ar %0d", env.mem.n_ar);
        $fdisplay(fd, "#axi n_aw %0d", env.mem.n_aw);
        if (ok) $fdisplay(fd, "#axi chain_bus_cycles %0d", env.t_irq - env.t_kick);
        foreach (env.sb.res[i]) begin
          lsn_ref_desc d = env.sb.res[i].desc;
          env.mem.dump_region(fd, env.sb.res[i].desc_addr, LSN_DESC_BYTES);
          for (int p = 0; p < d.npass; p++)
          env.mem.dump_region(fd, d.pass_out_base(p), d.out_stride);
        end
        $fclose(fd);
        $display("[%s] dumped %0d layer(s) to %s", name, env.sb.res.size(), dump_path);
      end
    end
  endtask
endclass
