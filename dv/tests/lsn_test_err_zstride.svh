// ----------------------------------------------------------------------------
// lsn_test_err_zstride: a zero IN_GROUP_STRIDE through lsn_npu, the scenario
// taken from the test name top_err_zs_<scenario> (+name). The descriptor is
// valid (descriptor page, Region rules: a stride of zero never fails), so
// every group region [IN_BASE + g*0, IN_BASE + (g+1)*0) is empty and the
// unpacker's first need of a word is a read past the stride (stream format
// page, Memory layout): a format error whose address is the first byte after
// the group's region, IN_BASE for every group. The layer is the first of a
// chain of two (3x3, padding 1, CTRL.IRQ_ON_DONE set); the valid stream stays
// at IN_BASE, where the block must not parse it. WATCHDOG_LIMIT = 20,000 core
// cycles, so that a layer that stalls instead ends by the watchdog.
//   min      one group, H 4, W 4, NIN 2, NOUT = NP = 16
//   max      one group, H 7, W 8, NIN 8, NOUT = NP = 16
//   grp      H 4..7, W 4..8, NIN 3..8 and CPG 1..NIN-1 drawn on the seed:
//            several groups, every region empty
//   i8       as min..max drawn on the seed, an INT8 layer (VERSION 0x02,
//            CTRL.INT8; the second layer INT8 too)
//   pass2    as min..max drawn on the seed, NOUT 32 in two passes of NP 16
// Expected (sequencer page, Errors, abort and drain and Events; safety page;
// descriptor page, Write-back): the model predicts FORMAT_ERR at IN_BASE;
// the layer written back with {LAYER_TAG, 8'h00, FORMAT_ERR} and OUT_BYTES 0
// (no input row parsed, so no output row), LAST_STATUS and LAST_DESC the
// layer, the chain ended there (the second layer neither written back nor
// writing output), ERR_STATUS exactly FORMAT (no WATCHDOG), ERR_FIRST source
// FORMAT with the tag, ERR_FIRST_ADDR = IN_BASE, fault_ce and fault_ue low
// throughout, IRQ_STATUS over the chain exactly ERROR, CHAIN_DONE and
// LAYER_DONE, the block idle with nothing outstanding; then a good layer
// (new job) checked by the scoreboard.
// ----------------------------------------------------------------------------
class lsn_test_err_zstride extends lsn_test_err_base;
  localparam bit [39:0] BASE = 40'h66_0000_0000;
  localparam bit [39:0] BASE_OK = 40'h6E_0000_0000;
  localparam int unsigned WD_LIMIT = 20000;  // core cycles (as in the defect's input)
  localparam longint unsigned BUDGET = 200000;  // bus cycles to the end of the chain
  localparam bit [31:0] IRQ_LE_END = IRQ_E | IRQ_C | IRQ_L;

  lsn_chain_seq ch;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    ch = new();
  endfunction

  task automatic run_zs(int h, int w, int nin, int cpg, int nout, int np, bit int8);
    lsn_layer_cfg l = mk_layer(h, w, nin, cpg, 3, 1, nout, np, 2);
    lsn_layer_cfg l2;
    lsn_ref_layer_result r;
    bit [39:0] d, d2, ib;
    bit [7:0] q  [ $];
    bit [7:0] wb2[16];
    bit [31:0] crc, wb, irq_acc, st_exp;
    bit ok;
    if (int8) begin
      l.int8 = 1'b1;
      l.post_randomize();  // pixels in the INT8 range
    end
    l2 = mk_next(l, 16, 16);
    l2.int8 = int8;  // a map is read in the mode of the layer that writes it
    ch.layers.delete();
    ch.layers.push_back(l);
    ch.layers.push_back(l2);
    ch.n_layers = 2;
    ch.int8 = int8;
    env.bld.irq_each = 1'b1;
    $display("[%s] %s", name, ch.sprint());
    env.load_chain(ch, BASE);
    d  = env.bld.desc_addr[0];
    d2 = env.bld.desc_addr[1];
    ib = env.bld.in_base[0];
    env.mem.write32(d + 40'(LSN_DO_IN_STRIDE), 32'h0);
    for (int i = 0; i < LSN_DESC_CRC_LEN; i++) q.push_back(env.mem.read8(d + 40'(i)));
    crc = env.bld.crc32(q);
    env.mem.write32(d + 40'(LSN_DO_DESC_CRC), crc);
    $display(
        "[%s] IN_GROUP_STRIDE 0 in the descriptor at %010h: %0d empty group region(s) at %010h",
        name, d, l.ngrp(), ib);
    env.sb.predict(env.snapshot(), env.bld.head);
    r = env.sb.last_layer();
    if (env.sb.res.size() != 1 || r == null || r.status != LSN_ST_FORMAT_ERR ||
        r.err_addr != ib) begin
      fail($sformatf(
           "the model predicts %0d layer(s), the last %s; expected FORMAT_ERR at %010h",
           env.sb.res.size(),
           (r == null) ? "none" : r.sprint(),
           ib
           ));
      return;
    end
    wb = env.mem.read32(d + 40'(LSN_DO_WB_STATUS));
    foreach (wb2[j]) wb2[j] = env.mem.read8(d2 + 40'(LSN_DO_WB_STATUS + j));
    env.apb.wr(LSN_R_WATCHDOG_LIMIT, WD_LIMIT);
    reset_probe();
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    end_chain(BUDGET, irq_acc, ok);
    if (!ok) return;
    check_safety(LSN_ES_FORMAT, '0, l.tag, ib, -1);
    // the status word and OUT_BYTES from the descriptor page, beside the model's
    st_exp = {l.tag, 8'h00, LSN_ST_FORMAT_ERR};
    if (env.mem.read32(d + 40'(LSN_DO_WB_STATUS)) != st_exp)
      fail(
          $sformatf(
          "write-back STATUS %08h, expected %08h", env.mem.read32(d + 40'(LSN_DO_WB_STATUS)), st_exp
          ));
    if (env.mem.read32(d + 40'(LSN_DO_WB_STATUS + 4)) != 0)
      fail($sformatf(
           "write-back OUT_BYTES %0d, expected 0", env.mem.read32(d + 40'(LSN_DO_WB_STATUS + 4))));
    foreach (wb2[j])
      if (env.mem.read8(d2 + 40'(LSN_DO_WB_STATUS + j)) != wb2[j]) begin
        fail("the second layer of the chain was written back: the chain did not end");
        break;
      end
    check_end(END_LAYER_ERR, irq_acc, IRQ_LE_END, l.tag, d, wb);
    $display("[%s] write-back STATUS %08h OUT_BYTES %0d, LAST_STATUS %08h, IRQ_STATUS bits %02h",
             name, env.mem.read32(d + 40'(LSN_DO_WB_STATUS)), env.mem.read32(
             d + 40'(LSN_DO_WB_STATUS + 4)), env.last_status, irq_acc);
    if (env.last_status != st_exp)
      fail($sformatf("LAST_STATUS %08h, expected %08h", env.last_status, st_exp));
    if (env.last_out_bytes != 0)
      fail($sformatf("LAST_OUT_BYTES %0d, expected 0", env.last_out_bytes));
    env.bld.irq_each = 1'b0;
  endtask

  task run();
    string scn;
    int h = $urandom_range(7, 4);
    int w = $urandom_range(8, 4);
    int nin = $urandom_range(8, 2);
    if (name.len() <= 11 || name.substr(0, 10) != "top_err_zs_") begin
      fail($sformatf("test name %s does not name a scenario (top_err_zs_<scenario>)", name));
      return;
    end
    scn = name.substr(11, name.len() - 1);
    env.start();
    start_probes();
    env.init();
    case (scn)
      "min": run_zs(4, 4, 2, 2, 16, 16, 1'b0);
      "max": run_zs(7, 8, 8, 8, 16, 16, 1'b0);
      "grp": begin
        int n = $urandom_range(8, 3);
        run_zs(h, w, n, $urandom_range(n - 1, 1), 16, 16, 1'b0);
      end
      "i8": run_zs(h, w, nin, nin, 16, 16, 1'b1);
      "pass2": run_zs(h, w, nin, nin, 32, 16, 1'b0);
      default: begin
        fail($sformatf("unknown scenario %s", scn));
        return;
      end
    endcase
    recover(BASE_OK);
  endtask
endclass
