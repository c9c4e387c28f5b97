// ----------------------------------------------------------------------------
// lsn_test_kfmt: kernel blob format errors through lsn_npu (kernel memory
// page, Format errors; safety page, source KFORMAT; sequencer page, Kernel
// passes), one per run, the scenario from the test name top_kfmt_<scenario>:
//   padb   INT16 WCOMP layer with an odd chunk count per pass (3 input maps
//          3x3, 8 maps per pass): in the last segment of pass 0 a set map
//          bit of 7:0 moved to 15:8 (same value count): check PADB at the
//          map word
//   padv   INT8 WCOMP layer: the pad byte of a segment with an odd count of
//          pass 1 set: PADV at that value word
//   padw   WCOMP layer whose pass 0 ends in padding words: one of them not
//          zero: PADW at the lowest such word
//   past   WCOMP layer of two passes, KERNEL_BYTES (and DESC_CRC) rewritten to
//          end 32 bytes or more inside pass 1's part: PAST at KERNEL_BASE +
//          KERNEL_BYTES rounded down to 16
//   short  WCOMP layer, KERNEL_BYTES 48 bytes past the blob: SHORT at the
//          blob's end
//   ovr    WCOMP layer of two passes (INT16, two chunks per tap): the last
//          segment map of pass 1 gets clear bits set, no value added, so that
//          its values run past the part's end, which is the blob's end and
//          KERNEL_BYTES (kernel memory page, Overrun of a compressed part):
//          PAST at KERNEL_BASE + KERNEL_BYTES rounded down to 16, no
//          watchdog
// The model (lsn_ref_kernel) must predict LSN_ST_KFORMAT_ERR at the same
// address. Checked (lsn_test_err_base): ERR_STATUS with only KFORMAT, ERR_FIRST
// (source, tag) and ERR_FIRST_ADDR, no CE_COUNT, no fault output, the
// interrupt, IRQ_STATUS ERROR, CHAIN_DONE and LAYER_DONE, the status written
// back with the layer error (scoreboard), then the clear and a good layer.
// ----------------------------------------------------------------------------
class lsn_test_kfmt extends lsn_test_kpath_base;
  localparam bit [39:0] BASE = 40'h45_0000_0000;
  localparam bit [39:0] BASE_OK = 40'h4E_0000_0000;
  localparam bit [31:0] IRQ_LE_END = IRQ_E | IRQ_C | IRQ_L;

  lsn_chain_seq ch;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    ch = new();
  endfunction

  local task automatic load_one(lsn_layer_cfg l);
    ch.set_single(l);
    $display("[%s] %s", name, ch.sprint());
    env.load_chain(ch, BASE);
  endtask

  // Predicts the loaded (and corrupted) chain, runs it and checks the error.
  local task automatic run_err(lsn_layer_cfg l, bit [39:0] addr, string kind);
    lsn_ref_layer_result r;
    bit [31:0] wb, irq_acc;
    bit ok;
    env.sb.predict(env.snapshot(), env.bld.head);
    r = env.sb.last_layer();
    if (r == null || r.status != LSN_ST_KFORMAT_ERR || r.err_addr != addr) begin
      fail($sformatf(
           "the model predicts %s, expected %s (code %02h) at %010h",
           (r == null) ? "nothing" : r.sprint(),
           kind,
           LSN_ST_KFORMAT_ERR,
           addr
           ));
      return;
    end
    $display("[%s] %s expected at %010h (model: %s)", name, kind, addr, r.err_msg);
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    reset_probe();
    probe_clear();
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    end_chain(env.chain_budget(ch), irq_acc, ok);
    if (!ok) return;
    if (kprb_kf != 1) fail($sformatf("%0d kf_ev pulses at the loader, expected one", kprb_kf));
    check_safety(LSN_ES_KFORMAT, '0, l.tag, addr, -1);
    check_end(END_LAYER_ERR, irq_acc, IRQ_LE_END, l.tag, env.bld.head, wb);
  endtask

  local function bit [15:0] rd16(bit [39:0] a);
    return {env.mem.read8(a + 40'd1), env.mem.read8(a)};
  endfunction

  local function void wr16(bit [39:0] a, bit [15:0] v);
    env.mem.write8(a, v[7:0]);
    env.mem.write8(a + 40'd1, v[15:8]);
  endfunction

  local task automatic sc_padb();
    for (int attempt = 0; attempt < 10; attempt++) begin
      lsn_layer_cfg l = mk(8, 8, 3, 3, 3, 16, 8, 0, 2, 1'b1, 50);
      bit [39:0] maps[$], lo, hi, se, a;
      int cnts[$];
      bit [15:0] m;
      int b = -1;
      load_one(l);
      wc_segments(l, 0, 0, maps, cnts, lo, hi, se);
      a = maps[$];
      m = rd16(a);
      for (int i = 0; i < 8; i++) if (m[i]) b = i;
      if ((l.nin * l.kh * l.kw) % 2 == 0 || b < 0) continue;  // an odd chunk count, a set bit
      m[b] = 1'b0;
      m[8+$urandom_range(7, 0)] = 1'b1;
      $display("[%s] last segment of pass 0 at %010h: map %04h -> %04h", name, a, rd16(a), m);
      wr16(a, m);
      run_err(l, a, "PADB");
      return;
    end
    fail("no layer with a non-zero last segment");
  endtask

  local task automatic sc_padv();
    for (int attempt = 0; attempt < 10; attempt++) begin
      lsn_layer_cfg l = mk(8, 8, 4, 4, 3, 64, 32, 0, 2, 1'b1, 50, 1'b1);
      bit [39:0] maps[$], lo, hi, se, a;
      int cnts[$];
      int s = -1;
      load_one(l);
      wc_segments(l, 0, 1, maps, cnts, lo, hi, se);
      foreach (cnts[i]) if (s < 0 && cnts[i] % 2 == 1 && i >= cnts.size() / 3) s = i;
      if (s < 0) continue;
      a = maps[s] + 40'(2 * ((cnts[s] + 1) / 2));  // the segment's last value word
      wr16(a, rd16(a) | {8'($urandom_range(255, 1)), 8'h00});
      $display("[%s] segment %0d of pass 1 (%0d values): pad byte set in the word at %010h", name,
               s, cnts[s], a);
      run_err(l, a, "PADV");
      return;
    end
    fail("no segment with an odd count");
  endtask

  local task automatic sc_padw();
    for (int attempt = 0; attempt < 20; attempt++) begin
      lsn_layer_cfg l = mk(8, 8, 5, 5, 3, 24, 12, 0, 2, 1'b1, 40, attempt[0]);
      bit [39:0] maps[$], lo, hi, se, a;
      int cnts [$];
      int npad;
      load_one(l);
      wc_segments(l, 0, 0, maps, cnts, lo, hi, se);
      npad = int'(hi - se) / 2;
      if (npad == 0) continue;
      a = se + 40'(2 * $urandom_range(npad - 1, 0));
      wr16(a, 16'($urandom_range(65535, 1)));
      $display("[%s] pass 0 ends at %010h, padding to %010h: word at %010h set", name, se, hi, a);
      run_err(l, a, "PADW");
      return;
    end
    fail("no pass with padding words");
  endtask

  local task automatic sc_past();
    lsn_layer_cfg l = mk(8, 8, 6, 6, 3, 32, 16, 0, 2, 1'b1, 50);
    bit [39:0] maps[$], lo, hi, se;
    int cnts[$];
    int unsigned kb;
    load_one(l);
    wc_segments(l, 0, 1, maps, cnts, lo, hi, se);
    kb = int'(lo - env.bld.kbase[0]) + 16 * $urandom_range(int'(hi - lo) / 16 - 2, 2);
    if ($urandom_range(1, 0)) kb += $urandom_range(15, 1);  // not a multiple of 16
    desc_write32(env.bld.head, LSN_DO_KBYTES, kb);
    $display("[%s] KERNEL_BYTES %0d (the blob is %0d bytes, pass 1 at %0d)", name, kb,
             env.bld.kbytes[0], lo - env.bld.kbase[0]);
    run_err(l, env.bld.kbase[0] + 40'(kb / 16 * 16), "PAST");
  endtask

  local task automatic sc_short();
    lsn_layer_cfg l = mk(8, 8, 6, 6, 3, 32, 16, 0, 2, 1'b1, 50, 1'b1);
    int unsigned  kb;
    load_one(l);
    kb = env.bld.kbytes[0] + 48;
    desc_write32(env.bld.head, LSN_DO_KBYTES, kb);
    $display("[%s] KERNEL_BYTES %0d, the blob is %0d bytes", name, kb, env.bld.kbytes[0]);
    run_err(l, env.bld.kbase[0] + 40'(env.bld.kbytes[0]), "SHORT");
  endtask

  local task automatic sc_ovr();
    for (int attempt = 0; attempt < 20; attempt++) begin
      lsn_layer_cfg l = mk(8, 8, 6, 6, 3, 32, 16, 0, 2, 1'b1, 50);
      bit [39:0] maps[$], lo, hi, se, a;
      int cnts[$];
      bit [15:0] m;
      int clear[$];
      int npad, add;
      int unsigned kb;
      load_one(l);
      wc_segments(l, 0, 1, maps, cnts, lo, hi, se);
      a = maps[$];
      m = rd16(a);
      npad = int'(hi - se) / 2;  // padding words after the last segment
      for (int b = 0; b < 16; b++) if (!m[b]) clear.push_back(b);
      if (clear.size() <= npad) continue;
      add = $urandom_range(clear.size(), npad + 1);  // more new values than padding words
      clear.shuffle();
      for (int i = 0; i < add; i++) m[clear[i]] = 1'b1;
      kb = env.bld.kbytes[0];
      if (env.bld.kbase[0] + 40'(kb) != hi) begin
        fail($sformatf("pass 1 ends at %010h, the blob at %010h", hi, env.bld.kbase[0] + 40'(kb)));
        return;
      end
      $display("[%s] last segment of pass 1 at %010h: map %04h -> %04h (%0d values claimed, %0d %s",
               name, a, rd16(a), m, add, npad, "padding words before the part's end)");
      wr16(a, m);
      run_err(l, env.bld.kbase[0] + 40'(kb / 16 * 16), "PAST");
      return;
    end
    fail("no last segment with enough clear map bits");
  endtask

  task run();
    string scn;
    if (name.len() <= 9 || name.substr(0, 8) != "top_kfmt_") begin
      fail($sformatf("test name %s does not name a scenario (top_kfmt_<scenario>)", name));
      return;
    end
    scn = name.substr(9, name.len() - 1);
    env.start();
    start_probes();
    env.init();
    case (scn)
      "padb":  sc_padb();
      "padv":  sc_padv();
      "padw":  sc_padw();
      "past":  sc_past();
      "short": sc_short();
      "ovr":   sc_ovr();
      default: begin
        fail($sformatf("unknown scenario %s", scn));
        return;
      end
    endcase
    recover(BASE_OK);
  endtask
endclass
