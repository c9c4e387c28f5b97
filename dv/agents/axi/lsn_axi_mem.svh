// ----------------------------------------------------------------------------
// lsn_axi_mem: AXI4 subordinate memory model on the bus clock (lsn_axi_if).
//
// Memory: sparse bytes (associative array over the 40-bit address space); a
// byte never written reads as 0. load_image / dump_region use the memory-image
// format of the layer cases ('@<hex byte address>', then 32-hex-digit 16-byte
// words, bits 7:0 = the byte at the lowest address).
// Timing, per rising edge of aclk (cb_sub samples, then the model drives):
// AR and AW are taken when ARREADY/AWREADY (random, p_arready / p_awready
// percent of cycles) meet VALID. A read burst may answer rd_latency (+ up to
// rd_jitter) cycles after its AR handshake; a write burst answers B
// wr_latency cycles after its last W beat has met its AW. W beats may come
// before their AW (AXI4): they queue and are matched to AWs in order.
// RVALID and BVALID appear only in p_rvalid / p_bvalid percent of the cycles
// they could; WREADY in p_wready percent. Ordering: responses of one ID stay
// in order; with rd_ooo / wr_ooo set, R bursts of different IDs are chosen at
// random at burst granularity (a burst is never interleaved with another) and
// B responses likewise. Ranges: add_rd_err / add_wr_err answer SLVERR or
// DECERR for beats touching [lo, hi) (write bytes there are not stored);
// add_rd_withhold / add_wr_withhold never answer a burst touching the range
// (later bursts of that ID wait behind it, as AXI ordering requires) until
// release_rd_withhold / release_wr_withhold remove the ranges of that
// direction: every burst they held then answers as an ordinary one (at once
// when its latency has passed; a write still takes all its W beats first).
// add_rd_slow(lo, hi, latency, pct): a read burst touching [lo, hi) answers
// after that latency (no jitter) and shows RVALID in pct percent of the
// cycles instead of rd_latency and p_rvalid (a slow memory region).
// Measurements (bus cycles, cyc counts from the start of run()): n_ar, n_r,
// n_aw, n_w, n_b handshakes, first_* / last_* cycles of each (-1 = none yet),
// clear_counters(); n_r_ph, first_ar_ph and last_r_ph count the same for the
// read bursts at or above meas_lo only (a phase of a layer, such as the kernel and
// input loads above the descriptors); w_times keeps the cycle of every W handshake when
// keep_w_times is set. wr_log keeps the byte ranges written with a strobe.
// Reset: while aresetn is low every burst in flight is dropped and the model
// drives its valids and readies low.
// ----------------------------------------------------------------------------
class lsn_axi_mem #(
    int DW  = 128,
    int IDW = 4,
    int AW  = 40
);
  localparam int NB = DW / 8;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    bit [IDW-1:0]    id;
    bit [39:0]       addr;
    int unsigned     len;
    int unsigned     size;
    longint          t_ready;
    int unsigned     beat;
    bit              withheld;
    longint unsigned seq;
    int unsigned     p_valid;  // RVALID percent of this read burst
  } burst_t;

  typedef struct {
    bit [DW-1:0] data;
    bit [NB-1:0] strb;
    bit          last;
  } wbeat_t;

  typedef struct {
    bit [IDW-1:0]    id;
    bit [1:0]        resp;
    longint          t_ready;
    bit              withheld;
    longint unsigned seq;
  } bresp_t;

  typedef struct {
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0]  resp;
  } range_t;

  typedef struct {
    bit [39:0] lo;
    bit [39:0] hi;
  } wr_rec_t;

  virtual lsn_axi_if #(
      .DW (DW),
      .IDW(IDW),
      .AW (AW)
  ) vif;

  bit [7:0] m[bit [39:0]];
  // settings
  int unsigned rd_latency = 20;
  int unsigned rd_jitter = 0;
  int unsigned wr_latency = 4;
  int unsigned p_arready = 100;
  int unsigned p_rvalid = 100;
  int unsigned p_awready = 100;
  int unsigned p_wready = 100;
  int unsigned p_bvalid = 100;
  bit rd_ooo = 1'b1;
  bit wr_ooo = 1'b1;
  int unsigned max_rd_bursts = 0;  // bursts accepted and not answered; 0: no limit
  int unsigned max_wr_bursts = 0;
  bit keep_wr_log = 1'b1;
  bit verbose = 1'b0;
  // measurements
  longint unsigned cyc = 0;
  longint unsigned n_ar, n_r, n_aw, n_w, n_b;
  longint first_ar, last_ar, first_r, last_r, first_aw, last_aw;
  longint first_w, last_w, first_b, last_b;
  longint unsigned n_rd_err_beats, n_wr_err_bursts;
  bit [AW-1:0] meas_lo = '0;  // read bursts at or above this address form the phase
  longint unsigned n_r_ph;
  longint first_ar_ph, last_r_ph;
  int unsigned errors = 0;  // protocol faults the model saw
  wr_rec_t wr_log[$];
  bit keep_w_times = 1'b0;
  longint unsigned w_times[$];  // cycle of every W handshake (keep_w_times)
  // state
  local range_t rd_err[$];
  local range_t wr_err[$];
  local range_t rd_hold[$];
  local range_t wr_hold[$];
  local range_t rd_slow[$];
  local int unsigned rd_slow_lat[$];
  local int unsigned rd_slow_pct[$];
  local burst_t rd_q[$];
  local burst_t aw_q[$];
  local wbeat_t w_q[$];
  local bresp_t b_q[$];
  local int r_cur = -1;  // index in rd_q of the burst being sent
  local int b_cur = -1;
  local bit [1:0] aw_resp[$];  // error response collected per AW in aw_q
  local bit aw_hold[$];
  local longint unsigned seq_n = 0;
  // driven outputs (what the bus shows until the next edge)
  local bit arready_q, rvalid_q, awready_q, wready_q, bvalid_q;

  function new(
  virtual lsn_axi_if #(
  .DW (DW),
  .IDW(IDW),
  .AW (AW)
  ) vif_i);
    vif = vif_i;
    clear_counters();
  endfunction

  // ------------------------------------------------------------ memory
  function bit [7:0] read8(bit [39:0] a);
    return m.exists(a) ? m[a] : 8'h00;
  endfunction

  function void write8(bit [39:0] a, bit [7:0] d);
    m[a] = d;
  endfunction

  function bit [31:0] read32(bit [39:0] a);
    return {read8(a + 40'd3), read8(a + 40'd2), read8(a + 40'd1), read8(a)};
  endfunction

  function void write32(bit [39:0] a, bit [31:0] d);
    for (int k = 0; k < 4; k++) write8(a + 40'(k), d[8*k+:8]);
  endfunction

  function void clear_memory();
    m.delete();
  endfunction

  // Returns the 16-byte words read, or -1 for a missing file or a bad line.
  function int load_image(string path);
    int fd;
    int n = 0;
    string tok;
    bit [39:0] a = '0;
    bit [127:0] v;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if (tok.len() == 0) continue;
      if (tok[0] == "@") begin
        if ($sscanf(tok.substr(1, tok.len() - 1), "%h", a) != 1) begin
          $fclose(fd);
          return -1;
        end
      end else begin
        if (tok.len() > 32 || $sscanf(tok, "%h", v) != 1) begin
          $fclose(fd);
          return -1;
        end
        for (int k = 0; k < 16; k++) write8(a + 40'(k), v[8*k+:8]);
        a += 40'd16;
        n++;
      end
    end
    $fclose(fd);
    return n;
  endfunction

  // Writes [a, a+n) rounded out to whole 16-byte words as one region.
  function void dump_region(int fd, bit [39:0] a, longint unsigned n);
    bit [39:0] lo = {a[39:4], 4'h0};
    longint unsigned words = (longint'(a[3:0]) + n + 15) / 16;
    bit [127:0] v;
    $fwrite(fd, "@%0h\n", lo);
    for (longint unsigned i = 0; i < words; i++) begin
      for (int k = 0; k < 16; k++) v[8*k+:8] = read8(lo + 40'(16 * i + k));
      $fwrite(fd, "%032h\n", v);
    end
  endfunction

  // ------------------------------------------------------------ ranges
  function void add_rd_err(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp = RESP_SLVERR);
    range_t r = '{lo, hi, resp};
    rd_err.push_back(r);
  endfunction

  function void add_wr_err(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp = RESP_SLVERR);
    range_t r = '{lo, hi, resp};
    wr_err.push_back(r);
  endfunction

  function void add_rd_withhold(bit [39:0] lo, bit [39:0] hi);
    range_t r = '{lo, hi, RESP_OKAY};
    rd_hold.push_back(r);
  endfunction

  function void add_rd_slow(bit [39:0] lo, bit [39:0] hi, int unsigned latency,
                            int unsigned pct);
    range_t r = '{lo, hi, RESP_OKAY};
    rd_slow.push_back(r);
    rd_slow_lat.push_back(latency);
    rd_slow_pct.push_back(pct);
  endfunction

  function void add_wr_withhold(bit [39:0] lo, bit [39:0] hi);
    range_t r = '{lo, hi, RESP_OKAY};
    wr_hold.push_back(r);
  endfunction

  // Ends the read withholding: the ranges go and every withheld read burst
  // may answer.
  function void release_rd_withhold();
    rd_hold.delete();
    foreach (rd_q[i]) rd_q[i].withheld = 1'b0;
  endfunction

  // Ends the write withholding: the ranges go and every withheld B (and
  // that of a burst still taking W beats) may answer.
  function void release_wr_withhold();
    wr_hold.delete();
    foreach (b_q[i]) b_q[i].withheld = 1'b0;
    foreach (aw_hold[i]) aw_hold[i] = 1'b0;
  endfunction

  function void clear_ranges();
    rd_err.delete();
    wr_err.delete();
    rd_hold.delete();
    wr_hold.delete();
    rd_slow.delete();
    rd_slow_lat.delete();
    rd_slow_pct.delete();
  endfunction

  local static function bit overlaps(const ref range_t q[$], input bit [39:0] a,
                                     input longint unsigned n, output bit [1:0] resp);
    longint unsigned lo = a;
    longint unsigned hi = lo + n;
    resp = RESP_OKAY;
    foreach (q[i])
    if (lo < longint'(q[i].hi) && longint'(q[i].lo) < hi) begin
      resp = q[i].resp;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------ status
  function void clear_counters();
    n_ar = 0;
    n_r = 0;
    n_aw = 0;
    n_w = 0;
    n_b = 0;
    first_ar = -1;
    last_ar = -1;
    first_r = -1;
    last_r = -1;
    first_aw = -1;
    last_aw = -1;
    first_w = -1;
    last_w = -1;
    first_b = -1;
    last_b = -1;
    n_rd_err_beats = 0;
    n_wr_err_bursts = 0;
    n_r_ph = 0;
    first_ar_ph = -1;
    last_r_ph = -1;
    w_times.delete();
  endfunction

  // Bursts accepted and not yet answered (withheld ones included).
  function int unsigned rd_outstanding();
    return rd_q.size();
  endfunction

  function int unsigned wr_outstanding();
    return aw_q.size() + b_q.size();
  endfunction

  function int unsigned rd_withheld();
    int unsigned n = 0;
    foreach (rd_q[i]) if (rd_q[i].withheld) n++;
    return n;
  endfunction

  function int unsigned wr_withheld();
    int unsigned n = 0;
    foreach (b_q[i]) if (b_q[i].withheld) n++;
    foreach (aw_hold[i]) if (aw_hold[i]) n++;
    return n;
  endfunction

  function int unsigned w_beats_waiting();
    return w_q.size();
  endfunction

  local function void fail(string msg);
    errors++;
    $display("[lsn_axi_mem] cycle %0d: %s", cyc, msg);
  endfunction

  local function bit chance(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99, 0) < pct);
  endfunction

  // Address of beat b of an INCR burst.
  local static function bit [39:0] beat_addr(bit [39:0] a, int unsigned size, int unsigned b);
    bit [39:0] aligned = a & ~((40'd1 << size) - 40'd1);
    return (b == 0) ? a : aligned + 40'(b << size);
  endfunction

  // ------------------------------------------------------------ main loop
  local function void reset_state();
    rd_q.delete();
    aw_q.delete();
    aw_resp.delete();
    aw_hold.delete();
    w_q.delete();
    b_q.delete();
    r_cur     = -1;
    b_cur     = -1;
    arready_q = 1'b0;
    rvalid_q  = 1'b0;
    awready_q = 1'b0;
    wready_q  = 1'b0;
    bvalid_q  = 1'b0;
  endfunction

  local task automatic drive_idle();
    vif.cb_sub.arready <= 1'b0;
    vif.cb_sub.rvalid  <= 1'b0;
    vif.cb_sub.rid     <= '0;
    vif.cb_sub.rdata   <= '0;
    vif.cb_sub.rresp   <= '0;
    vif.cb_sub.rlast   <= 1'b0;
    vif.cb_sub.awready <= 1'b0;
    vif.cb_sub.wready  <= 1'b0;
    vif.cb_sub.bvalid  <= 1'b0;
    vif.cb_sub.bid     <= '0;
    vif.cb_sub.bresp   <= '0;
  endtask

  task automatic run();
    reset_state();
    drive_idle();
    forever begin
      @(vif.cb_sub);
      cyc++;
      if (!vif.aresetn) begin
        reset_state();
        drive_idle();
        continue;
      end
      take_ar();
      take_aw();
      take_w();
      match_w();
      finish_r();
      finish_b();
      drive_ar_aw_w();
      drive_r();
      drive_b();
    end
  endtask

  local function void note(ref longint first, ref longint last);
    if (first < 0) first = longint'(cyc);
    last = longint'(cyc);
  endfunction

  local function void take_ar();
    burst_t b;
    bit [1:0] unused;
    if (!(arready_q && vif.cb_sub.arvalid)) return;
    n_ar++;
    note(first_ar, last_ar);
    b.id       = vif.cb_sub.arid;
    b.addr     = 40'(vif.cb_sub.araddr);
    b.len      = vif.cb_sub.arlen;
    b.size     = vif.cb_sub.arsize;
    b.beat     = 0;
    b.t_ready  = longint'(cyc) + rd_latency + ((rd_jitter > 0) ? $urandom_range(rd_jitter, 0) : 0);
    b.seq      = seq_n++;
    if (b.addr >= 40'(meas_lo) && first_ar_ph < 0) first_ar_ph = longint'(cyc);
    b.withheld = overlaps(rd_hold, b.addr, longint'(b.len + 1) << b.size, unused);
    b.p_valid  = p_rvalid;
    foreach (rd_slow[i]) begin
      range_t one[$];
      one.push_back(rd_slow[i]);
      if (overlaps(one, b.addr, longint'(b.len + 1) << b.size, unused)) begin
        b.t_ready = longint'(cyc) + rd_slow_lat[i];
        b.p_valid = rd_slow_pct[i];
        break;
      end
    end
    if (vif.cb_sub.arburst != 2'b01)
      fail($sformatf("AR burst type %0d is not INCR", vif.cb_sub.arburst));
    if ((1 << b.size) > NB) fail($sformatf("ARSIZE %0d wider than the bus", b.size));
    rd_q.push_back(b);
    if (verbose)
      $display(
          "[lsn_axi_mem] cycle %0d: AR id %0d addr %010h len %0d%s",
          cyc,
          b.id,
          b.addr,
          b.len,
          b.withheld ? " (withheld)" : ""
      );
  endfunction

  local function void take_aw();
    burst_t b;
    bit [1:0] unused;
    if (!(awready_q && vif.cb_sub.awvalid)) return;
    n_aw++;
    note(first_aw, last_aw);
    b.id       = vif.cb_sub.awid;
    b.addr     = 40'(vif.cb_sub.awaddr);
    b.len      = vif.cb_sub.awlen;
    b.size     = vif.cb_sub.awsize;
    b.beat     = 0;
    b.t_ready  = 0;
    b.seq      = seq_n++;
    b.withheld = overlaps(wr_hold, b.addr, longint'(b.len + 1) << b.size, unused);
    if (vif.cb_sub.awburst != 2'b01)
      fail($sformatf("AW burst type %0d is not INCR", vif.cb_sub.awburst));
    if ((1 << b.size) > NB) fail($sformatf("AWSIZE %0d wider than the bus", b.size));
    aw_q.push_back(b);
    aw_resp.push_back(RESP_OKAY);
    aw_hold.push_back(b.withheld);
    if (verbose)
      $display(
          "[lsn_axi_mem] cycle %0d: AW id %0d addr %010h len %0d%s",
          cyc,
          b.id,
          b.addr,
          b.len,
          b.withheld ? " (withheld)" : ""
      );
  endfunction

  local function void take_w();
    wbeat_t w;
    if (!(wready_q && vif.cb_sub.wvalid)) return;
    n_w++;
    note(first_w, last_w);
    if (keep_w_times) w_times.push_back(cyc);
    w.data = vif.cb_sub.wdata;
    w.strb = vif.cb_sub.wstrb;
    w.last = vif.cb_sub.wlast;
    w_q.push_back(w);
  endfunction

  // Applies queued W beats to the oldest AWs (AXI4 has no WID: W data follow
  // the AW order).
  local function void match_w();
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      wbeat_t w = w_q.pop_front();
      bit [39:0] ba = beat_addr(aw_q[0].addr, aw_q[0].size, aw_q[0].beat);
      bit [39:0] bus = ba & ~40'(NB - 1);
      int unsigned lane_lo = ba % NB;
      int unsigned lane_hi = (int'((ba & ~((40'd1 << aw_q[0].size) - 40'd1)) % NB)) +
          (1 << aw_q[0].size) - 1;
      bit is_last = (aw_q[0].beat == aw_q[0].len);
      int lo_w = -1;
      int hi_w = -1;
      bit [1:0] er;
      if (w.last != is_last)
        fail($sformatf(
             "WLAST %0b on beat %0d of a burst of %0d beats (AW id %0d addr %010h)",
             w.last,
             aw_q[0].beat + 1,
             aw_q[0].len + 1,
             aw_q[0].id,
             aw_q[0].addr
             ));
      for (int k = 0; k < NB; k++) begin
        if (!w.strb[k]) continue;
        if (k < lane_lo || k > lane_hi) begin
          fail($sformatf("WSTRB lane %0d outside the beat's bytes (addr %010h)", k, ba));
          continue;
        end
        if (overlaps(wr_err, bus + 40'(k), 1, er)) begin
          if (aw_resp[0] == RESP_OKAY) aw_resp[0] = er;
          continue;
        end
        write8(bus + 40'(k), w.data[8*k+:8]);
        if (lo_w < 0) lo_w = k;
        if (hi_w >= 0 && k != hi_w + 1 && keep_wr_log) begin
          wr_rec_t r = '{bus + 40'(lo_w), bus + 40'(hi_w + 1)};
          wr_log.push_back(r);
          lo_w = k;
        end
        hi_w = k;
      end
      if (lo_w >= 0 && keep_wr_log) begin
        wr_rec_t r = '{bus + 40'(lo_w), bus + 40'(hi_w + 1)};
        wr_log.push_back(r);
      end
      if (is_last) begin
        bresp_t b;
        b.id       = aw_q[0].id;
        b.resp     = aw_resp[0];
        b.withheld = aw_hold[0];
        b.t_ready  = longint'(cyc) + wr_latency;
        b.seq      = aw_q[0].seq;
        if (b.resp != RESP_OKAY) n_wr_err_bursts++;
        b_q.push_back(b);
        void'(aw_q.pop_front());
        void'(aw_resp.pop_front());
        void'(aw_hold.pop_front());
      end else begin
        aw_q[0].beat++;
      end
    end
  endfunction

  local function void finish_r();
    if (!(rvalid_q && vif.cb_sub.rready)) return;
    n_r++;
    note(first_r, last_r);
    if (rd_q[r_cur].addr >= 40'(meas_lo)) begin
      n_r_ph++;
      last_r_ph = longint'(cyc);
    end
    if (rd_q[r_cur].beat == rd_q[r_cur].len) begin
      rd_q.delete(r_cur);
      r_cur = -1;
    end else begin
      rd_q[r_cur].beat++;
    end
    rvalid_q = 1'b0;
  endfunction

  local function void finish_b();
    if (!(bvalid_q && vif.cb_sub.bready)) return;
    n_b++;
    note(first_b, last_b);
    b_q.delete(b_cur);
    b_cur    = -1;
    bvalid_q = 1'b0;
  endfunction

  local task automatic drive_ar_aw_w();
    arready_q = chance(p_arready) && (max_rd_bursts == 0 || rd_q.size() < max_rd_bursts);
    awready_q = chance(p_awready) &&
        (max_wr_bursts == 0 || aw_q.size() + b_q.size() < max_wr_bursts);
    wready_q = chance(p_wready);
    vif.cb_sub.arready <= arready_q;
    vif.cb_sub.awready <= awready_q;
    vif.cb_sub.wready  <= wready_q;
  endtask

  // Picks the next R burst: ready, not withheld, and the oldest of its ID.
  local function int pick_r();
    int cand[$];
    foreach (rd_q[i]) begin
      bit older = 1'b0;
      if (rd_q[i].withheld || rd_q[i].t_ready > longint'(cyc)) continue;
      for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older = 1'b1;
      if (older) continue;
      cand.push_back(i);
      if (!rd_ooo) break;
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1, 0)];
  endfunction

  local function int pick_b();
    int cand[$];
    foreach (b_q[i]) begin
      bit older = 1'b0;
      if (b_q[i].withheld || b_q[i].t_ready > longint'(cyc)) continue;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1'b1;
      if (older) continue;
      cand.push_back(i);
      if (!wr_ooo) break;
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1, 0)];
  endfunction

  local task automatic drive_r();
    bit [DW-1:0] d;
    bit [39:0] ba;
    bit [39:0] bus;
    bit [1:0] er;
    if (rvalid_q) return;  // a beat is shown and waits for RREADY
    if (r_cur < 0) r_cur = pick_r();
    if (r_cur < 0 || !chance(rd_q[r_cur].p_valid)) begin
      vif.cb_sub.rvalid <= 1'b0;
      return;
    end
    ba  = beat_addr(rd_q[r_cur].addr, rd_q[r_cur].size, rd_q[r_cur].beat);
    bus = ba & ~40'(NB - 1);
    for (int k = 0; k < NB; k++) d[8*k+:8] = read8(bus + 40'(k));
    if (!overlaps(rd_err, ba, 1 << rd_q[r_cur].size, er)) er = RESP_OKAY;
    else n_rd_err_beats++;
    rvalid_q = 1'b1;
    vif.cb_sub.rvalid <= 1'b1;
    vif.cb_sub.rid    <= rd_q[r_cur].id;
    vif.cb_sub.rdata  <= (er == RESP_OKAY) ? d : '0;
    vif.cb_sub.rresp  <= er;
    vif.cb_sub.rlast  <= (rd_q[r_cur].beat == rd_q[r_cur].len);
  endtask

  local task automatic drive_b();
    if (bvalid_q) return;
    if (b_cur < 0) b_cur = pick_b();
    if (b_cur < 0 || !chance(p_bvalid)) begin
      vif.cb_sub.bvalid <= 1'b0;
      return;
    end
    bvalid_q = 1'b1;
    vif.cb_sub.bvalid <= 1'b1;
    vif.cb_sub.bid    <= b_q[b_cur].id;
    vif.cb_sub.bresp  <= b_q[b_cur].resp;
  endtask
endclass
