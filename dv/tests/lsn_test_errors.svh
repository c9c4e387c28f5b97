// ----------------------------------------------------------------------------
// lsn_test_errors: one error class raised through lsn_npu per run, the
// scenario taken from the test name top_err_<scenario> (+name). Checks are
// those of lsn_test_err_base; every ECC and parity injection uses ONCE, set in
// the same register write as the request (registers page, Error injection).
// Scenarios and the address each expects in ERR_FIRST_ADDR:
//   pm_ce, pm_ue     3x3 layer, one group. The input is withheld from a burst
//                    window in the middle of the stream; with the unpacker
//                    stalled there the injection is set and the stream
//                    released: the next line written is the one holding the
//                    first word of the window (stream-format page, pixel-memory
//                    layout); expected the line address (pixel memory page).
//   trk_ce, trk_ue   the same with two groups: the next tracker write is the
//                    next pair whose first chunk is still to come; expected
//                    the entry address {row[8:0], group[2:0]} (tracker page).
//   km_ce, km_ue     3x3 layer with 24 maps in one pass (three weight chunks
//                    per tap, the third in slice 1). The kernel blob is
//                    withheld from a window whose first chunk is slice 1's:
//                    only slice 0 takes a ONCE request, so the next slice-0
//                    beat is corrupted (safety page, Injection routing);
//                    expected {lowest written block, word address}, and for
//                    km_ce a CE_COUNT equal to the reads of that word.
//   rob_ce, rob_ue   kernel blob and input withheld whole; the first R beat
//                    after the release is written first into the reorder
//                    buffer; expected its row 16*ID (read DMA page). ROB_UE
//                    may be followed by a format error when that beat was
//                    input data (delivered as read); CE_COUNT 1.
//   wbuf_ce, wbuf_ue after a good layer, the injection set while idle: the
//                    next layer's first output beat goes to row (beats so far)
//                    mod 64 of the write burst buffer (write DMA page, a ring
//                    from row 0 after reset); CE_COUNT 1.
//   desc_par         chain of two layers; the second descriptor's fetch is
//                    withheld until the injection is set: its first stored
//                    beat gets a parity error (sequencer page): the first
//                    layer completes and is checked, the second ends with
//                    FAULT at its load; expected {slot 1, word 0} = 0x20
//                    (the chain's second descriptor is fetched into slot 1,
//                    sequencer page, Descriptor fetch and slots) and its tag.
//   ctrl_par         the injection set once the layer writes output: one
//                    CTRL_PAR event (one rising edge at the safety input) of
//                    controller 0; expected address 0 (controllers page).
//   bias_par         the kernel blob withheld from a window inside a pass's
//                    bias chunks: the next bias beat (entries 4t..4t+3) gets
//                    a parity error; expected entry 4t (PRE page).
//   pre_ce, pre_ue   3x3 layer with K = 2 and 16 maps (slices 0 and 1, one
//                    unit per column), its even channels all non-zero and its
//                    odd channels all zero: lane 1 (slice 1) has no tap and
//                    hands off column 0 long before lane 0. The injection is
//                    set while idle, so the first PRE write of the layer,
//                    slice 1's hand-off of column 0 (buffer 0), is the one
//                    corrupted (PRE page, Injection); the unit of column 0
//                    reads lanes 0 and 1, and only slice 1's words fail:
//                    expected {slice 1, column buffers, RAM 0, word 0} =
//                    0x200 (PRE page, Error addresses); for pre_ce
//                    CE_COUNT 1 (one unit reads the words).
//   fmt_pad          a padding bit set in the last segment of row 5 of group
//                    1; fmt_stride and fmt_early: IN_GROUP_STRIDE (and
//                    DESC_CRC) rewritten to end inside row 5 (read past the
//                    stride) or exactly at its start (map ends early). The
//                    model predicts the format error and its address.
//   pm_ovf           a 7x7 layer of 7 rows whose only stripe needs more lines
//                    than the ring holds: the overflow address is the byte
//                    address of the first word of the chunk that would queue
//                    the ring's last line (unpacker page).
// Expected endings: correctable - the layer completes (scoreboard), IRQ_STATUS
// FAULT, CHAIN_DONE and LAYER_DONE; uncorrectable - FAULT, no write-back,
// IRQ_STATUS FAULT, ERROR, CHAIN_DONE and ABORT_DONE; layer errors - the
// status written back (scoreboard), IRQ_STATUS ERROR, CHAIN_DONE and
// LAYER_DONE, no fault output. Every scenario ends with a good layer.
// ----------------------------------------------------------------------------
class lsn_test_errors extends lsn_test_err_base;
  localparam bit [39:0] BASE = 40'h41_0000_0000;
  localparam bit [39:0] BASE2 = 40'h42_0000_0000;
  localparam bit [39:0] BASE_OK = 40'h4F_0000_0000;
  localparam bit [31:0] IRQ_CE_END = IRQ_F | IRQ_C | IRQ_L;
  localparam bit [31:0] IRQ_UE_END = IRQ_F | IRQ_E | IRQ_C | IRQ_A;
  localparam bit [31:0] IRQ_LE_END = IRQ_E | IRQ_C | IRQ_L;

  lsn_chain_seq ch;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    ch = new();
  endfunction

  // Load a one-layer chain.
  local task automatic load_one(lsn_layer_cfg l, bit [39:0] base);
    ch.set_single(l);
    $display("[%s] %s", name, ch.sprint());
    env.load_chain(ch, base);
  endtask

  local task automatic predict();
    env.sb.predict(env.snapshot(), env.bld.head);
  endtask

  // Injection while stalled on the withheld burst at lo, then the release.
  local task automatic stall_inject(bit [39:0] lo, bit [11:0] reg_a, bit [31:0] val, output bit ok);
    env.mem.add_rd_withhold(lo, lo + 40'd16);
    reset_probe();
    kick_stall(ok);
    if (!ok) return;
    env.apb.wr(reg_a, val);
    $display("[%s] stalled on the burst at %010h; %03h written with %08h, released", name, lo,
             reg_a, val);
    env.mem.release_rd_withhold();
  endtask

  local task automatic finish(int src, bit [LSN_ES_NUM-1:0] extra, end_t how, bit [15:0] tag,
                              bit [39:0] addr, longint ce_exp, bit [39:0] desc,
                              bit [31:0] wb_before, int n_ok = 0);
    bit [31:0] irq_acc;
    bit [31:0] irq_exp;
    bit ok;
    end_chain(env.chain_budget(ch), irq_acc, ok);
    if (!ok) return;
    check_safety(src, extra, tag, addr, ce_exp);
    irq_exp = (how == END_OK) ? IRQ_CE_END : ((how == END_FAULT) ? IRQ_UE_END : IRQ_LE_END);
    check_end(how, irq_acc, irq_exp, tag, desc, wb_before, n_ok);
  endtask

  // ------------------------------------------------------------ pixel memory, tracker
  local task automatic sc_input(int kind, bit dbl);
    lsn_layer_cfg l;
    bit [39:0] gb, lo, exp;
    longint kw, k, w0;
    int y;
    bit ok;
    bit [31:0] wb;
    if (kind == LSN_INJ_PM) l = mk_layer(12, 12, 16, 16, 3, 1, 16, 16, 2);
    else l = mk_layer(12, 12, 16, 8, 3, 1, 16, 16, 2);
    load_one(l, BASE);
    gb = env.bld.in_base[0];
    lo = win_after(gb + 40'(env.bld.in_bytes[0] / 2));
    if (lo + 40'd16 > gb + 40'(env.bld.in_bytes[0])) begin
      fail("no burst window inside the input stream");
      return;
    end
    kw = longint'(lo - gb) / 2;
    y  = row_of_word(l, 0, kw);
    w0 = grp_word(l, y, 0);
    k  = kw - w0;
    if (kind == LSN_INJ_PM) begin
      exp = 40'(pm_line(l, y, 0) + k / 8);
      $display("[%s] stall at word %0d of row %0d (word %0d of the pair): line %0d next", name, kw,
               y, k, exp);
    end else begin
      int py = y, pg = 0;
      if (k != 0) begin
        pg = 1;  // two groups: (y, 1) follows (y, 0)
      end
      exp = 40'(py * 8 + pg);
      $display("[%s] stall at word %0d of row %0d (word %0d of the pair): entry (%0d, %0d) next",
               name, kw, y, k, py, pg);
    end
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    stall_inject(lo, LSN_R_ECC_INJECT, ecc_req(kind, dbl), ok);
    if (!ok) return;
    finish(2 * kind + int'(dbl), '0, dbl ? END_FAULT : END_OK, l.tag, exp, -1, env.bld.head, wb);
  endtask

  // ------------------------------------------------------------ kernel banks
  local task automatic sc_km(bit dbl);
    lsn_layer_cfg l = mk_layer(8, 8, 8, 8, 3, 1, 24, 24, 2);
    bit [39:0] ks, lo, exp;
    int nch, j, j0;
    chunk_t cj, c0;
    int reads;
    bit ok;
    bit [31:0] wb;
    load_one(l, BASE);
    ks  = env.bld.kbase[0];
    nch = int'(kbytes_pass(l, 0) / 16);
    j   = -1;
    for (bit [39:0] a = win_after(ks); a < ks + 40'(16 * nch); a += 40'(WIN)) begin
      cj = chunk_at(l, 0, int'((a - ks) / 16));
      if (cj.weight && cj.slice != 0) begin
        j  = int'((a - ks) / 16);
        lo = a;
        break;
      end
    end
    if (j < 0) begin
      fail("no burst window of the kernel blob starts with another slice's chunk");
      return;
    end
    for (j0 = j; j0 < nch; j0++) begin
      c0 = chunk_at(l, 0, j0);
      if (c0.weight && c0.slice == 0) break;
    end
    if (j0 >= nch) begin
      fail("no slice-0 chunk after the window");
      return;
    end
    reads = km_reads(l, c0.c, c0.ky, c0.kx);
    exp   = (40'(c0.blk) << LSN_KB_AW) | 40'(c0.addr);
    $display(
        "[%s] window at chunk %0d (slice %0d); slice 0 next at chunk %0d: c %0d ky %0d kx %0d, blocks %0d.., word %0d, %0d reads",
        name, j, cj.slice, j0, c0.c, c0.ky, c0.kx, c0.blk, c0.addr, reads);
    if (reads == 0) begin
      fail("the corrupted word is never read in this layer");
      return;
    end
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    stall_inject(lo, LSN_R_ECC_INJECT, ecc_req(LSN_INJ_KM, dbl), ok);
    if (!ok) return;
    finish(dbl ? LSN_ES_KM_UE : LSN_ES_KM_CE, '0, dbl ? END_FAULT : END_OK, l.tag, exp,
           dbl ? -1 : longint'(reads), env.bld.head, wb);
  endtask

  // ------------------------------------------------------------ read reorder buffer
  local task automatic sc_rob(bit dbl);
    lsn_layer_cfg l = mk_layer(12, 12, 16, 16, 3, 1, 16, 16, 2);
    longint unsigned n_r0;
    longint c0;
    bit [39:0] ks, ke, a;
    bit ok, kern;
    bit [31:0] wb;
    int id;
    load_one(l, BASE);
    ks = env.bld.kbase[0];
    ke = ks + 40'(env.bld.kbytes[0]);
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    env.mem.add_rd_withhold(ks, ke);
    env.mem.add_rd_withhold(env.bld.in_base[0], env.bld.in_base[0] + 40'(env.bld.in_stride[0]));
    reset_probe();
    kick_stall(ok);
    if (!ok) return;
    n_r0 = env.mem.n_r;
    c0   = longint'(env.mem.cyc);
    if (env.mem.last_r >= 0 && c0 - env.mem.last_r < 20) begin
      fail("R beats arrive while the block should be stalled");
      return;
    end
    env.apb.wr(LSN_R_ECC_INJECT, ecc_req(LSN_INJ_ROB, dbl));
    if (env.mem.n_r != n_r0) begin
      fail("R beats arrived during the injection write");
      return;
    end
    r_ids.delete();
    r_addrs.delete();
    r_rec = 1'b1;
    env.mem.release_rd_withhold();
    for (int t = 0; t < 20000 && r_ids.size() == 0; t++) @(posedge env.tb_vif.clk_bus);
    r_rec = 1'b0;
    if (r_ids.size() == 0) begin
      fail("no R beat after the release");
      return;
    end
    id   = r_ids[0];
    a    = r_addrs[0];
    kern = (a >= ks && a < ke);
    $display("[%s] first R beat after the injection: ID %0d, burst at %010h (%0s)", name, id, a,
             kern ? "kernel blob" : "input stream");
    finish(dbl ? LSN_ES_ROB_UE : LSN_ES_ROB_CE,
           (dbl && !kern) ? (LSN_ES_NUM'(1) << LSN_ES_FORMAT) : '0, dbl ? END_FAULT : END_OK, l.tag,
           40'(16 * id), dbl ? -1 : 1, env.bld.head, wb);
  endtask

  // ------------------------------------------------------------ write burst buffer
  local task automatic sc_wbuf(bit dbl);
    lsn_layer_cfg la = mk_layer(8, 8, 8, 8, 3, 1, 16, 16, 2);
    lsn_layer_cfg lb = mk_layer(12, 12, 8, 8, 3, 1, 16, 16, 2);
    longint beats = 0;
    bit ok;
    bit [31:0] wb;
    ch.set_single(la);
    env.run_chain(ch, BASE2, ok);
    if (!ok || env.last_status[7:0] != LSN_ST_OK) begin
      fail("the layer before the injection did not complete");
      return;
    end
    begin
      lsn_ref_layer_result r0 = env.sb.res[0];
      foreach (r0.passes[p]) beats += (r0.passes[p].bytes.size() + BB - 1) / BB;
    end
    $display("[%s] %0d output beats so far: write buffer row %0d next", name, beats,
             beats % WBUF_ROWS);
    load_one(lb, BASE);
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    reset_probe();
    env.apb.wr(LSN_R_ECC_INJECT, ecc_req(LSN_INJ_WBUF, dbl));
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    finish(dbl ? LSN_ES_WBUF_UE : LSN_ES_WBUF_CE, '0, dbl ? END_FAULT : END_OK, lb.tag,
           40'(beats % WBUF_ROWS), dbl ? -1 : 1, env.bld.head, wb);
  endtask

  // ------------------------------------------------------------ PRE column buffers
  local task automatic sc_pre(bit dbl);
    lsn_layer_cfg l = mk_layer(8, 8, 8, 8, 3, 1, 16, 16, 2);
    bit [31:0] wb;
    l.clog2 = 1;
    foreach (l.fmap[i]) begin
      int c = i % int'(l.nin);
      shortint v = shortint'($urandom_range(299, 1));
      l.fmap[i] = (c % 2 == 1) ? 16'sd0 : (($urandom_range(0, 1) != 0) ? v : -v);
    end
    load_one(l, BASE);
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    reset_probe();
    env.apb.wr(LSN_R_ECC_INJECT, ecc_req(LSN_INJ_PRE, dbl));
    $display("[%s] ECC_INJECT set while idle: slice 1 hands column 0 first", name);
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    finish(dbl ? LSN_ES_PRE_UE : LSN_ES_PRE_CE, '0, dbl ? END_FAULT : END_OK, l.tag, 40'h200,
           dbl ? -1 : 1, env.bld.head, wb);
  endtask

  // ------------------------------------------------------------ parity
  local task automatic sc_desc_par();
    lsn_layer_cfg la = mk_layer(8, 8, 8, 8, 3, 1, 16, 16, 2);
    lsn_layer_cfg lb = mk_next(la, 16, 16);
    bit [39:0] db;
    bit [31:0] wb;
    bit ok;
    ch.layers.delete();
    ch.layers.push_back(la);
    ch.layers.push_back(lb);
    ch.n_layers = 2;
    $display("[%s] %s", name, ch.sprint());
    env.load_chain(ch, BASE);
    db = env.bld.desc_addr[1];
    predict();
    wb = env.mem.read32(db + 40'(LSN_DO_WB_STATUS));
    stall_inject(db, LSN_R_PAR_INJECT, par_req(LSN_PINJ_DESC), ok);
    if (!ok) return;
    // the second descriptor of the chain is fetched into slot 1: {slot 1, word 0}
    finish(LSN_ES_DESC_PAR, '0, END_FAULT, lb.tag, 40'h20, -1, db, wb, 1);
  endtask

  local task automatic sc_ctrl_par();
    lsn_layer_cfg l = mk_layer(16, 16, 16, 16, 3, 1, 32, (LSN_M < 32) ? LSN_M : 32, 2);
    bit [31:0] wb;
    bit ok = 1'b0;
    load_one(l, BASE);
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    reset_probe();
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    for (int t = 0; t < 400000; t++) begin
      @(posedge env.tb_vif.clk_bus);
      if (env.mem.n_aw != 0) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok || env.tb_vif.irq === 1'b1) begin
      fail("the layer wrote no output while running");
      return;
    end
    env.apb.wr(LSN_R_PAR_INJECT, par_req(LSN_PINJ_CTRL));
    $display("[%s] PAR_INJECT written after the first output burst", name);
    finish(LSN_ES_CTRL_PAR, '0, END_FAULT, l.tag, 40'd0, -1, env.bld.head, wb);
    if (ev_edges[LSN_ES_CTRL_PAR] != 1)
      fail($sformatf(
           "%0d CTRL_PAR events (%0d cycles) at the safety input, expected one",
           ev_edges[LSN_ES_CTRL_PAR],
           ev_cycles[LSN_ES_CTRL_PAR]
           ));
  endtask

  local task automatic sc_bias_par();
    lsn_layer_cfg l;
    bit [39:0] lo = '0;
    int tp = -1, pp = -1;
    bit [31:0] wb;
    bit ok;
    // front-camera: 128 maps in one pass (32 bias chunks, a window boundary
    // at chunk 16); driver-monitor: 64 maps in two passes of 32, the second
    // pass's bias chunks crossing a window boundary
    if (LSN_M >= 128) l = mk_layer(8, 8, 4, 4, 3, 1, 128, 128, 2);
    else l = mk_layer(8, 8, 3, 3, 3, 1, 64, 32, 2);
    load_one(l, BASE);
    for (int p = 0; p < int'(l.npass()) && tp < 0; p++) begin
      bit [39:0] s = env.bld.kbase[0] + 40'(koff(l, p));
      int nb = (l.npp(p) + 3) / 4;
      for (bit [39:0] a = win_after(s); a < s + 40'(16 * nb); a += 40'(WIN)) begin
        int t = int'((a - s) / 16);
        if (t >= 1 && 4 * t < l.npp(p)) begin
          tp = t;
          pp = p;
          lo = a;
          break;
        end
      end
    end
    if (tp < 0) begin
      fail("no burst window inside the bias chunks of a pass");
      return;
    end
    $display("[%s] window at bias chunk %0d of pass %0d: entries %0d..%0d", name, tp, pp, 4 * tp,
             4 * tp + 3);
    predict();
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    stall_inject(lo, LSN_R_PAR_INJECT, par_req(LSN_PINJ_BIAS), ok);
    if (!ok) return;
    finish(LSN_ES_BIAS_PAR, '0, END_FAULT, l.tag, 40'(4 * tp), -1, env.bld.head, wb);
  endtask

  // ------------------------------------------------------------ layer errors
  // Runs the loaded chain after predict(); the model must predict code.
  local task automatic run_layer_err(lsn_layer_cfg l, bit [7:0] code, int src, bit [39:0] addr,
                                     bit chk_model_addr);
    lsn_ref_layer_result r;
    bit [31:0] wb;
    predict();
    r = env.sb.last_layer();
    if (r == null || r.status != code || (chk_model_addr && r.err_addr != addr)) begin
      fail($sformatf(
           "the model predicts %s, expected code %02h at %010h",
           (r == null) ? "nothing" : r.sprint(),
           code,
           addr
           ));
      return;
    end
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    reset_probe();
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    finish(src, '0, END_LAYER_ERR, l.tag, addr, -1, env.bld.head, wb);
  endtask

  local task automatic sc_fmt_pad();
    lsn_layer_cfg l = mk_layer(8, 10, 12, 6, 3, 1, 16, 16, 2);
    int y = 5, g = 1;
    longint idx;
    bit [39:0] a;
    load_one(l, BASE);
    idx = grp_word(l, y, g);
    for (int s = 0; s < nsegs(l, g) - 1; s++) idx += 1 + seg_nnz(l, y, g, s);
    a = env.bld.in_base[0] + 40'(longint'(g) * env.bld.in_stride[0]) + 40'(2 * idx);
    env.mem.write8(a + 40'd1, env.mem.read8(a + 40'd1) | 8'h80);
    $display("[%s] padding bit 15 set in the last segment of row %0d, group %0d at %010h", name, y,
             g, a);
    run_layer_err(l, LSN_ST_FORMAT_ERR, LSN_ES_FORMAT, a, 1'b1);
  endtask

  // early = 0: the stride ends inside row 5; 1: at the start of row 5.
  local task automatic sc_fmt_stride(bit early);
    lsn_layer_cfg l;
    longint s5, s6;
    int unsigned str;
    bit [39:0] d;
    bit [7:0] q[$];
    bit [31:0] crc;
    if (early) l = mk_layer(8, 16, 8, 8, 3, 1, 16, 16, 4);  // rows of 272 bytes
    else l = mk_layer(8, 12, 8, 8, 3, 1, 16, 16, 2);
    load_one(l, BASE);
    s5  = 2 * grp_word(l, 5, 0);
    s6  = 2 * grp_word(l, 6, 0);
    str = early ? int'(s5) : int'((s5 + s6) / 2 / 16 * 16);
    if (str % 16 != 0 || (early && longint'(str) != s5) ||
        (!early && (longint'(str) <= s5 || longint'(str) >= s6))) begin
      fail($sformatf("no stride for row 5 (bytes %0d..%0d)", s5, s6));
      return;
    end
    d = env.bld.head;
    env.mem.write32(d + 40'(LSN_DO_IN_STRIDE), str);
    for (int i = 0; i < LSN_DESC_CRC_LEN; i++) q.push_back(env.mem.read8(d + 40'(i)));
    crc = env.bld.crc32(q);
    env.mem.write32(d + 40'(LSN_DO_DESC_CRC), crc);
    $display("[%s] IN_GROUP_STRIDE %0d (row 5 at bytes %0d..%0d): %0s", name, str, s5, s6,
             early ? "map ends early" : "read past the stride");
    run_layer_err(l, LSN_ST_FORMAT_ERR, LSN_ES_FORMAT, env.bld.in_base[0] + 40'(str), 1'b1);
  endtask

  local task automatic sc_pm_ovf();
    // one stripe of 7 rows; each row of a dense group is (W*N/16 + W*N)
    // words, sized so that six rows fit the ring and seven do not
    int n = (LSN_PM_LINES > 4096) ? 70 : 9;
    lsn_layer_cfg l = mk_layer(7, 512, n, n, 7, 0, 16, 16, 4);
    longint last = LSN_PM_LINES - 1;
    longint w0, wend, gw, cs, lines;
    int y = -1;
    load_one(l, BASE);
    lines = pm_line(l, 6, 0) + (pair_words(l, 6, 0) + 7) / 8;
    for (int r = 0; r < 7; r++) begin
      if (pm_line(l, r, 0) <= last && (r == 6 || pm_line(l, r + 1, 0) > last)) begin
        y = r;
        break;
      end
    end
    if (y < 0 || lines <= last) begin
      fail($sformatf("the stripe of %0d lines fits the pixel memory", lines));
      return;
    end
    w0   = grp_word(l, y, 0);
    wend = 8 * (last - pm_line(l, y, 0)) + 7;
    if (wend > pair_words(l, y, 0) - 1) wend = pair_words(l, y, 0) - 1;
    gw = w0 + wend;
    cs = gw / BW * BW;
    if (cs < w0) cs = w0;
    $display("[%s] line %0d (the ring's last) falls in row %0d; blocked chunk from word %0d", name,
             last, y, cs);
    run_layer_err(l, LSN_ST_PM_OVERFLOW, LSN_ES_PM_OVF, env.bld.in_base[0] + 40'(2 * cs), 1'b0);
  endtask

  task run();
    string scn;
    if (name.len() <= 8 || name.substr(0, 7) != "top_err_") begin
      fail($sformatf("test name %s does not name a scenario (top_err_<scenario>)", name));
      return;
    end
    scn = name.substr(8, name.len() - 1);
    env.start();
    start_probes();
    env.init();
    case (scn)
      "pm_ce": sc_input(LSN_INJ_PM, 1'b0);
      "pm_ue": sc_input(LSN_INJ_PM, 1'b1);
      "trk_ce": sc_input(LSN_INJ_TRK, 1'b0);
      "trk_ue": sc_input(LSN_INJ_TRK, 1'b1);
      "km_ce": sc_km(1'b0);
      "km_ue": sc_km(1'b1);
      "rob_ce": sc_rob(1'b0);
      "rob_ue": sc_rob(1'b1);
      "wbuf_ce": sc_wbuf(1'b0);
      "wbuf_ue": sc_wbuf(1'b1);
      "desc_par": sc_desc_par();
      "ctrl_par": sc_ctrl_par();
      "bias_par": sc_bias_par();
      "pre_ce": sc_pre(1'b0);
      "pre_ue": sc_pre(1'b1);
      "fmt_pad": sc_fmt_pad();
      "fmt_stride": sc_fmt_stride(1'b0);
      "fmt_early": sc_fmt_stride(1'b1);
      "pm_ovf": sc_pm_ovf();
      default: begin
        fail($sformatf("unknown scenario %s", scn));
        return;
      end
    endcase
    recover(BASE_OK);
  endtask
endclass
