// ----------------------------------------------------------------------------
// wdma_env.svh: common harness of the lsn_wdma unit tests.
//
// Included once inside the bench module tb_wdma, which declares NAME (the
// test name of every message) before it. Written from the write DMA page, the
// lsn_wdma section of the unit-interfaces page and the architecture page
// (sections 3, 6, 8, 9, 11); the RTL was read for port names only.
//  * PRE-like producer: the words of a pass in bundles of random counts 1..8
//    (unused words of a bundle random), random wd_valid gaps, wd_last on the
//    last bundle, valid and payload held until ready.
//  * seq-like write-back requester (16 bytes at a 16-byte-aligned address).
//  * AXI subordinate on the core-side AW/W/B ports: sparse byte memory,
//    random AW and W back-pressure, W accepted before its AW, B after a
//    random latency returned out of order across IDs with gaps, SLVERR/DECERR
//    and withheld B by address range. Off by default: stray B (an ID with
//    no outstanding burst, tb_wdma_protocol), expected to raise berr_ev at
//    address 0.
//  * Expected stream: the pass's words at PC_OUT_BASE + 2*i, cut by the
//    bound check (rem from LC_OUT_STR) and by 16-beat windows into the exact
//    burst list; strobes all ones but on the last partial beat; byte count
//    and zlib CRC-32 (computed here bit by bit from the zlib definition, the
//    check value of "123456789" compared with zlib's 0xCBF43926 at start).
// Stimulus from the test body runs at the falling edge, the models at the
// rising edge. lsn_wdma_chk and the common checkers are bound.
// ----------------------------------------------------------------------------
`include "lsn_defs.vh"

localparam int DW = LSN_AXI_DW;
localparam int BB = DW / 8;  // beat bytes
localparam int BW = DW / 16;  // words per beat
localparam int WIN = 16 * BB;
localparam string CFGN = (LSN_CFG_ID == 0) ? "fc" : "dm";
localparam longint WB_LO = 64'h3F_0000_0000;  // write-back area
localparam longint WB_HI = 64'h3F_1000_0000;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;
longint cyc = 0;

// ------------------------------------------------------------ DUT signals
logic flush = 1'b0;
logic [LC_W-1:0] layer_cfg = '0;
logic [PC_W-1:0] pass_cfg = '0;
logic layer_start = 1'b0;
logic pass_start = 1'b0;
logic [31:0] axi_timeout = 32'd0;
logic wd_valid = 1'b0;
wire wd_ready;
logic [127:0] wd_words = '0;
logic [3:0] wd_count = 4'd1;
logic wd_last = 1'b0;
logic wb_valid = 1'b0;
wire wb_ready;
logic [39:0] wb_addr = '0;
logic [127:0] wb_data = '0;
wire wb_done;
wire aw_valid;
logic aw_ready = 1'b0;
wire [3:0] aw_id;
wire [39:0] aw_addr;
wire [7:0] aw_len;
wire w_valid;
logic w_ready = 1'b0;
wire [DW-1:0] w_data;
wire [DW/8-1:0] w_strb;
wire w_last;
logic b_valid = 1'b0;
wire b_ready;
logic [3:0] b_id = '0;
logic [1:0] b_resp = '0;
wire wd_pass_done, wd_idle, wr_beat;
wire [31:0] wd_out_bytes, wd_out_crc;
wire berr_ev, tmo_ev, bound_ev, wbuf_ce_ev, wbuf_ue_ev;
wire [39:0] berr_addr, tmo_addr, bound_addr, wbuf_err_addr;
logic [1:0] inj_ecc = 2'b00;
wire inj_done;
wire [143:0] mbist_rdata;

lsn_wdma #(
    .LCW(LC_W),
    .PCW(PC_W)
) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .layer_cfg    (layer_cfg),
    .pass_cfg     (pass_cfg),
    .layer_start  (layer_start),
    .pass_start   (pass_start),
    .axi_timeout  (axi_timeout),
    .wd_valid     (wd_valid),
    .wd_ready     (wd_ready),
    .wd_words     (wd_words),
    .wd_count     (wd_count),
    .wd_last      (wd_last),
    .wb_valid     (wb_valid),
    .wb_ready     (wb_ready),
    .wb_addr      (wb_addr),
    .wb_data      (wb_data),
    .wb_done      (wb_done),
    .aw_valid     (aw_valid),
    .aw_ready     (aw_ready),
    .aw_id        (aw_id),
    .aw_addr      (aw_addr),
    .aw_len       (aw_len),
    .w_valid      (w_valid),
    .w_ready      (w_ready),
    .w_data       (w_data),
    .w_strb       (w_strb),
    .w_last       (w_last),
    .b_valid      (b_valid),
    .b_ready      (b_ready),
    .b_id         (b_id),
    .b_resp       (b_resp),
    .wd_pass_done (wd_pass_done),
    .wd_idle      (wd_idle),
    .wr_beat      (wr_beat),
    .wd_out_bytes (wd_out_bytes),
    .wd_out_crc   (wd_out_crc),
    .berr_ev      (berr_ev),
    .berr_addr    (berr_addr),
    .tmo_ev       (tmo_ev),
    .tmo_addr     (tmo_addr),
    .bound_ev     (bound_ev),
    .bound_addr   (bound_addr),
    .wbuf_ce_ev   (wbuf_ce_ev),
    .wbuf_ue_ev   (wbuf_ue_ev),
    .wbuf_err_addr(wbuf_err_addr),
    .inj_ecc      (inj_ecc),
    .inj_done     (inj_done),
    .scan_en      (1'b0),
    .mbist_en     (1'b0),
    .mbist_id     (8'd0),
    .mbist_addr   (16'd0),
    .mbist_we     (1'b0),
    .mbist_wdata  (144'd0),
    .mbist_rdata  (mbist_rdata)
);

// ------------------------------------------------------------ result
int n_err = 0;
bit verbose = $test$plusargs("verbose");
function automatic void fail(string why);
  n_err++;
  $display("TEST FAILED %s: cycle %0d: %s", NAME, cyc, why);
  $finish;
endfunction

// a failure that does not stop the test, so that later checks still run
function automatic void fail_late(string why);
  n_err++;
  $display("TEST FAILED %s: cycle %0d: %s", NAME, cyc, why);
endfunction

// ------------------------------------------------------------ CRC-32 (zlib)
// reflected polynomial 0xEDB88320, register preset to all ones, output
// inverted; crc_run holds the register (not inverted)
function automatic logic [31:0] crc_byte(logic [31:0] r, logic [7:0] b);
  r = r ^ {24'd0, b};
  for (int k = 0; k < 8; k++) r = r[0] ? ((r >> 1) ^ 32'hEDB8_8320) : (r >> 1);
  return r;
endfunction

// ------------------------------------------------------------ knobs
int aw_ready_pct = 100;
int w_ready_pct = 100;
int b_gap_pct = 0;
int lat_min = 1;
int lat_max = 1;
int wd_valid_pct = 100;
int cnt_min = 1;
int cnt_max = 8;
bit withhold_on = 1'b1;
bit w_pat45 = 1'b0;  // W ready four cycles in five (the bus rate)

// B responses outside the AXI protocol (tb_wdma_protocol, tb_wdma_early_b);
// off by default. A stray B carries an ID with no outstanding burst; an early
// B (early set) the ID of an issued burst whose last W handshake has not
// happened, or (pre_aw set) the ID on aw_id while its AW waits for aw_ready,
// whose address the test gives in addr. The test picks the ID.
typedef struct {
  int id;
  logic [1:0] resp;
  bit early;
  bit pre_aw;
  longint addr;
} bstray_t;
bstray_t b_drv_st;  // the stray or early B on the channel
bstray_t bstray_q[$];  // stray B to send, one per cycle, ahead of other B
bit b_drv_stray = 1'b0;  // the B on the channel is a stray B
bit b_drv_early = 1'b0;  // the B on the channel is an early B
int n_bstray = 0;  // stray B taken
int n_bearly = 0;  // early B taken
longint id_free_at[16];  // cycle of the last B handshake of each ID

typedef struct {
  longint lo;
  longint hi;
  logic [1:0] resp;
} err_rng_t;
err_rng_t err_rng[$];
typedef struct {
  longint lo;
  longint hi;
} rng_t;
rng_t hold_rng[$];

function automatic logic [1:0] resp_of(longint a);
  foreach (err_rng[i]) if (a >= err_rng[i].lo && a < err_rng[i].hi) return err_rng[i].resp;
  return 2'b00;
endfunction

function automatic bit held(longint a);
  if (!withhold_on) return 1'b0;
  foreach (hold_rng[i]) if (a >= hold_rng[i].lo && a < hold_rng[i].hi) return 1'b1;
  return 1'b0;
endfunction

// ------------------------------------------------------------ expected stream
typedef struct {
  longint addr;
  int len;
} burst_t;
burst_t exp_bursts[$];  // data bursts of the current pass, in order
logic [7:0] exp_mem[longint];  // expected bytes of every pass of the test
logic [BB-1:0] exp_strb[longint];  // strobe of every kept beat, by beat address
logic [7:0] mem[longint];  // memory model contents
logic [15:0] pw[$];  // words of the current pass
int pw_idx;  // next word to send
bit p_active = 1'b0;  // producer has words to send
bit p_last_taken = 1'b0;
longint p_last_cyc = -1;
longint exp_bound_addr = -1;  // bound_ev expected for this pass
bit bound_seen = 1'b0;
longint kept_bytes_layer = 0;
logic [31:0] crc_run = 32'hFFFF_FFFF;
int kept_beats_total = 0;  // beats written into the buffer since reset
longint pass_base;
int n_bound = 0;

// write-back
typedef struct {
  longint addr;
  logic [127:0] data;
} wb_t;
wb_t wb_exp[$];  // accepted, AW not yet seen
bit wb_v = 1'b0;
int wb_budget = 0;
int wb_pct = 5;
bit chk_wb_ready = 1'b0;
bit ready_late_seen = 1'b0;  // reported once per test
bit chk_ready_after_last = 1'b0;  // wd_ready low from wd_last to pass_start (tb_wdma_stream)
longint wb_done_exp[$];  // cycles at which wb_done must pulse
int n_wb_done = 0;
longint last_wb_hs = -100;

// AXI model
typedef struct {
  int id;
  longint addr;
  int len;
  bit is_wb;
  int nbeats;  // W beats applied
  longint aw_cyc;
  longint alloc;
  wb_t wb;
} aw_t;
aw_t aw_order[$];  // AWs waiting for W beats, in issue order
typedef struct {
  logic [DW-1:0] data;
  logic [BB-1:0] strb;
  bit last;
  longint t;
} wbeat_t;
wbeat_t pend_w[$];  // W beats received before their AW
bit id_busy[16];
longint id_addr[16];
bit id_wb[16];
bit id_wdone[16];  // all W beats in
longint id_ready_at[16];
longint id_alloc[16];
bit id_tmo_fired[16];
bit aw_wait_q = 1'b0;
longint aw_first = 0;
int n_aw = 0;
int n_w = 0;
int n_b = 0;
longint first_w_cyc = -1;
longint last_w_cyc = -1;
int max_outst = 0;
bit after_flush = 1'b0;
bit wdv = 1'b0;  // producer holds a bundle on wd_*
int wd_cnt_cur = 0;
bit after_last = 1'b0;
bit after_flush_w = 1'b0;  // zero strobes allowed (from flush to wd_idle)
int flush_aw = 0;  // AW handshakes after flush
int flush_strobed = 0;  // W beats with strobes after flush
longint flush_cyc = -100;
int data_outst = 0;  // data bursts issued and not yet answered (this pass)

typedef struct {
  longint addr;
  longint t;
} ev_t;
ev_t exp_berr[$];
int n_berr = 0;
int n_tmo = 0;
int n_ce = 0;
int n_ue = 0;
int n_inj_done = 0;
int inj_row = -1;
bit inj_double = 1'b0;
longint inj_beat_addr = -1;
longint last_start_cyc = -100;
int n_wr_beat = 0;  // cycles with wr_beat (performance count)

function automatic int outstanding();
  int n = 0;
  foreach (id_busy[i]) if (id_busy[i]) n++;
  return n;
endfunction

// ------------------------------------------------------------ configuration
longint cfg_out_base;
longint cfg_out_str;

function automatic void set_layer(longint out_base, longint out_str);
  cfg_out_base = out_base;
  cfg_out_str = out_str;
  layer_cfg = '0;
  layer_cfg[LC_OUT_BASE+:LC_OUT_BASE_W] = out_base[39:0];
  layer_cfg[LC_OUT_STR+:LC_OUT_STR_W] = out_str[31:0];
  kept_bytes_layer = 0;
  crc_run = 32'hFFFF_FFFF;
endfunction

// the words of a pass, its expected bytes, strobes and bursts
function automatic void set_pass(int idx, int nwords);
  longint nbytes, rem, a, last_kept, wend, e;
  int nbeats;
  bit cut = 1'b0;
  pass_base = cfg_out_base + idx * cfg_out_str;
  pass_cfg = '0;
  pass_cfg[PC_IDX+:PC_IDX_W] = 10'(idx);
  pass_cfg[PC_OUT_BASE+:PC_OUT_BASE_W] = pass_base[39:0];
  pass_cfg[PC_FIRST] = (idx == 0);
  pw.delete();
  for (int i = 0; i < nwords; i++) pw.push_back(16'($urandom()));
  pw_idx = 0;
  p_active = 1'b0;
  p_last_taken = 1'b0;
  exp_bursts.delete();
  exp_bound_addr = -1;
  bound_seen = 1'b0;
  last_start_cyc = cyc + 2;
  nbytes = 2 * nwords;
  nbeats = int'((nbytes + BB - 1) / BB);
  rem = cfg_out_str;
  last_kept = -1;
  for (int j = 0; j < nbeats; j++) begin
    longint nb = (nbytes - j * BB < BB) ? nbytes - j * BB : BB;
    longint ba = pass_base + j * BB;
    if (cut || rem < nb) begin
      if (!cut) exp_bound_addr = ba;
      cut = 1'b1;
      continue;
    end
    rem -= nb;
    last_kept = ba;
    kept_beats_total++;
    exp_strb[ba] = (nb == BB) ? '1 : ((BB)'(1) << nb) - 1;
    for (int k = 0; k < nb; k++) begin
      logic [7:0] b = (k % 2 == 0) ? pw[(j*BB+k)/2][7:0] : pw[(j*BB+k)/2][15:8];
      exp_mem[ba+k] = b;
      crc_run = crc_byte(crc_run, b);
    end
    kept_bytes_layer += nb;
  end
  a = pass_base;
  while (last_kept >= 0 && a <= last_kept) begin
    burst_t bu;
    wend = (a & ~longint'(WIN - 1)) + WIN - BB;
    e = (wend < last_kept) ? wend : last_kept;
    bu.addr = a;
    bu.len = int'((e - a) / BB);
    exp_bursts.push_back(bu);
    a = e + BB;
  end
endfunction

task automatic pulse_layer_start();
  @(negedge clk);
  layer_start = 1'b1;
  @(negedge clk);
  layer_start = 1'b0;
endtask

task automatic pulse_pass_start();
  @(negedge clk);
  pass_start  = 1'b1;
  after_flush = 1'b0;
  @(negedge clk);
  pass_start = 1'b0;
  p_active   = (pw.size() != 0);
endtask

task automatic wait_pass_done(int limit, string what);
  int n = 0;
  while (!(p_last_taken && wd_pass_done && cyc > last_start_cyc + 2)) begin
    @(negedge clk);
    if (++n > limit)
      fail($sformatf(
           {
             "%s: wd_pass_done not reached in %0d cycles (%0d of %0d words sent, ",
             "%0d bursts left, %0d outstanding)"
           },
           what,
           limit,
           pw_idx,
           pw.size(),
           exp_bursts.size(),
           outstanding()
           ));
  end
endtask

task automatic wait_idle(int limit, string what);
  int n = 0;
  repeat (3) @(negedge clk);
  while (!wd_idle) begin
    @(negedge clk);
    if (++n > limit)
      fail($sformatf(
           "%s: wd_idle low after %0d cycles (%0d outstanding)", what, limit, outstanding()));
  end
endtask

// memory holds every expected byte of the passes so far
task automatic check_memory(string what);
  int nbad = 0;
  foreach (exp_mem[a]) begin
    if (!mem.exists(a) || mem[a] !== exp_mem[a]) begin
      if (nbad < 4)
        $display(
            "%s: byte %010h = %s expected %02h",
            what,
            a,
            mem.exists(
                a
            ) ? $sformatf(
                "%02h", mem[a]
            ) : "unwritten",
            exp_mem[a]
        );
      nbad++;
    end
  end
  if (nbad != 0) fail($sformatf("%s: %0d bytes of the output stream wrong in memory", what, nbad));
endtask

task automatic check_totals(string what);
  if (wd_out_bytes !== 32'(kept_bytes_layer))
    fail($sformatf("%s: wd_out_bytes %0d expected %0d", what, wd_out_bytes, kept_bytes_layer));
  if (wd_out_crc !== (kept_bytes_layer == 0 ? 32'd0 : ~crc_run))
    fail($sformatf(
         "%s: wd_out_crc %08h expected %08h (zlib CRC-32 of %0d bytes)",
         what,
         wd_out_crc,
         ~crc_run,
         kept_bytes_layer
         ));
endtask

task automatic run_pass(int idx, int nwords, int limit, string what);
  @(negedge clk);
  set_pass(idx, nwords);
  pulse_pass_start();
  wait_pass_done(limit, what);
  if (exp_bound_addr >= 0 && !bound_seen) fail($sformatf("%s: no bound_ev", what));
  repeat (3) @(negedge clk);
  check_totals(what);
  check_memory(what);
endtask

task automatic do_reset();
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
endtask

function automatic void model_reset();
  foreach (id_busy[i]) id_busy[i] = 1'b0;
  aw_order.delete();
  pend_w.delete();
  exp_bursts.delete();
  wb_exp.delete();
  wb_done_exp.delete();
  exp_berr.delete();
  bstray_q.delete();
  b_drv_stray = 1'b0;
  b_drv_early = 1'b0;
  p_active = 1'b0;
  wdv = 1'b0;
  n_w = 0;  // W handshakes and wr_beat are compared since the last reset
  n_wr_beat = 0;
  wb_v = 1'b0;
  wb_budget = 0;
  aw_wait_q = 1'b0;
  after_flush = 1'b0;
  data_outst = 0;
  kept_beats_total = 0;
  aw_ready <= 1'b0;
  w_ready  <= 1'b0;
  b_valid  <= 1'b0;
  wd_valid <= 1'b0;
  wb_valid <= 1'b0;
  inj_ecc  <= 2'b00;
endfunction

// ------------------------------------------------------------ AW, W, B

task automatic on_aw();
  aw_t e;
  int id = int'(aw_id);
  longint a = longint'(aw_addr);
  int len = int'(aw_len);
  if (id_busy[id]) fail($sformatf("AW ID %0d reused while outstanding", id));
  if (aw_len > 8'd15) fail($sformatf("aw_len %0d > 15", aw_len));
  if ((a % BB) != 0) fail($sformatf("aw_addr %010h not beat aligned", a));
  if (((a & 4095) + (len + 1) * BB) > 4096)
    fail($sformatf("AW %010h len %0d crosses 4 KB", a, len));
  e.id = id;
  e.addr = a;
  e.len = len;
  e.nbeats = 0;
  e.aw_cyc = cyc;
  e.is_wb = (a >= WB_LO && a < WB_HI);
  if (e.is_wb) begin
    if (wb_exp.size() == 0) fail($sformatf("AW %010h in the write-back area without a request", a));
    e.wb = wb_exp.pop_front();
    if (e.wb.addr != a) fail($sformatf("write-back AW %010h expected %010h", a, e.wb.addr));
    if (len != ((DW == 64) ? 1 : 0))
      fail($sformatf("write-back AW len %0d, 16 bytes need %0d", len, (DW == 64) ? 1 : 0));
  end else begin
    if (after_flush) begin
      flush_aw++;
      if (flush_aw > 2) fail($sformatf("AW %010h issued after flush (%0d)", a, flush_aw));
    end
    if (exp_bursts.size() == 0)
      fail($sformatf("AW %010h len %0d beyond the expected bursts of the pass", a, len));
    if (exp_bursts[0].addr != a || exp_bursts[0].len != len)
      fail($sformatf(
           "AW %010h len %0d, burst rule expects %010h len %0d",
           a,
           len,
           exp_bursts[0].addr,
           exp_bursts[0].len
           ));
    void'(exp_bursts.pop_front());
    data_outst++;
  end
  if (verbose)
    $display("%0d: AW id %0d addr %010h len %0d%s", cyc, id, a, len, e.is_wb ? " wb" : "");
  id_busy[id] = 1'b1;
  id_addr[id] = a;
  id_wb[id] = e.is_wb;
  id_wdone[id] = 1'b0;
  id_alloc[id] = aw_first - 1;
  id_tmo_fired[id] = 1'b0;
  aw_order.push_back(e);
  n_aw++;
  process_w();  // W beats that came before their AW
  if (outstanding() > max_outst) max_outst = outstanding();
endtask

task automatic process_w();
  while (pend_w.size() != 0 && aw_order.size() != 0) begin
    wbeat_t b = pend_w.pop_front();
    longint ba = aw_order[0].addr + aw_order[0].nbeats * BB;
    if (b.last !== (aw_order[0].nbeats == aw_order[0].len))
      fail($sformatf(
           "w_last %0b on beat %0d of the burst at %010h len %0d",
           b.last,
           aw_order[0].nbeats,
           aw_order[0].addr,
           aw_order[0].len
           ));
    if (aw_order[0].is_wb) begin
      logic [DW-1:0] d = aw_order[0].wb.data[(DW==64?aw_order[0].nbeats*64 : 0)+:DW];
      if (b.strb !== '1) fail($sformatf("write-back beat strobe %h", b.strb));
      if (b.data !== d)
        fail($sformatf("write-back beat %0d data %h expected %h", aw_order[0].nbeats, b.data, d));
    end else begin
      if (!exp_strb.exists(ba)) fail($sformatf("W beat for %010h, not a beat of the stream", ba));
      if (b.t > flush_cyc && after_flush_w && b.strb != '0) begin
        flush_strobed++;
        if (flush_strobed > 6)
          fail($sformatf(
               "W beat %010h after flush with strobes %h (%0d such beats, at most 6)",
               ba,
               b.strb,
               flush_strobed
               ));
      end
      if (b.strb != '0 || !(b.t > flush_cyc && after_flush_w))
        if (b.strb !== exp_strb[ba])
          fail($sformatf("W beat %010h strobe %h expected %h", ba, b.strb, exp_strb[ba]));
      for (int k = 0; k < BB; k++)
      if (b.strb[k]) begin
        if (!exp_mem.exists(ba + k))
          fail($sformatf("byte %010h written outside the stream", ba + k));
        if (b.data[8*k+:8] !== exp_mem[ba+k] && !(inj_double && ba == inj_beat_addr))
          fail($sformatf(
               "W beat %010h byte %0d = %02h expected %02h", ba, k, b.data[8*k+:8], exp_mem[ba+k]));
        mem[ba+k] = b.data[8*k+:8];
      end
    end
    aw_order[0].nbeats++;
    if (aw_order[0].nbeats > aw_order[0].len) begin
      int id = aw_order[0].id;
      id_wdone[id] = 1'b1;
      id_ready_at[id] = cyc + $urandom_range(lat_min, lat_max);
      void'(aw_order.pop_front());
    end
  end
endtask


task automatic on_w();
  wbeat_t b;
  n_w++;
  if (verbose) $display("%0d: W strb %h last %b", cyc, w_strb, w_last);
  if (first_w_cyc < 0) first_w_cyc = cyc;
  last_w_cyc = cyc;
  b.data = w_data;
  b.strb = w_strb;
  b.last = w_last;
  b.t = cyc;
  pend_w.push_back(b);
  process_w();
endtask

task automatic on_b();
  int id = int'(b_id);
  if (b_drv_stray && b_drv_early) begin
    // the burst of this ID still waits for W beats: one event at the burst's
    // address, B dropped (the burst stays outstanding until its own B)
    ev_t e;
    if (b_drv_st.pre_aw ? id_busy[id] : (!id_busy[id] || id_wdone[id]))
      fail($sformatf(
           "bench: early B taken for ID %0d %s",
           id,
           b_drv_st.pre_aw ? "after its AW handshake" : "with its W beats complete"
           ));
    n_bearly++;
    if (verbose) $display("%0d: early B id %0d resp %0d", cyc, id, b_resp);
    e.addr = b_drv_st.pre_aw ? b_drv_st.addr : id_addr[id];
    e.t = cyc;
    exp_berr.push_back(e);
    return;
  end
  if (b_drv_stray) begin
    // no outstanding burst has this ID: one event at address 0, B dropped
    ev_t e;
    if (id_busy[id]) fail($sformatf("bench: stray B sent for outstanding ID %0d", id));
    n_bstray++;
    if (verbose) $display("%0d: stray B id %0d resp %0d", cyc, id, b_resp);
    e.addr = 0;
    e.t = cyc;
    exp_berr.push_back(e);
    return;
  end
  n_b++;
  if (verbose) $display("%0d: B id %0d resp %0d%s", cyc, id, b_resp, id_wb[id] ? " wb" : "");
  if (!id_busy[id] || !id_wdone[id]) fail($sformatf("B for ID %0d that is not answered", id));
  id_busy[id] = 1'b0;
  id_free_at[id] = cyc;
  if (id_wb[id]) begin
    wb_done_exp.push_back(cyc + 2);
  end else begin
    data_outst--;
  end
  if (b_resp != 2'b00) begin
    ev_t e;
    e.addr = id_addr[id];
    e.t = cyc;
    exp_berr.push_back(e);
  end
endtask

int b_cur = -1;

// W beats still to come up to and including the burst of ID id, in W order
// (-1: no issued burst of that ID waits for W beats)
function automatic int w_left_upto(int id);
  int n = 0;
  foreach (aw_order[i]) begin
    n += aw_order[i].len + 1 - aw_order[i].nbeats;
    if (aw_order[i].id == id) return n;
  end
  return -1;
endfunction

task automatic drive_b();
  int cand[$];
  int id;
  if (b_valid && !b_ready) return;
  b_drv_stray = 1'b0;
  b_drv_early = 1'b0;
  if (bstray_q.size() != 0) begin
    bstray_t st = bstray_q.pop_front();
    // an early B is taken at the next edge, when at most one more W beat can
    // have been accepted: two beats must still be missing up to its burst
    // one before the AW handshake needs that AW held: aw_valid on this ID with
    // aw_ready low now and at the next edge
    if (st.pre_aw && !(aw_valid && int'(aw_id) == st.id && !aw_ready && aw_ready_pct == 0 &&
                       longint'(aw_addr) == st.addr))
      fail($sformatf("bench: early B before the AW of ID %0d without that AW held", st.id));
    if (st.early && !st.pre_aw && w_left_upto(st.id) < 2)
      fail($sformatf(
           "bench: early B requested for ID %0d with %0d W beats left", st.id, w_left_upto(st.id)));
    if (!st.early && id_busy[st.id])
      fail($sformatf("bench: stray B requested for outstanding ID %0d", st.id));
    b_valid <= 1'b1;
    b_id <= 4'(st.id);
    b_resp <= st.resp;
    b_drv_stray = 1'b1;
    b_drv_early = st.early;
    b_drv_st = st;
    return;
  end
  foreach (id_busy[i])
    if (id_busy[i] && id_wdone[i] && id_ready_at[i] <= cyc && !held(
            id_addr[i]
        ) && !(b_valid && b_ready && int'(b_id) == i))
      cand.push_back(i);
  if (cand.size() == 0 || $urandom_range(1, 100) <= b_gap_pct) begin
    b_valid <= 1'b0;
    return;
  end
  id = cand[$urandom_range(0, cand.size()-1)];
  b_valid <= 1'b1;
  b_id <= 4'(id);
  b_resp <= resp_of(id_addr[id]);
endtask

// ------------------------------------------------------------ producers
task automatic producers();
  if (wd_valid && wd_ready) begin
    pw_idx += wd_cnt_cur;
    if (wd_last) begin
      p_last_taken = 1'b1;
      p_last_cyc = cyc;
      after_last = 1'b1;
      p_active = 1'b0;
    end
    wdv = 1'b0;
  end
  if (wb_valid && wb_ready) begin
    wb_t w;
    w.addr = longint'(wb_addr);
    w.data = wb_data;
    wb_exp.push_back(w);
    last_wb_hs = cyc;
    wb_v = 1'b0;
  end
  if (flush) begin
    wdv = 1'b0;
    p_active = 1'b0;
    wb_v = 1'b0;
    wb_budget = 0;
    after_flush = 1'b1;
    after_flush_w = 1'b1;
    flush_aw = 0;
    flush_strobed = 0;
    flush_cyc = cyc;
  end
  if (!wdv && p_active && pw_idx < pw.size() && $urandom_range(1, 100) <= wd_valid_pct) begin
    int cnt = $urandom_range(cnt_min, cnt_max);
    logic [127:0] wv;
    if (cnt > pw.size() - pw_idx) cnt = pw.size() - pw_idx;
    for (int k = 0; k < 8; k++) wv[16*k+:16] = (k < cnt) ? pw[pw_idx+k] : 16'($urandom());
    wd_cnt_cur = cnt;
    wd_words <= wv;
    wd_count <= 4'(cnt);
    wd_last  <= (pw_idx + cnt == pw.size());
    wdv = 1'b1;
  end
  wd_valid <= wdv;
  if (!wb_v && wb_budget > 0 && $urandom_range(1, 100) <= wb_pct) begin
    wb_v = 1'b1;
    wb_addr <= 40'(WB_LO + 16 * longint'($urandom_range(0, 65535)));
    wb_data <= {$urandom(), $urandom(), $urandom(), $urandom()};
    wb_budget--;
  end
  wb_valid <= wb_v;
endtask

// ------------------------------------------------------------ events
task automatic check_events();
  if (berr_ev) begin
    ev_t e;
    if (exp_berr.size() == 0)
      fail($sformatf("berr_ev at %010h without an error response", berr_addr));
    e = exp_berr.pop_front();
    if (longint'(berr_addr) != e.addr)
      fail($sformatf("berr_addr %010h expected burst address %010h", berr_addr, e.addr));
    if (cyc - e.t != 2)
      fail($sformatf("berr_ev %0d cycles after the B handshake, spec: two", cyc - e.t));
    n_berr++;
  end
  if (exp_berr.size() != 0 && cyc - exp_berr[0].t > 2)
    fail($sformatf("no berr_ev for the error response of burst %010h", exp_berr[0].addr));
  if (verbose && (wb_done || (wb_valid && wb_ready)))
    $display("%0d: wb_done %b wb handshake %b", cyc, wb_done, wb_valid && wb_ready);
  if (wb_done) begin
    if (wb_done_exp.size() == 0 || wb_done_exp[0] != cyc)
      fail($sformatf(
           "wb_done %s",
           wb_done_exp.size() == 0 ? "without a write-back B" : $sformatf(
               "%0d cycles after the B handshake, spec: two", cyc - wb_done_exp[0] + 2
           )
           ));
    void'(wb_done_exp.pop_front());
    n_wb_done++;
  end
  if (wb_done_exp.size() != 0 && wb_done_exp[0] < cyc) fail("no wb_done two cycles after the B");
  if (tmo_ev) begin
    int id = -1;
    foreach (id_busy[i])
    if (id_busy[i] && id_addr[i] == longint'(tmo_addr) && !id_tmo_fired[i]) id = i;
    if (axi_timeout == 0) fail($sformatf("tmo_ev at %010h with axi_timeout 0", tmo_addr));
    if (id < 0)
      fail($sformatf("tmo_ev at %010h: no open burst there that has not fired", tmo_addr));
    if (cyc - id_alloc[id] < longint'(axi_timeout) ||
        cyc - id_alloc[id] > longint'(axi_timeout) + 19)
      fail($sformatf(
           "tmo_ev for %010h %0d cycles after allocation, window %0d..%0d",
           tmo_addr,
           cyc - id_alloc[id],
           axi_timeout,
           axi_timeout + 19
           ));
    id_tmo_fired[id] = 1'b1;
    n_tmo++;
  end
  if (axi_timeout != 0)
    foreach (id_busy[i])
      if (id_busy[i] && !id_tmo_fired[i] && cyc - id_alloc[i] > longint'(axi_timeout) + 19)
        fail($sformatf(
             "no tmo_ev for burst %010h (ID %0d) %0d cycles after allocation",
             id_addr[i],
             i,
             cyc - id_alloc[i]
             ));
  if (bound_ev) begin
    if (exp_bound_addr < 0 || bound_seen)
      fail($sformatf("bound_ev at %010h, none expected", bound_addr));
    if (longint'(bound_addr) != exp_bound_addr)
      fail(
          $sformatf(
          "bound_addr %010h expected %010h (first beat past the stride)", bound_addr, exp_bound_addr
          ));
    bound_seen = 1'b1;
    n_bound++;
  end
  if (wbuf_ce_ev || wbuf_ue_ev) begin
    if (inj_row < 0)
      fail($sformatf(
           "wbuf_%s_ev (row %0d) without injection", wbuf_ce_ev ? "ce" : "ue", wbuf_err_addr));
    if (wbuf_ce_ev && wbuf_ue_ev) fail("wbuf_ce_ev and wbuf_ue_ev together");
    if (wbuf_ce_ev == inj_double)
      fail($sformatf(
           "wbuf_%s_ev for a %s injection",
           wbuf_ce_ev ? "ce" : "ue",
           inj_double ? "double" : "single"
           ));
    if (longint'(wbuf_err_addr) != longint'(inj_row))
      fail($sformatf("wbuf_err_addr %0d expected buffer row %0d", wbuf_err_addr, inj_row));
    if (wbuf_ce_ev) n_ce++;
    else n_ue++;
  end
  if (inj_done) begin
    if (inj_ecc == 2'b00) fail("inj_done without injection request");
    n_inj_done++;
    inj_ecc <= 2'b00;
  end
  if (wd_idle && outstanding() != 0)
    fail($sformatf("wd_idle with %0d bursts outstanding", outstanding()));
  if (wd_idle && !after_flush && p_last_taken && exp_bursts.size() != 0 && cyc > p_last_cyc + 3)
    fail($sformatf("wd_idle with %0d bursts of the pass not issued", exp_bursts.size()));
  if (wd_idle && (wb_exp.size() != 0 || wb_done_exp.size() != 0) && cyc > last_wb_hs + 2)
    fail("wd_idle with a write-back in progress");
  if (wd_idle) after_flush_w = 1'b0;
  if (chk_wb_ready && wb_ready) begin
    bit busy = (wb_exp.size() != 0);
    foreach (id_busy[i]) if (id_busy[i] && id_wb[i]) busy = 1'b1;
    if (busy) fail("wb_ready high while a write-back is in progress (taken, B not received)");
  end
  if (wd_pass_done && cyc > last_start_cyc + 2 && !after_flush &&
      (!p_last_taken || exp_bursts.size() != 0 || data_outst != 0))
    fail($sformatf(
         "wd_pass_done with %0d bursts not issued, %0d not answered%s",
         exp_bursts.size(),
         data_outst,
         p_last_taken ? "" : ", wd_last not given"
         ));
  if (wd_pass_done && after_flush && cyc > flush_cyc + 2) fail("wd_pass_done after flush");
  if (verbose && cyc > p_last_cyc - 4 && cyc < p_last_cyc + 30 && p_last_cyc > 0)
    $display(
        "%0d: wd_valid %b wd_ready %b wd_last %b count %0d after_last %b",
        cyc,
        wd_valid,
        wd_ready,
        wd_last,
        wd_count,
        after_last
    );
  if (chk_ready_after_last && after_last && wd_ready && cyc > p_last_cyc && !ready_late_seen) begin
    ready_late_seen = 1'b1;
    fail_late($sformatf(
              {
                "wd_ready high %0d cycles after the wd_last handshake (cycle %0d), ",
                "before the next pass_start"
              },
              cyc - p_last_cyc,
              p_last_cyc
              ));
  end
endtask

// ------------------------------------------------------------ the rising edge
always @(posedge clk) begin
  cyc++;
  if (!rst_n) begin
    model_reset();
  end else begin
    if (pass_start) begin
      last_start_cyc = cyc;
      after_last = 1'b0;
    end
    if (aw_valid && !aw_wait_q) aw_first = cyc;
    if (aw_valid && aw_ready) on_aw();
    aw_wait_q = aw_valid && !aw_ready;
    if (w_valid && w_ready) on_w();
    if (wr_beat) n_wr_beat++;
    if (b_valid && b_ready) on_b();
    check_events();
    producers();
    aw_ready <= ($urandom_range(1, 100) <= aw_ready_pct);
    w_ready  <= ($urandom_range(1, 100) <= w_ready_pct) && !(w_pat45 && cyc % 5 == 4);
    drive_b();
  end
end

// ------------------------------------------------------------ end of test
task automatic finish_test();
  repeat (20) @(negedge clk);
  if (exp_berr.size() != 0) fail("berr_ev missing at the end");
  if (pend_w.size() != 0) fail($sformatf("%0d W beats without an AW at the end", pend_w.size()));
  if (n_wr_beat != n_w)
    fail($sformatf("wr_beat high in %0d cycles for %0d W handshakes", n_wr_beat, n_w));
  $display("%s: %0d AWs, %0d W beats, %0d B, most outstanding %0d", NAME, n_aw, n_w, n_b,
           max_outst);
  if (n_err == 0) $display("TEST PASSED %s", NAME);
  else $display("TEST FAILED %s: %0d errors (first reported above)", NAME, n_err);
  $finish;
endtask

initial begin
  if (~crc_check("123456789") != 32'hCBF4_3926)
    fail("CRC-32 model: check value of \"123456789\" is not zlib's 0xCBF43926");
  #(2 * 64'd4_000_000);
  fail("simulation time limit");
end

function automatic logic [31:0] crc_check(string s);
  logic [31:0] r = 32'hFFFF_FFFF;
  for (int i = 0; i < s.len(); i++) r = crc_byte(r, s[i]);
  return r;
endfunction

// drop the expectations of a pass that was cut by flush or reset
task automatic forget_pass(longint base, int nwords);
  for (longint a = base; a < base + 2 * nwords + BB; a++) begin
    if (exp_mem.exists(a)) exp_mem.delete(a);
    if (exp_strb.exists(a)) exp_strb.delete(a);
    if (mem.exists(a)) mem.delete(a);
  end
endtask
