// ----------------------------------------------------------------------------
// lsn_test_err_i8: INT8 error cases raised through lsn_npu, the scenario taken
// from the test name top_err_i8_<scenario> (+name). Checks are those of
// lsn_test_err_base (safety registers and ports, first-error capture of
// source, layer tag and address, the end of the chain, a good layer after).
// Every layer is a single-row-mode INT8 layer (3x3, padding 1, K = 1).
//   padbyte   a segment with an odd count of non-zero values in row 5 of
//             group 1 gets a non-zero pad byte (the high byte of its last
//             list word; stream format page, INT8 streams): FORMAT_ERR,
//             source FORMAT, address = the byte address of the pad byte.
//   padbit    a padding bit set in the last segment of row 5 of group 1 (60
//             pixels per row, bits 15:12 of the last segment are padding):
//             FORMAT_ERR, source FORMAT, address = that segment's address.
//   version   a VERSION 0x01 descriptor with CTRL.INT8 (and DESC_CRC
//             rewritten): descriptor error, rule RSVD_CTRL (descriptor page:
//             in VERSION 0x01 the INT8 bit is reserved), source DESC_ERR,
//             address = the descriptor's address, the layer not started.
// The model predicts each code and address first (a layer error: status
// written back, IRQ_STATUS ERROR, CHAIN_DONE, LAYER_DONE, no fault output).
// ----------------------------------------------------------------------------
class lsn_test_err_i8 extends lsn_test_err_base;
  localparam bit [39:0] BASE = 40'h61_0000_0000;
  localparam bit [39:0] BASE_OK = 40'h6F_0000_0000;
  localparam bit [31:0] IRQ_LE_END = IRQ_E | IRQ_C | IRQ_L;

  lsn_chain_seq ch;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    ch = new();
  endfunction

  local function lsn_layer_cfg mk_layer8(int h, int w, int nin, int cpg, int nout);
    lsn_layer_cfg l = new();
    l.int8 = 1'b1;
    l.h = h;
    l.w = w;
    l.nin = nin;
    l.cpg = cpg;
    l.kh = 3;
    l.kw = 3;
    l.pad_t = 1;
    l.pad_b = 1;
    l.pad_l = 1;
    l.pad_r = 1;
    l.nout = nout;
    l.np = nout;
    l.clog2 = 0;
    l.shift = 6;
    l.relu = 1'b1;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = 2;
    l.post_randomize();
    return l;
  endfunction

  // INT8 stream layout: a segment of k values is 1 + ceil(k/2) words.
  local function int pair_words8(lsn_layer_cfg l, int y, int g);
    int n = 0;
    for (int s = 0; s < nsegs(l, g); s++) n += 1 + (seg_nnz(l, y, g, s) + 1) / 2;
    return n;
  endfunction

  local function longint seg_word8(lsn_layer_cfg l, int y, int g, int s);
    longint n = 0;
    for (int r = 0; r < y; r++) n += pair_words8(l, r, g);
    for (int q = 0; q < s; q++) n += 1 + (seg_nnz(l, y, g, q) + 1) / 2;
    return n;
  endfunction

  local function bit [39:0] grp_addr(int g, longint word);
    return env.bld.in_base[0] + 40'(longint'(g) * env.bld.in_stride[0]) + 40'(2 * word);
  endfunction

  local task automatic load_one(lsn_layer_cfg l, bit [39:0] base);
    ch.set_single(l);
    $display("[%s] %s", name, ch.sprint());
    env.load_chain(ch, base);
  endtask

  // Predict, check the model's code (and address), run, check the end.
  local task automatic run_err(lsn_layer_cfg l, bit [7:0] code, string rule, int src,
                               bit [39:0] addr);
    lsn_ref_layer_result r;
    bit [31:0] wb;
    bit [31:0] irq_acc;
    bit ok;
    env.sb.predict(env.snapshot(), env.bld.head);
    r = env.sb.last_layer();
    if (r == null || r.status != code || (rule != "" && r.rule != rule) ||
        (rule == "" && r.err_addr != addr)) begin
      fail($sformatf(
           "the model predicts %s, expected code %02h %s at %010h",
           (r == null) ? "nothing" : r.sprint(),
           code,
           rule,
           addr
           ));
      return;
    end
    wb = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
    reset_probe();
    env.mem.clear_counters();
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    end_chain(env.chain_budget(ch), irq_acc, ok);
    if (!ok) return;
    check_safety(src, '0, l.tag, addr, -1);
    check_end(END_LAYER_ERR, irq_acc, IRQ_LE_END, l.tag, env.bld.head, wb);
  endtask

  local task automatic sc_padbyte();
    lsn_layer_cfg l = mk_layer8(8, 10, 12, 6, 16);
    int g = 1;
    int y = -1, s = -1;
    longint wd;
    bit [39:0] a;
    // the first segment with an odd count from row 5 of group 1 on
    for (int r = 5; r < int'(l.h) && s < 0; r++)
    for (int q = 0; q < nsegs(l, g) && s < 0; q++)
    if (seg_nnz(l, r, g, q) % 2 == 1) begin
      y = r;
      s = q;
    end
    if (s < 0) begin
      fail("no INT8 segment with an odd count of values in group 1 from row 5 on");
      return;
    end
    load_one(l, BASE);
    wd = seg_word8(l, y, g, s) + (seg_nnz(l, y, g, s) + 1) / 2;  // last list word
    a  = grp_addr(g, wd) + 40'd1;  // its high byte, the pad byte
    if (env.mem.read8(a) != 8'h00) begin
      fail($sformatf("the pad byte at %010h is %02h before the test sets it", a, env.mem.read8(a)));
      return;
    end
    env.mem.write8(a, 8'h5A);
    $display("[%s] pad byte of row %0d group %0d segment %0d at %010h set to 0x5A", name, y, g, s,
             a);
    run_err(l, LSN_ST_FORMAT_ERR, "", LSN_ES_FORMAT, a);
  endtask

  local task automatic sc_padbit();
    lsn_layer_cfg l = mk_layer8(8, 10, 12, 6, 16);
    int y = 5, g = 1;
    int s;
    bit [39:0] a;
    load_one(l, BASE);
    s = nsegs(l, g) - 1;
    a = grp_addr(g, seg_word8(l, y, g, s));
    env.mem.write8(a + 40'd1, env.mem.read8(a + 40'd1) | 8'h80);
    $display("[%s] padding bit 15 set in the last segment of row %0d, group %0d at %010h", name, y,
             g, a);
    run_err(l, LSN_ST_FORMAT_ERR, "", LSN_ES_FORMAT, a);
  endtask

  // DESC_CRC over bytes 0x00-0x6B of the descriptor at d, written back.
  local task automatic fix_crc(bit [39:0] d);
    bit [7:0] q[$];
    bit [31:0] crc;
    for (int i = 0; i < LSN_DESC_CRC_LEN; i++) q.push_back(env.mem.read8(d + 40'(i)));
    crc = env.bld.crc32(q);
    env.mem.write32(d + 40'(LSN_DO_DESC_CRC), crc);
  endtask

  local task automatic sc_version();
    lsn_layer_cfg l = mk_layer8(8, 8, 8, 8, 16);
    bit [39:0] d;
    bit [31:0] mw;
    load_one(l, BASE);
    d  = env.bld.head;
    mw = env.mem.read32(d + 40'(LSN_DO_MAGIC));
    mw[LSN_DM_VER_LSB+:8] = 8'(LSN_DESC_VERSION);
    env.mem.write32(d + 40'(LSN_DO_MAGIC), mw);
    env.mem.write32(d + 40'(LSN_DO_KBYTES), 32'h0);  // KERNEL_BYTES is reserved in VERSION 0x01
    fix_crc(d);
    $display("[%s] descriptor at %010h: VERSION 0x01 with CTRL %08h (INT8 set)", name, d,
             env.mem.read32(d + 40'(LSN_DO_CTRL)));
    run_err(l, LSN_ST_DESC_ERR, "RSVD_CTRL", LSN_ES_DESC_ERR, d);
  endtask

  task run();
    string scn;
    if (name.len() <= 11 || name.substr(0, 10) != "top_err_i8_") begin
      fail($sformatf("test name %s does not name a scenario (top_err_i8_<scenario>)", name));
      return;
    end
    scn = name.substr(11, name.len() - 1);
    env.start();
    start_probes();
    env.init();
    env.mem.rd_latency = 20;
    case (scn)
      "padbyte": sc_padbyte();
      "padbit": sc_padbit();
      "version": sc_version();
      default: begin
        fail($sformatf("unknown scenario %s", scn));
        return;
      end
    endcase
    recover(BASE_OK);
  endtask
endclass
