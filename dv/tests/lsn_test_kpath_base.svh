// ----------------------------------------------------------------------------
// lsn_test_kpath_base: common part of the kernel-path tests (compressed
// weights, next-pass prefetch, kernel format errors, kernel-load figures).
//
// Kernel-pass probe: lsn_kload_probe (bound to lsn_kmem_loader from tb_top)
// calls kload_probe_note() every core cycle; each kernel pass started
// (kp_start) gets a record: its core cycle, whether it came alone (a
// prefetch) or with a pass_start, the cycle of its last bank or bias write,
// the beats the loader took and the cycle its done level was first seen
// high after it. Records are only observations (when, how many): expected
// values come from the scoreboard's model and the specification.
// The class extends the error tests' base (probes and checks of the safety
// registers, for the format-error scenarios). It sets env.bld to an
// lsn_wcomp_builder, so that layers with WCOMP
// get their compressed blob (descriptor page, INT8 and compressed weights),
// and gives layer builders, the walk of a compressed pass's segments in
// memory (kernel memory page, INT8 and compressed blobs) and descriptor
// field rewrites with a new DESC_CRC.
// ----------------------------------------------------------------------------
typedef struct {
  longint t_start;  // core cycle of kp_start
  bit alone;  // kp_start without pass_start: the next pass's kernel (prefetch)
  longint t_last_wr;  // last kw or bias write after it (-1: none yet)
  int unsigned beats;  // kd beats taken
} kprb_rec_t;

longint unsigned kprb_cyc = 0;  // core cycles since the bench started
kprb_rec_t kprb[$];
longint kprb_ps[$];  // core cycles of the pass starts
int unsigned kprb_kf = 0;  // kf_ev pulses

function automatic void kload_probe_note(bit [5:0] ev);
  kprb_cyc++;
  if (ev[0]) begin
    kprb_rec_t r;
    r.t_start = longint'(kprb_cyc);
    r.alone = !ev[1];
    r.t_last_wr = -1;
    r.beats = 0;
    kprb.push_back(r);
  end
  if (ev[1]) kprb_ps.push_back(longint'(kprb_cyc));
  if (kprb.size() != 0) begin
    if (ev[2] && !ev[0]) kprb[$].t_last_wr = longint'(kprb_cyc);
    if (ev[4] && !ev[0]) kprb[$].beats++;
  end
  if (ev[5]) kprb_kf++;
endfunction

virtual class lsn_test_kpath_base extends lsn_test_err_base;
  lsn_wcomp_builder wb;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    wb = new();
    env.bld = wb;
  endfunction

  function void probe_clear();
    kprb.delete();
    kprb_ps.delete();
    kprb_kf = 0;
  endfunction

  function int unsigned n_prefetch();
    int unsigned n = 0;
    foreach (kprb[i]) if (kprb[i].alone) n++;
    return n;
  endfunction

  // A layer with every field set (K = 2^clog2); payload from post_randomize.
  function lsn_layer_cfg mk(int h, int w, int nin, int cpg, int k, int nout, int np, int clog2,
                            int dens_q, bit wcomp, int unsigned wt_dens_pct, bit int8 = 1'b0);
    lsn_layer_cfg l = new();
    l.h = h;
    l.w = w;
    l.nin = nin;
    l.cpg = cpg;
    l.kh = k;
    l.kw = k;
    l.pad_t = k / 2;
    l.pad_b = k / 2;
    l.pad_l = k / 2;
    l.pad_r = k / 2;
    l.nout = nout;
    l.np = np;
    l.clog2 = clog2;
    l.shift = 8;
    l.relu = 1'b1;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = dens_q;
    l.int8 = int8;
    l.wcomp = wcomp;
    l.wt_dens_pct = wt_dens_pct;
    l.wt_range = int8 ? 100 : 64;
    l.post_randomize();
    return l;
  endfunction

  // ------------------------------------------------------------ compressed blob in memory
  // Segments of pass p of layer i of the loaded chain: the byte address of each map
  // word and its count of non-zero entries; part_lo/part_hi: the pass's part.
  function void wc_segments(lsn_layer_cfg l, int i, int p, ref bit [39:0] maps[$], ref int cnts[$],
                            output bit [39:0] part_lo, output bit [39:0] part_hi,
                            output bit [39:0] seg_end);
    bit [39:0] a = env.bld.kbase[i];
    maps.delete();
    cnts.delete();
    for (int q = 0; q <= p; q++) begin
      int npp = l.npp(q);
      int rw = l.int8 ? (npp + 15) / 16 * 16 : (npp + 7) / 8 * 8;
      longint ent = longint'(l.nin) * l.kh * l.kw * rw;
      bit [39:0] s = a;
      a += 40'((npp + 3) / 4 * 16);
      for (longint e = 0; e < ent; e += 16) begin
        bit [15:0] m = {env.mem.read8(a + 40'd1), env.mem.read8(a)};
        int c = $countones(m);
        if (q == p) begin
          maps.push_back(a);
          cnts.push_back(c);
        end
        a += 40'(2 + (l.int8 ? 2 * ((c + 1) / 2) : 2 * c));
      end
      if (q == p) begin
        part_lo = s;
        seg_end = a;
      end
      a = s + 40'((longint'(a - s) + 15) / 16 * 16);
      if (q == p) part_hi = a;
    end
  endfunction

  // Rewrites a 32-bit word of descriptor d and its DESC_CRC.
  task automatic desc_write32(bit [39:0] d, int off, bit [31:0] v);
    bit [7:0] q[$];
    bit [31:0] crc;
    env.mem.write32(d + 40'(off), v);
    for (int i = 0; i < LSN_DESC_CRC_LEN; i++) q.push_back(env.mem.read8(d + 40'(i)));
    crc = env.bld.crc32(q);
    env.mem.write32(d + 40'(LSN_DO_DESC_CRC), crc);
  endtask
endclass
