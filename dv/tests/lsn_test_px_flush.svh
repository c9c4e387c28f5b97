// ----------------------------------------------------------------------------
// lsn_test_px_flush: a flush in the middle of a stripe with entries in flight
// across the input side's pixel-FIFO boundary, then an immediate new layer.
//
// Pixel-FIFO probe: lsn_px_probe (bound from tb_top) calls px_probe_note()
// every core cycle with the boundary's flush and pass start, the entries the
// row FSMs sent, the pops returned to them and the bundles taken from the
// pixel bus. It counts stripes and bundles since the last clear and the
// entries sent whose pop has not come back (in flight: in a pixel FIFO or
// in the pop's return flop), and records that count at each flush.
//   1. A dense 5x5 layer with K = 1 (the slices take up to 5 cycles per
//      pixel, so the allocator holds the pixel bus back and the pixel FIFOs
//      stay full) runs; once the bus has finished STRIPE_AT stripes, taken at
//      least 4 bundles of the next one and entries are in flight, CTRL.ABORT
//      is written. Expected: interrupt with IRQ_STATUS.ABORT_DONE,
//      LAST_STATUS code ABORTED with the layer's tag, no write-back, and the
//      flush seen at the boundary with entries in flight (else the test
//      fails: the corner was not reached).
//   2. At once a pooled 3x3 layer (kh + 1 = 4 row FSMs instead of 5) runs and
//      is checked by the scoreboard.
//   3. Steps 1 and 2 again with the abort later in the layer, and the new
//      layer a random chain.
// ----------------------------------------------------------------------------
int unsigned pxp_stripes = 0;  // px_eos bundles since the last clear
int unsigned pxp_bundles = 0;  // bundles since the last px_eos or clear
int pxp_inflight = 0;  // entries sent, pops not returned, since the last clear
int pxp_flush_inflight = -1;  // pxp_inflight at the last flush
int unsigned pxp_flush_bundles = 0;  // pxp_bundles at the last flush

function automatic void px_probe_note(bit flush, bit pass_start, int unsigned sent,
                                      int unsigned popped, bit fire, bit eos);
  if (flush) begin
    pxp_flush_inflight = pxp_inflight;
    pxp_flush_bundles  = pxp_bundles;
  end
  if (flush || pass_start) begin
    pxp_stripes  = 0;
    pxp_bundles  = 0;
    pxp_inflight = 0;
    return;
  end
  pxp_inflight += int'(sent) - int'(popped);
  if (fire) pxp_bundles++;
  if (eos) begin
    pxp_stripes++;
    pxp_bundles = 0;
  end
endfunction

class lsn_test_px_flush extends lsn_test_base;
  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  local function lsn_chain_seq one_layer(int unsigned k, bit pool);
    lsn_chain_seq ch = new();
    lsn_layer_cfg l = new();
    l.h = 16;
    l.w = 16;
    l.nin = 8;
    l.cpg = 8;
    l.kh = k;
    l.kw = k;
    l.pad_t = k / 2;
    l.pad_b = k / 2;
    l.pad_l = k / 2;
    l.pad_r = k / 2;
    l.nout = 32;
    l.np = (LSN_M < 32) ? LSN_M : 32;
    l.clog2 = 0;
    l.shift = 8;
    l.relu = 1'b1;
    l.pool = pool;
    l.pool_ceil = 1'b0;
    l.dens_q = 4;
    l.post_randomize();
    ch.set_single(l);
    return ch;
  endfunction

  local task automatic abort_mid_stripe(int unsigned stripe_at, bit [39:0] base);
    lsn_chain_seq ch;
    bit ok;
    bit [31:0] wb_before;
    ch = one_layer(5, 1'b0);
    env.load_chain(ch, base);
    env.sb.predict(env.snapshot(), env.bld.head);
    wb_before = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    pxp_flush_inflight = -1;
    env.kick(env.bld.head);
    for (int t = 0; t < 2000000; t++) begin
      @(posedge env.tb_vif.clk_bus);
      if (pxp_stripes >= stripe_at && pxp_bundles >= 4 && pxp_inflight > 0) break;
    end
    if (pxp_stripes < stripe_at) begin
      fail($sformatf("the pixel bus did not reach stripe %0d (at %0d)", stripe_at, pxp_stripes));
      return;
    end
    $display("[%s] abort in stripe %0d after %0d bundles with %0d entries in flight", name,
             pxp_stripes, pxp_bundles, pxp_inflight);
    env.apb.wr(LSN_R_CTRL, 32'h1 << LSN_F_CTRL_ABORT);
    env.finish_chain(200000, ok);
    if (!ok) begin
      fail("no interrupt after the abort");
      return;
    end
    if (!env.irq_status[LSN_F_IRQ_STATUS_ABORT_DONE])
      fail($sformatf("IRQ_STATUS %02h after the abort: ABORT_DONE clear", env.irq_status));
    if (env.last_status[7:0] != LSN_ST_ABORTED || env.last_status[31:16] != ch.layers[0].tag)
      fail($sformatf(
           "LAST_STATUS %08h after the abort, expected code %02h tag %04h",
           env.last_status,
           LSN_ST_ABORTED,
           ch.layers[0].tag
           ));
    if (env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS)) != wb_before)
      fail("an aborted layer wrote its status back");
    $display("[%s] flush at the boundary with %0d entries in flight, %0d bundles into the stripe",
             name, pxp_flush_inflight, pxp_flush_bundles);
    if (pxp_flush_inflight <= 0)
      fail($sformatf(
           "the flush reached the boundary with %0d entries in flight (none)", pxp_flush_inflight));
    env.mem.wr_log.delete();
  endtask

  task run();
    lsn_chain_seq ch;
    bit ok;
    env.start();
    env.init();
    // ---------------------------------------------------------- 1, 2
    abort_mid_stripe(2, 40'h23_0000_0000);
    ch = one_layer(3, 1'b1);
    env.run_chain(ch, 40'h24_0000_0000, ok);
    if (!ok) fail("the layer after the first abort did not end");
    // ---------------------------------------------------------- 3
    abort_mid_stripe(9, 40'h25_0000_0000);
    ch = new();
    if (!ch.randomize() || !ch.build()) begin
      fail("restart chain could not be randomized");
      return;
    end
    env.run_chain(ch, 40'h26_0000_0000, ok);
    if (!ok) fail("the chain after the second abort did not end");
  endtask
endclass
