// ----------------------------------------------------------------------------
// rdma_env.svh: common harness of the lsn_rdma unit tests.
//
// Included once inside the bench module tb_rdma, which declares NAME (the
// test name of every message) before it. Written from the read DMA page, the
// lsn_rdma section of the unit-interfaces page and the architecture page
// (sections 3, 6, 8, 9, 11); the RTL was read for port names only.
//  * AXI subordinate on the core-side AR/R ports: sparse byte memory (a hash
//    of the address), per-burst read latency, random AR back-pressure, R
//    gaps, R bursts returned out of order across IDs (whole bursts or
//    interleaved beats), SLVERR/DECERR and withheld responses by address
//    range. It checks every AR against the exact burst rule of its client's
//    region, IDs distinct among outstanding bursts, len <= 15, no 4 KB
//    crossing. Off by default: stray R beats (an ID with no outstanding
//    burst) and an inverted r_last on chosen beats (tb_rdma_protocol).
//  * Kernel passes (read DMA page, Kernel client): kp_start with kp_koff and
//    kp_kbytes starts the kernel region (set_pass gives it with every
//    pass_start, start_kpass alone); kd_gen of every kernel beat against the
//    generation counted by kp_start (cleared by flush); kd_stop from the
//    kernel consumer after k_stop_after beats (kd_ready low from then on):
//    no new kernel beat from the next cycle until a kp_start, at most two
//    kernel ARs after a stop or a kp_start that drops a region, never
//    delivered; a beat already offered when its region is dropped stays
//    offered, unchanged, until it is taken (Kernel output register).
//  * Clients: descriptor requester (128-byte fetches), kernel consumer,
//    unpacker-like input consumer (registered in_sel with random switching,
//    also driving rsv_grp; in_grp_done after in_end or early), each checking
//    in-order exact data and the last/end/err flags against the memory
//    model, and in_avail[in_sel] against in_valid.
//  * Event checks: rerr_ev (burst address, 1..3 cycles after the R beat; for
//    a stray beat address 0, for an r_last mismatch one per beat),
//    tmo_ev (window of the spec), rob_ce_ev/rob_ue_ev (ROB row).
// Stimulus from the test body runs at the falling edge; the models run at the
// rising edge, so neither races the other. lsn_rdma_chk and the common
// checkers are bound by the file list.
// ----------------------------------------------------------------------------
`include "lsn_defs.vh"

localparam int DW = LSN_AXI_DW;
localparam int BB = DW / 8;  // beat bytes
localparam int WIN = 16 * BB;  // burst window bytes
localparam int DSC_BEATS = 128 / BB;
localparam string CFGN = (LSN_CFG_ID == 0) ? "fc" : "dm";
localparam longint DSC_LO = 64'h30_0000_0000;  // descriptor fetch area
localparam longint DSC_HI = 64'h30_0010_0000;
localparam int NCL = 10;  // clients: 0 descriptor, 1 kernel, 2+g groups

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;
longint cyc = 0;

// ------------------------------------------------------------ DUT signals
logic flush = 1'b0;
logic [LC_W-1:0] layer_cfg = '0;
logic [PC_W-1:0] pass_cfg = '0;
logic pass_start = 1'b0;
logic [31:0] axi_timeout = 32'd0;
wire ar_valid;
logic ar_ready = 1'b0;
wire [3:0] ar_id;
wire [39:0] ar_addr;
wire [7:0] ar_len;
logic r_valid = 1'b0;
wire r_ready;
logic [3:0] r_id = '0;
logic [DW-1:0] r_data = '0;
logic [1:0] r_resp = '0;
logic r_last = 1'b0;
logic dsc_req_valid = 1'b0;
wire dsc_req_ready;
logic [39:0] dsc_req_addr = '0;
wire dsc_valid;
logic dsc_ready = 1'b0;
wire [DW-1:0] dsc_data;
wire dsc_last, dsc_err;
wire kd_valid;
logic kd_ready = 1'b0;
wire [DW-1:0] kd_data;
wire kd_last;
logic kp_start = 1'b0;
logic [31:0] kp_koff = '0;
logic [31:0] kp_kbytes = '0;
logic kd_stop = 1'b0;
wire kd_gen;
logic [2:0] in_sel = '0;
wire in_valid;
wire [7:0] in_avail;  // rdma: group g has a head beat
logic in_ready = 1'b0;
wire [DW-1:0] in_data;
wire in_end;
logic [7:0] in_grp_done = '0;
wire rd_idle, rd_beat;
wire rerr_ev, tmo_ev, rob_ce_ev, rob_ue_ev;
wire [39:0] rerr_addr, tmo_addr, rob_err_addr;
logic [1:0] inj_ecc = 2'b00;
wire inj_done;
logic mbist_en = 1'b0;  // MBIST bus (tb_rdma_mbist); idle otherwise
logic [7:0] mbist_id = '0;
logic [15:0] mbist_addr = '0;
logic mbist_we = 1'b0;
logic [143:0] mbist_wdata = '0;
wire [143:0] mbist_rdata;

lsn_rdma #(
    .LCW(LC_W),
    .PCW(PC_W)
) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .layer_cfg    (layer_cfg),
    .pass_cfg     (pass_cfg),
    .pass_start   (pass_start),
    .kp_start     (kp_start),
    .kp_koff      (kp_koff),
    .kp_kbytes    (kp_kbytes),
    .axi_timeout  (axi_timeout),
    .ar_valid     (ar_valid),
    .ar_ready     (ar_ready),
    .ar_id        (ar_id),
    .ar_addr      (ar_addr),
    .ar_len       (ar_len),
    .r_valid      (r_valid),
    .r_ready      (r_ready),
    .r_id         (r_id),
    .r_data       (r_data),
    .r_resp       (r_resp),
    .r_last       (r_last),
    .dsc_req_valid(dsc_req_valid),
    .dsc_req_ready(dsc_req_ready),
    .dsc_req_addr (dsc_req_addr),
    .dsc_valid    (dsc_valid),
    .dsc_ready    (dsc_ready),
    .dsc_data     (dsc_data),
    .dsc_last     (dsc_last),
    .dsc_err      (dsc_err),
    .kd_valid     (kd_valid),
    .kd_ready     (kd_ready),
    .kd_data      (kd_data),
    .kd_last      (kd_last),
    .kd_gen       (kd_gen),
    .kd_stop      (kd_stop),
    .in_sel       (in_sel),
    .in_avail     (in_avail),
    .rsv_grp      (in_sel),         // the slot is kept for the group being read
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_data      (in_data),
    .in_end       (in_end),
    .in_grp_done  (in_grp_done),
    .rd_idle      (rd_idle),
    .rd_beat      (rd_beat),
    .rerr_ev      (rerr_ev),
    .rerr_addr    (rerr_addr),
    .tmo_ev       (tmo_ev),
    .tmo_addr     (tmo_addr),
    .rob_ce_ev    (rob_ce_ev),
    .rob_ue_ev    (rob_ue_ev),
    .rob_err_addr (rob_err_addr),
    .inj_ecc      (inj_ecc),
    .inj_done     (inj_done),
    .scan_en      (1'b0),
    .mbist_en     (mbist_en),
    .mbist_id     (mbist_id),
    .mbist_addr   (mbist_addr),
    .mbist_we     (mbist_we),
    .mbist_wdata  (mbist_wdata),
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

// ------------------------------------------------------------ memory image
function automatic logic [7:0] mem_byte(longint a);
  logic [63:0] x;
  x = 64'(a) * 64'h9E37_79B9_7F4A_7C15;
  x = x ^ (x >> 29);
  return x[7:0] ^ x[47:40];
endfunction

function automatic logic [DW-1:0] beat_data(longint a);
  logic [DW-1:0] d;
  for (int k = 0; k < BB; k++) d[8*k+:8] = mem_byte(a + k);
  return d;
endfunction

// ------------------------------------------------------------ knobs
int ar_ready_pct = 100;
int r_gap_pct = 0;
int lat_min = 1;
int lat_max = 1;
bit r_interleave = 1'b0;
int kd_ready_pct = 100;
int in_ready_pct = 100;
int dsc_ready_pct = 100;
int sel_switch_pct = 0;
int sel_fixed = -1;  // >= 0: in_sel held at this group
// > 0: in_sel follows the unpacker's row order (tb_rdma_util_groups): it stays
// on a group until sel_row_beats beats of it were taken (one row) or the group
// stopped, then moves to the next running group in increasing order, wrapping
int sel_row_beats = 0;
int sel_row_cnt = 0;  // beats taken from the selected group since the switch
int dsc_budget = 0;  // descriptor fetches still to request
int dsc_req_pct = 10;
longint dsc_req_from = 0;  // no descriptor request before this cycle
int dsc_addr_span = 8192;  // descriptor addresses DSC_LO + 128*(0..span-1)
bit r_pat45 = 1'b0;  // R valid at most four cycles in five (the bus rate)
bit withhold_on = 1'b1;
// R bursts in the order their data became due (lowest ID first among equals)
// instead of a random pick: with every other knob fixed, the run is then a
// function of the stimulus alone (tb_rdma_clr_*: replayed runs)
bit r_in_order = 1'b0;
// in_avail[g] low from the cycle after group g stopped (in_grp_done or the
// flush's window) until its next start (read DMA page, Client data ports)
bit chk_avail_stop = 1'b0;

// responses outside the AXI protocol (tb_rdma_protocol); all off by default.
// A stray beat carries an ID with no outstanding burst; the test picks the
// ID. r_last is inverted on the beats of rl_rng[i].inv of every burst whose
// address is in rl_rng[i].
typedef struct {
  int id;
  logic [1:0] resp;
  bit last;
} stray_t;
stray_t stray_q[$];  // stray beats to send, one per cycle, ahead of other beats
int stray_after_last = 0;  // strays to send with the ID of a burst right after its last beat
typedef struct {
  longint lo;
  longint hi;
  logic [15:0] inv;
} rl_rng_t;
rl_rng_t rl_rng[$];
bit r_drv_stray = 1'b0;  // the beat on R is a stray beat
int n_stray = 0;  // stray beats taken
int n_rl_bad = 0;  // beats with a wrong r_last taken

function automatic bit rl_inv(longint burst_addr, int beat);
  foreach (rl_rng[i])
  if (burst_addr >= rl_rng[i].lo && burst_addr < rl_rng[i].hi && rl_rng[i].inv[beat]) return 1'b1;
  return 1'b0;
endfunction

// error ranges (by burst address): resp and the beat (-1: every beat)
typedef struct {
  longint lo;
  longint hi;
  logic [1:0] resp;
  int beat;
} err_rng_t;
err_rng_t err_rng[$];
typedef struct {
  longint lo;
  longint hi;
} rng_t;
rng_t hold_rng[$];

function automatic logic [1:0] resp_of(longint burst_addr, int beat);
  foreach (err_rng[i])
  if (burst_addr >= err_rng[i].lo && burst_addr < err_rng[i].hi &&
      (err_rng[i].beat < 0 || err_rng[i].beat == beat))
    return err_rng[i].resp;
  return 2'b00;
endfunction

function automatic bit held(longint burst_addr);
  if (!withhold_on) return 1'b0;
  foreach (hold_rng[i])
  if (burst_addr >= hold_rng[i].lo && burst_addr < hold_rng[i].hi) return 1'b1;
  return 1'b0;
endfunction

// ------------------------------------------------------------ expectations
typedef struct {
  longint addr;
  int len;
} burst_t;
typedef struct {
  longint addr;  // beat address
  bit last;  // kd_last / in_end / dsc_last expected
  longint burst;  // burst address (descriptor error flags)
  int bidx;  // beat index in the burst
} beat_t;
burst_t exp_bursts[NCL][$];
beat_t exp_beats[NCL][$];
longint cl_lo[NCL];  // client region (beat addresses, inclusive)
longint cl_hi[NCL];
bit grp_stopped[8];
int grp_drop_after[8];  // beats after which the consumer stops the group (-1 never)
int grp_taken[8];
int grp_extra_ar[8];  // ARs accepted after the group was stopped
longint grp_stop_cyc[8];
int flush_extra_ar = 0;
bit dsc_req_v = 1'b0;  // a descriptor request is on dsc_req_*
bit grp_pulse_q[8];  // in_grp_done driven, not yet sampled
bit after_flush = 1'b0;
longint flush_cyc = -100;
int n_rd_beats[NCL];  // client beats delivered (for reports)
// kernel passes
bit k_preset = 1'b0;  // the next kp_start's region was set by set_pass
bit k_gen_exp = 1'b0;  // generation of the kernel beats
int k_stop_after = -1;  // >= 0: the consumer takes this many beats, then kd_stop
int k_taken = 0;  // kernel beats taken since the last kp_start
bit k_stop_sent = 1'b0;
bit k_stopped = 1'b0;  // kd_stop sampled: nothing more of this region
longint k_stop_cyc = -1;
longint k_old_lo = -1;  // region dropped by a stop or a kp_start (beat addresses)
longint k_old_hi = -2;
int k_extra_ar = 0;  // ARs in the dropped region after the stop or start
int n_kstop = 0;
int n_kpass = 0;
// no kernel beat is shown from the kp_start cycle until the client's clear two
// cycles later (read DMA page, kd_gen)
longint k_quiet_until = -1;
bit k_held = 1'b0;  // that beat's region was dropped: it stays offered until taken
bit [DW:0] k_held_beat;

// memory model state, per ID
bit m_busy[16];
longint m_addr[16];
int m_len[16];
int m_sent[16];
longint m_ready_at[16];
longint m_alloc[16];
bit m_errd[16];
bit m_tmo_fired[16];
int m_cli[16];
int cur_id = -1;  // burst in progress when not interleaving
longint id_done_cyc[16];  // cycle of the last R of the ID's latest burst (-1 never)
// accepted ARs, for the replayed runs of tb_rdma_clr_*: cycle the AR was first
// presented, ID, address, length, client (-2 dropped), cycles since the ID's
// previous burst completed (-1: first use of the ID)
typedef struct {
  longint t;
  int id;
  longint addr;
  int len;
  int cli;
  longint reuse;
} arl_t;
arl_t ar_log[$];
// client beats taken (cycle, client), for the replayed runs of tb_rdma_clr_*
typedef struct {
  longint t;
  int cli;
} bl_t;
bl_t beat_log[$];
// regions dropped by a clear: an AR inside one that was first presented at
// or before cycle last_t (allocated before the clear took effect) is a
// dropped burst: its beats must never reach a client
typedef struct {
  longint lo;
  longint hi;
  longint last_t;
} old_rgn_t;
old_rgn_t old_rgn[$];
int n_old_ar = 0;
// regions dropped by a clear under AR back-pressure (tb_rdma_clr_rand): from
// the clear's cycle clr_t to cycle lim, an AR inside one is a burst allocated
// before the clear only while AR has been presented in every cycle since
// clr_t (the AR buffer not yet drained) and fewer than two ARs were taken
// since clr_t (the buffer holds two); any other AR inside it is an error
typedef struct {
  longint lo;
  longint hi;
  longint clr_t;
  longint lim;
  int k0;  // ARs taken before clr_t (set in cycle clr_t)
  bit gap;  // a cycle from clr_t on without AR presented
} bp_rgn_t;
bp_rgn_t bp_rgn[$];
// a group restarted by pass_start: its old region's beats stay legal up to
// and including its start cycle (pass_start + g + 1), its new region's from then
longint grp_new_at[8];
bit ar_wait_q = 1'b0;  // AR valid and not taken at the previous edge
longint ar_first = 0;
int n_ar = 0;
int n_r = 0;
longint first_ar_cyc = -1;
longint last_r_cyc = -1;
int max_outst = 0;

// events expected
typedef struct {
  longint addr;
  longint t;
} ev_t;
ev_t exp_rerr[$];
int n_rerr = 0;
int n_tmo = 0;
bit tmo_expect_window = 1'b1;  // a tmo_ev is checked against the window
// ECC injection
bit inj_pending = 1'b0;
bit inj_ecc_double = 1'b0;  // an uncorrectable word: its data are not checked
int inj_row = -1;  // ROB row of the corrupted beat
// head-buffer RAM injection (tb_rdma_hbr_ecc): the row is not known in
// advance; the event must name one of the candidate rows, which then becomes
// inj_row (and its beat inj_beat_addr)
bit inj_hbr = 1'b0;
longint hbr_cand[int];  // candidate event address -> beat address
longint hbr_bad_addr = -1;  // beat delivered with a double error (head-buffer RAM)

function automatic bit hbr_cand_beat(longint a);
  foreach (hbr_cand[k]) if (hbr_cand[k] == a) return 1'b1;
  return 1'b0;
endfunction
longint inj_beat_addr = -1;
int n_ce = 0;
int n_ue = 0;
int n_inj_done = 0;
longint last_dsc_hs = 0;
longint last_start_cyc = -100;
int n_rd_beat = 0;  // cycles with rd_beat (performance count)

function automatic int outstanding();
  int n = 0;
  foreach (m_busy[i]) if (m_busy[i]) n++;
  return n;
endfunction

function automatic int client_of(longint a);
  if (a >= DSC_LO && a < DSC_HI) return 0;
  for (int c = 1; c < NCL; c++) if (a >= cl_lo[c] && a <= cl_hi[c]) return c;
  return -1;
endfunction

// bursts and beats of a region, by the burst rule of the read DMA page
function automatic void add_region(int c, longint start, longint bytes);
  longint a, last, wend, e;
  if (bytes == 0) begin
    cl_lo[c] = -1;
    cl_hi[c] = -2;
    return;
  end
  a = start & ~longint'(BB - 1);
  last = (start + bytes - 1) & ~longint'(BB - 1);
  if (c != 0) begin
    cl_lo[c] = a;
    cl_hi[c] = last;
  end
  while (a <= last) begin
    burst_t b;
    wend = (a & ~longint'(WIN - 1)) + WIN - BB;
    e = (wend < last) ? wend : last;
    b.addr = a;
    b.len = int'((e - a) / BB);
    exp_bursts[c].push_back(b);
    for (int k = 0; k <= b.len; k++) begin
      beat_t bt;
      bt.addr  = a + k * BB;
      bt.last  = (bt.addr == last);
      bt.burst = a;
      bt.bidx  = k;
      exp_beats[c].push_back(bt);
    end
    a = e + BB;
  end
endfunction

// ------------------------------------------------------------ configuration
longint cfg_kbase, cfg_in_base;
longint cfg_in_str;
int cfg_ngrp;

function automatic void set_layer(longint kbase, longint in_base, longint in_str, int ngrp);
  cfg_kbase = kbase;
  cfg_in_base = in_base;
  cfg_in_str = in_str;
  cfg_ngrp = ngrp;
  layer_cfg = '0;
  layer_cfg[LC_KBASE+:LC_KBASE_W] = kbase[39:0];
  layer_cfg[LC_IN_BASE+:LC_IN_BASE_W] = in_base[39:0];
  layer_cfg[LC_IN_STR+:LC_IN_STR_W] = in_str[31:0];
  layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W] = 3'(ngrp - 1);
endfunction

// expectations and pass_cfg of a pass; the caller pulses pass_start
// with_kernel = 0: a pass that starts without its kernel pass (prefetched): the
// kernel region in progress is left as it is
function automatic void set_pass(int idx, longint koff, longint kbytes, bit resid, int drop_pct = 0,
                                 bit with_kernel = 1'b1);
  pass_cfg = '0;
  pass_cfg[PC_IDX+:PC_IDX_W] = 10'(idx);
  pass_cfg[PC_KOFF+:PC_KOFF_W] = koff[31:0];
  pass_cfg[PC_KBYTES+:PC_KBYTES_W] = kbytes[31:0];
  pass_cfg[PC_FIRST] = (idx == 0);
  pass_cfg[PC_RESID] = resid;
  last_start_cyc = cyc + 2;  // rd_idle may stay high until the streams start
  if (with_kernel) begin
    exp_bursts[1].delete();
    exp_beats[1].delete();
    add_region(1, cfg_kbase + koff, kbytes);
    kp_koff   = koff[31:0];
    kp_kbytes = kbytes[31:0];
    k_preset  = 1'b1;
  end
  if (!resid) begin
    for (int g = 0; g < 8; g++) begin
      exp_bursts[2+g].delete();
      exp_beats[2+g].delete();
      cl_lo[2+g] = -1;
      cl_hi[2+g] = -2;
      grp_taken[g] = 0;
      grp_extra_ar[g] = 0;
      if (g < cfg_ngrp) begin
        add_region(2 + g, cfg_in_base + g * cfg_in_str, cfg_in_str);
        grp_stopped[g] = 1'b0;
        grp_drop_after[g] = ($urandom_range(1, 100) <= drop_pct) ?
            $urandom_range(0, exp_beats[2+g].size() - 1) : -1;
      end else begin
        grp_stopped[g] = 1'b1;
        grp_drop_after[g] = -1;
      end
    end
  end
endfunction

// with_kp: the kernel pass starts with the pass (no prefetch); without it the
// pass starts alone, as with a prefetched kernel
task automatic pulse_pass_start(bit with_kp = 1'b1);
  @(negedge clk);
  pass_start  = 1'b1;
  kp_start    = with_kp;
  after_flush = 1'b0;
  @(negedge clk);
  pass_start = 1'b0;
  kp_start   = 1'b0;
endtask

// a kernel pass alone (a prefetch): region KBASE + koff, kbytes bytes; stop:
// the consumer stops it with kd_stop after that many beats (-1: never)
task automatic start_kpass(longint koff, longint kbytes, int stop);
  @(negedge clk);
  kp_koff = koff[31:0];
  kp_kbytes = kbytes[31:0];
  k_preset = 1'b0;
  k_stop_after = -1;
  kp_start = 1'b1;
  after_flush = 1'b0;
  last_start_cyc = cyc + 2;
  @(negedge clk);
  kp_start = 1'b0;
  k_stop_after = stop;
endtask

// all kernel and group beats of the pass delivered (or dropped)
function automatic bit pass_delivered();
  if (exp_beats[1].size() != 0) return 1'b0;
  for (int g = 0; g < 8; g++) if (!grp_stopped[g]) return 1'b0;
  return 1'b1;
endfunction

task automatic wait_cond_pass(int limit, string what);
  int n = 0;
  while (!pass_delivered() || exp_beats[0].size() != 0 || dsc_budget != 0 || dsc_req_valid) begin
    @(negedge clk);
    n++;
    if (n > limit)
      fail($sformatf(
           "%s: not delivered after %0d cycles (kernel left %0d, dsc left %0d, %s)",
           what,
           limit,
           exp_beats[1].size(),
           exp_beats[0].size(),
           grp_state()
           ));
  end
endtask

function automatic string grp_state();
  string s = "groups";
  for (int g = 0; g < 8; g++)
  s = {
    s,
    $sformatf(" %0d:%0d/%0d%s", g, grp_taken[g], exp_beats[2+g].size(), grp_stopped[g] ? "s" : "")
  };
  return s;
endfunction

task automatic wait_idle(int limit, string what);
  int n = 0;
  // rd_idle is registered: give it a few cycles after the last activity
  repeat (3) @(negedge clk);
  while (!rd_idle) begin
    @(negedge clk);
    n++;
    if (n > limit)
      fail($sformatf("%s: rd_idle low %0d cycles (outstanding %0d)", what, limit, outstanding()));
  end
  if (outstanding() != 0)
    fail($sformatf("%s: rd_idle with %0d bursts outstanding", what, outstanding()));
endtask

task automatic run_pass(int idx, longint koff, longint kbytes, bit resid, int drop_pct, int limit,
                        string what);
  @(negedge clk);
  set_pass(idx, koff, kbytes, resid, drop_pct);
  if (verbose) begin
    $display("%0d: start %s: kernel %010h..%010h", cyc, what, cl_lo[1], cl_hi[1]);
    for (int g = 0; g < 8; g++)
    if (!grp_stopped[g])
      $display(
          "   group %0d %010h..%010h drop after %0d", g, cl_lo[2+g], cl_hi[2+g], grp_drop_after[g]
      );
  end
  pulse_pass_start();
  wait_cond_pass(limit, what);
  wait_idle(limit, what);
endtask

task automatic do_reset();
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
endtask

function automatic void model_reset();
  foreach (m_busy[i]) m_busy[i] = 1'b0;
  foreach (id_done_cyc[i]) id_done_cyc[i] = -1;
  foreach (grp_new_at[k]) grp_new_at[k] = -1;
  cur_id = -1;
  ar_wait_q = 1'b0;
  for (int c = 0; c < NCL; c++) begin
    exp_bursts[c].delete();
    exp_beats[c].delete();
  end
  for (int g = 0; g < 8; g++) grp_stopped[g] = 1'b1;
  exp_rerr.delete();
  stray_q.delete();
  r_drv_stray = 1'b0;
  inj_pending = 1'b0;
  after_flush = 1'b0;
  dsc_req_v = 1'b0;
  n_r = 0;  // R handshakes and rd_beat are compared since the last reset
  n_rd_beat = 0;
  foreach (grp_pulse_q[k]) grp_pulse_q[k] = 1'b0;
  ar_ready <= 1'b0;
  r_valid  <= 1'b0;
  kd_ready <= 1'b0;
  kd_stop  <= 1'b0;
  k_gen_exp = 1'b0;
  k_stop_after = -1;
  k_stopped = 1'b0;
  in_ready <= 1'b0;
  dsc_ready <= 1'b0;
  dsc_req_valid <= 1'b0;
  in_grp_done <= '0;
  inj_ecc <= 2'b00;
endfunction

// ------------------------------------------------------------ AR acceptance
function automatic bit is_old_ar(longint a, longint t);
  foreach (old_rgn[i])
  if (a >= old_rgn[i].lo && a <= old_rgn[i].hi && t <= old_rgn[i].last_t) return 1'b1;
  return 1'b0;
endfunction

// an AR of a cleared region first presented in the three cycles after the
// clear took effect: no allocation of the client is made from then on, and a
// new region's first AR comes later (its first candidate three cycles after
// its start, the grant and the allocation before the AR)
function automatic bit is_late_old_ar(longint a, longint t);
  foreach (old_rgn[i])
  if (a >= old_rgn[i].lo && a <= old_rgn[i].hi && t > old_rgn[i].last_t &&
      t <= old_rgn[i].last_t + 3)
    return 1'b1;
  return 1'b0;
endfunction

// 0: not in a back-pressure dropped region now; 1: a burst allocated before
// its clear; 2: an AR that cannot be one
function automatic int bp_old_ar(longint a);
  int r = 0;
  foreach (bp_rgn[i])
  if (a >= bp_rgn[i].lo && a <= bp_rgn[i].hi && cyc >= bp_rgn[i].clr_t &&
      cyc <= bp_rgn[i].lim) begin
    if (bp_rgn[i].gap || n_ar - bp_rgn[i].k0 >= 2) return 2;
    r = 1;
  end
  return r;
endfunction

task automatic on_ar();
  int c;
  int id = int'(ar_id);
  longint a = longint'(ar_addr);
  int len = int'(ar_len);
  if (m_busy[id]) fail($sformatf("AR ID %0d reused while outstanding", id));
  if (ar_len > 8'd15) fail($sformatf("ar_len %0d > 15", ar_len));
  if ((a % BB) != 0) fail($sformatf("ar_addr %010h not beat aligned", a));
  if (((a & 4095) + (len + 1) * BB) > 4096)
    fail($sformatf("AR %010h len %0d crosses 4 KB", a, len));
  c = client_of(a);
  // a clear's window wins over a later restart's (the client is stopped
  // from the cycle after its clear until its new start)
  if (bp_old_ar(a) == 2) begin
    fail($sformatf("AR %010h len %0d of a cleared region after the AR buffer drained", a, len));
  end else if (bp_old_ar(a) == 1) begin
    n_old_ar++;
    c = -2;
  end else if (is_late_old_ar(a, ar_first)) begin
    fail($sformatf("AR %010h len %0d of a cleared region after the clear", a, len));
  end else if (is_old_ar(a, ar_first)) begin
    n_old_ar++;
    c = -2;
  end else if (c < 0 && !(k_extra_ar < 2 && a >= k_old_lo && a <= k_old_hi))
    fail($sformatf("AR %010h len %0d outside every client region", a, len));
  if (c == -2) begin
    // dropped burst of a cleared client (old_rgn)
  end else if (after_flush) begin
    flush_extra_ar++;
    if (flush_extra_ar > 2) fail($sformatf("AR %010h issued after flush (%0d)", a, flush_extra_ar));
  end else if (c < 0 && k_extra_ar < 2 && a >= k_old_lo && a <= k_old_hi) begin
    // kernel AR of a region dropped by kd_stop or kp_start, issued before the
    // stop reached the AR stage: its data are dropped
    k_extra_ar++;
    c = -2;
  end else if (c == 1 && k_stopped) begin
    k_extra_ar++;
    if (k_extra_ar > 2)
      fail($sformatf("AR %010h: kernel client issued %0d ARs after kd_stop", a, k_extra_ar));
  end else if (c >= 2 && grp_stopped[c-2]) begin
    grp_extra_ar[c-2]++;
    if (verbose)
      $display(
          "%0d: AR %010h of stopped group %0d, first presented at %0d, pulse at %0d",
          cyc,
          a,
          c - 2,
          ar_first,
          grp_stop_cyc[c-2]
      );
    if (grp_extra_ar[c-2] > 2)
      fail($sformatf(
           "AR %010h: group %0d issued %0d ARs after in_grp_done", a, c - 2, grp_extra_ar[c-2]));
  end else begin
    if (exp_bursts[c].size() == 0)
      fail($sformatf("AR %010h len %0d for client %0d beyond its region", a, len, c));
    if (exp_bursts[c][0].addr != a || exp_bursts[c][0].len != len)
      fail($sformatf(
           "client %0d AR %010h len %0d, burst rule expects %010h len %0d",
           c,
           a,
           len,
           exp_bursts[c][0].addr,
           exp_bursts[c][0].len
           ));
    void'(exp_bursts[c].pop_front());
  end
  if (verbose) $display("%0d: AR id %0d addr %010h len %0d client %0d", cyc, id, a, len, c);
  m_busy[id] = 1'b1;
  m_addr[id] = a;
  m_len[id] = len;
  m_sent[id] = 0;
  m_ready_at[id] = cyc + $urandom_range(lat_min, lat_max);
  m_alloc[id] = ar_first - 1;
  m_errd[id] = 1'b0;
  m_tmo_fired[id] = 1'b0;
  m_cli[id] = c;
  begin
    arl_t l;
    l.t = ar_first;
    l.id = id;
    l.addr = a;
    l.len = len;
    l.cli = c;
    l.reuse = (id_done_cyc[id] < 0) ? -1 : ar_first - id_done_cyc[id];
    ar_log.push_back(l);
  end
  n_ar++;
  if (first_ar_cyc < 0) first_ar_cyc = ar_first;
  if (outstanding() > max_outst) max_outst = outstanding();
endtask

// ------------------------------------------------------------ R channel
task automatic on_r();
  int id = int'(r_id);
  bit first_err, rl_bad;
  n_r++;
  last_r_cyc = cyc;
  if (r_drv_stray) begin
    // no outstanding burst has this ID: one event at address 0, beat dropped
    ev_t e;
    if (m_busy[id]) fail($sformatf("bench: stray beat sent for outstanding ID %0d", id));
    n_stray++;
    if (verbose) $display("%0d: stray R id %0d resp %0d last %0b", cyc, id, r_resp, r_last);
    if (!after_flush) begin
      e.addr = 0;
      e.t = cyc;
      exp_rerr.push_back(e);
    end
    return;
  end
  first_err = (r_resp != 2'b00 && !m_errd[id]);
  rl_bad = (r_last !== (m_sent[id] == m_len[id]));  // r_last mismatch: one event per beat
  if (rl_bad) n_rl_bad++;
  if (first_err) m_errd[id] = 1'b1;
  if ((first_err || rl_bad) && !after_flush) begin
    ev_t e;
    e.addr = m_addr[id];
    e.t = cyc;
    exp_rerr.push_back(e);
  end
  if (inj_pending && inj_row < 0 && !inj_hbr) begin
    inj_row = 16 * id + m_sent[id];
    inj_beat_addr = m_addr[id] + m_sent[id] * BB;
  end
  m_sent[id]++;
  if (m_sent[id] > m_len[id]) begin
    m_busy[id] = 1'b0;
    id_done_cyc[id] = cyc;
    if (cur_id == id) cur_id = -1;
  end
endtask

task automatic drive_r();
  int cand[$];
  int id;
  if (r_valid && !r_ready) return;  // hold (r_ready is expected always high)
  r_drv_stray = 1'b0;
  if (stray_q.size() != 0) begin
    stray_t st = stray_q.pop_front();
    if (m_busy[st.id]) fail($sformatf("bench: stray beat requested for outstanding ID %0d", st.id));
    r_valid <= 1'b1;
    r_id <= 4'(st.id);
    for (int k = 0; k < DW / 32; k++) r_data[32*k+:32] <= $urandom();
    r_resp <= st.resp;
    r_last <= st.last;
    r_drv_stray = 1'b1;
    return;
  end
  if (cur_id >= 0 && !r_interleave) begin
    id = cur_id;
  end else begin
    foreach (m_busy[i])
    if (m_busy[i] && m_ready_at[i] <= cyc && !held(m_addr[i])) cand.push_back(i);
    if (cand.size() == 0 || $urandom_range(1, 100) <= r_gap_pct || (r_pat45 && cyc % 5 == 4)) begin
      r_valid <= 1'b0;
      return;
    end
    if (r_in_order) begin
      id = cand[0];
      foreach (cand[i]) if (m_ready_at[cand[i]] < m_ready_at[id]) id = cand[i];
    end else begin
      id = cand[$urandom_range(0, cand.size()-1)];
    end
    cur_id = id;
  end
  if (!r_interleave && ($urandom_range(1, 100) <= r_gap_pct || (r_pat45 && cyc % 5 == 4))) begin
    r_valid <= 1'b0;
    return;
  end
  r_valid <= 1'b1;
  r_id <= 4'(id);
  r_data <= beat_data(m_addr[id] + m_sent[id] * BB);
  r_resp <= resp_of(m_addr[id], m_sent[id]);
  r_last <= (m_sent[id] == m_len[id]) ^ rl_inv(m_addr[id], m_sent[id]);
  if (m_sent[id] == m_len[id] && stray_after_last > 0 && stray_q.size() == 0) begin
    // the next beat carries the ID of this burst, then complete (not outstanding)
    stray_t st;
    st.id   = id;
    st.resp = 2'($urandom_range(0, 3));
    st.last = 1'($urandom_range(0, 1));
    stray_q.push_back(st);
    stray_after_last--;
  end
endtask

// ------------------------------------------------------------ client checks
task automatic check_beat(int c, logic [DW-1:0] d, bit last, string nm);
  beat_t b;
  if (exp_beats[c].size() == 0) fail($sformatf("%s beat beyond the expected stream", nm));
  b = exp_beats[c].pop_front();
  n_rd_beats[c]++;
  begin
    bl_t l;
    l.t   = cyc;
    l.cli = c;
    beat_log.push_back(l);
  end
  // a head-buffer RAM double error may be delivered in the cycle of its event:
  // the beat of a candidate row is taken as the corrupted one and checked
  // against the event's row by the test (hbr_bad_addr)
  if (d !== beat_data(
          b.addr
      ) && inj_hbr && inj_ecc_double && hbr_bad_addr < 0 && hbr_cand_beat(
          b.addr
      ))
    hbr_bad_addr = b.addr;
  else if (d !== beat_data(b.addr) && !(inj_row >= 0 && b.addr == inj_beat_addr && inj_ecc_double))
    fail($sformatf("%s beat at %010h: data %h expected %h", nm, b.addr, d, beat_data(b.addr)));
  if (last !== b.last)
    fail($sformatf("%s beat at %010h: last/end flag %0b expected %0b", nm, b.addr, last, b.last));
  if (c == 0) begin
    bit upto = 1'b0, any = 1'b0;
    for (int k = 0; k < DSC_BEATS; k++) begin
      if (resp_of(b.burst, k) != 2'b00) begin
        any = 1'b1;
        if (k <= b.bidx) upto = 1'b1;
      end
    end
    if ((upto && !dsc_err) || (!any && dsc_err) || (b.last && dsc_err != any))
      fail($sformatf(
           "descriptor beat %0d of %010h: dsc_err %0b (error on beats so far %0b, %s)",
           b.bidx,
           b.burst,
           dsc_err,
           upto,
           any ? "fetch has an error" : "no error"
           ));
  end
endtask



function automatic bit beats_pending();
  for (int c = 0; c < NCL; c++) if (exp_beats[c].size() != 0) return 1'b1;
  return 1'b0;
endfunction

// ------------------------------------------------------------ events
task automatic check_events();
  if (rerr_ev) begin
    ev_t e;
    if (exp_rerr.size() == 0) begin
      if (!after_flush) fail($sformatf("rerr_ev at %010h without an error response", rerr_addr));
    end else begin
      e = exp_rerr.pop_front();
      if (longint'(rerr_addr) != e.addr)
        fail($sformatf("rerr_addr %010h expected burst address %010h", rerr_addr, e.addr));
      if (cyc - e.t < 1 || cyc - e.t > 3)
        fail($sformatf("rerr_ev %0d cycles after the R beat (spec: one cycle after R1)", cyc - e.t
             ));
      n_rerr++;
    end
  end
  if (exp_rerr.size() != 0 && cyc - exp_rerr[0].t > 3)
    fail($sformatf("no rerr_ev for the error response of burst %010h", exp_rerr[0].addr));
  if (tmo_ev) begin
    int id = -1;
    foreach (m_busy[i]) if (m_busy[i] && m_addr[i] == longint'(tmo_addr) && !m_tmo_fired[i]) id = i;
    if (axi_timeout == 0) fail($sformatf("tmo_ev at %010h with axi_timeout 0", tmo_addr));
    if (id < 0)
      fail($sformatf("tmo_ev at %010h: no open burst there that has not fired yet", tmo_addr));
    if (tmo_expect_window &&
        (cyc - m_alloc[id] < longint'(axi_timeout) ||
         cyc - m_alloc[id] > longint'(axi_timeout) + 19))
      fail($sformatf(
           "tmo_ev for %010h %0d cycles after allocation, window %0d..%0d",
           tmo_addr,
           cyc - m_alloc[id],
           axi_timeout,
           axi_timeout + 19
           ));
    m_tmo_fired[id] = 1'b1;
    n_tmo++;
  end
  if (axi_timeout != 0)
    foreach (m_busy[i])
      if (m_busy[i] && !m_tmo_fired[i] && cyc - m_alloc[i] > longint'(axi_timeout) + 19)
        fail($sformatf(
             "no tmo_ev for burst %010h (ID %0d) %0d cycles after allocation",
             m_addr[i],
             i,
             cyc - m_alloc[i]
             ));
  if ((rob_ce_ev || rob_ue_ev) && inj_hbr && inj_row < 0) begin
    if (!hbr_cand.exists(int'(rob_err_addr)))
      fail($sformatf(
           "rob_%s_ev at %03h: not the head-buffer RAM row of a beat written after the injection",
           rob_ce_ev ? "ce" : "ue",
           rob_err_addr
           ));
    inj_row = int'(rob_err_addr);
    inj_beat_addr = hbr_cand[inj_row];
  end
  if (rob_ce_ev || rob_ue_ev) begin
    if (inj_row < 0)
      fail($sformatf("rob_%s_ev (row %0d) without injection", rob_ce_ev ? "ce" : "ue", rob_err_addr
           ));
    if (rob_ce_ev && rob_ue_ev) fail("rob_ce_ev and rob_ue_ev together");
    if (rob_ce_ev == inj_ecc_double)
      fail($sformatf(
           "rob_%s_ev for a %s injection",
           rob_ce_ev ? "ce" : "ue",
           inj_ecc_double ? "double" : "single"
           ));
    if (longint'(rob_err_addr) != longint'(inj_row))
      fail($sformatf("rob_err_addr %0d expected ROB row %0d", rob_err_addr, inj_row));
    if (rob_ce_ev) n_ce++;
    else n_ue++;
  end
  if (verbose && (inj_done || rob_ce_ev || rob_ue_ev || (r_valid && r_ready && inj_ecc != 0)))
    $display(
        "%0d: inj_ecc %b inj_done %b R hs %b id %0d beat %0d ce %b ue %b row %0d",
        cyc,
        inj_ecc,
        inj_done,
        r_valid && r_ready,
        r_id,
        m_sent[r_id] - 1,
        rob_ce_ev,
        rob_ue_ev,
        rob_err_addr
    );
  if (inj_done) begin
    if (inj_ecc == 2'b00) fail("inj_done without injection request");
    if (inj_row < 0 && !inj_hbr) fail("inj_done before any R beat was taken");
    n_inj_done++;
    inj_ecc <= 2'b00;
    inj_pending = 1'b0;
  end
  if (rd_idle && outstanding() != 0)
    fail($sformatf("rd_idle with %0d bursts outstanding", outstanding()));
  if (rd_idle && cyc > last_start_cyc + 12 && cyc > last_dsc_hs + 12 && beats_pending())
    fail($sformatf(
         {
           "rd_idle while client data are still expected (%0d cycles after pass_start; ",
           "kernel %0d, dsc %0d, %s)"
         },
         cyc - last_start_cyc,
         exp_beats[1].size(),
         exp_beats[0].size(),
         grp_state()
         ));
endtask

// ------------------------------------------------------------ client models

task automatic clients();
  bit grace = (cyc <= flush_cyc + 2);
  int g = int'(in_sel);
  // descriptor
  if (dsc_valid && dsc_ready) begin
    if (!(grace && exp_beats[0].size() == 0)) check_beat(0, dsc_data, dsc_last, "descriptor");
  end else if (dsc_valid && exp_beats[0].size() == 0 && !grace) begin
    fail("dsc_valid with no descriptor beat expected");
  end
  // kernel: a beat offered when its region is dropped (kd_stop or a
  // kp_start) stays offered, unchanged, until taken, and is then dropped
  if (kd_stop && kd_valid && !kd_ready && !k_held) begin
    k_held = 1'b1;  // offered in the stop cycle and not taken
    k_held_beat = {kd_gen, kd_data};
  end else if (kp_start && kd_valid && !k_held) begin
    k_held = 1'b1;  // in the output register before the kp_start: the old region's beat
    k_held_beat = {kd_gen, kd_data};
  end
  if (k_held) begin
    if (!kd_valid || {kd_gen, kd_data} !== k_held_beat)
      fail("a kernel beat offered when its region was dropped changed before it was taken");
    if (kd_valid && kd_ready) k_held = 1'b0;
  end else if (kd_valid && (kp_start || cyc <= k_quiet_until)) begin
    fail("kd_valid from a kp_start cycle until the kernel client's clear two cycles later");
  end else if (kd_valid && kd_ready) begin
    if (!(grace && exp_beats[1].size() == 0)) begin
      check_beat(1, kd_data, kd_last, "kernel");
      if (kd_gen !== k_gen_exp)
        fail($sformatf(
             "kernel beat with kd_gen %0b, the kernel pass's generation is %0b", kd_gen, k_gen_exp
             ));
      k_taken++;
    end
  end else if (kd_valid && exp_beats[1].size() == 0 && !grace) begin
    fail($sformatf(
         "kd_valid with no kernel beat expected%s",
         k_stopped ? " (the region was stopped by kd_stop)" : ""
         ));
  end
  if (kd_stop) begin
    k_old_lo = cl_lo[1];
    k_old_hi = cl_hi[1];
    exp_beats[1].delete();
    exp_bursts[1].delete();
    k_stopped  = 1'b1;
    k_stop_cyc = cyc;
    k_extra_ar = 0;
    n_kstop++;
  end
  if (kp_start) begin
    if (!k_preset) begin
      if (!k_stopped) begin
        k_old_lo   = cl_lo[1];
        k_old_hi   = cl_hi[1];
        k_extra_ar = 0;
      end
      exp_beats[1].delete();
      exp_bursts[1].delete();
      add_region(1, cfg_kbase + longint'(kp_koff), longint'(kp_kbytes));
    end
    k_preset = 1'b0;
    k_quiet_until = cyc + 2;
    k_gen_exp = !k_gen_exp;
    k_taken = 0;
    k_stop_sent = 1'b0;
    k_stopped = 1'b0;
    n_kpass++;
  end
  // input groups; in_avail[g] is the in_valid that in_sel = g shows
  if (in_avail[g] !== in_valid) fail($sformatf("in_avail[%0d] differs from in_valid", g));
  if (in_valid && in_ready) begin
    if (!(grace && exp_beats[2+g].size() == 0)) begin
      check_beat(2 + g, in_data, in_end, $sformatf("group %0d", g));
      grp_taken[g]++;
      sel_row_cnt++;
    end
  end else if (in_valid && exp_beats[2+g].size() == 0 && !grace) begin
    fail($sformatf(
         "in_valid for group %0d (in_sel) with no beat expected%s",
         g,
         grp_stopped[g] ? " (stopped by in_grp_done)" : ""
         ));
  end
  // in_grp_done sampled this edge: the group stops now
  for (int k = 0; k < 8; k++)
    if (in_grp_done[k]) begin
      exp_beats[2+k].delete();
      exp_bursts[2+k].delete();
      grp_stopped[k]  = 1'b1;
      grp_stop_cyc[k] = cyc;
      if (verbose) $display("%0d: in_grp_done[%0d] after %0d beats", cyc, k, grp_taken[k]);
      grp_pulse_q[k] = 1'b0;
    end
  // a group restarted by pass_start: the new region from its start cycle on
  for (int k = 0; k < 8; k++)
    if (grp_new_at[k] == cyc) begin
      exp_beats[2+k].delete();
      exp_bursts[2+k].delete();
      add_region(2 + k, cfg_in_base + k * cfg_in_str, cfg_in_str);
      grp_taken[k] = 0;
      grp_extra_ar[k] = 0;
      grp_stopped[k] = 1'b0;
      grp_drop_after[k] = -1;
      grp_new_at[k] = -1;
    end
  // a stopped group shows no head beat from the cycle after its stop
  if (chk_avail_stop && !grace)
    for (int k = 0; k < 8; k++)
      if (grp_stopped[k] && exp_beats[2+k].size() == 0 && cyc > grp_stop_cyc[k] && in_avail[k])
        fail($sformatf(
             "in_avail[%0d] high %0d cycles after the group stopped", k, cyc - grp_stop_cyc[k]));
  // descriptor requests
  if (dsc_req_valid && dsc_req_ready) begin
    add_region(0, longint'(dsc_req_addr), 128);
    last_dsc_hs = cyc;
    dsc_req_v   = 1'b0;
    dsc_req_valid <= 1'b0;
  end
  if (flush) begin
    for (int c = 0; c < NCL; c++) begin
      exp_beats[c].delete();
      exp_bursts[c].delete();
    end
    for (int k = 0; k < 8; k++) grp_stopped[k] = 1'b1;
    after_flush = 1'b1;
    flush_extra_ar = 0;
    k_gen_exp = 1'b0;
    k_stop_after = -1;
    k_stopped = 1'b0;
    flush_cyc = cyc;
    dsc_budget = 0;
    dsc_req_v = 1'b0;
    dsc_req_valid <= 1'b0;
    exp_rerr.delete();
  end
endtask

task automatic drive_clients();
  bit grace = (cyc <= flush_cyc + 2);
  logic [7:0] pulse = '0;
  int cur = int'(in_sel);
  int cand[$];
  // stop a group after its in_end beat or at its early-drop point
  // (never in the pass_start cycle: the unpacker stops a group of a running pass)
  for (int k = 0; k < 8; k++)
    if (!grp_stopped[k] && !grp_pulse_q[k] && cyc >= last_start_cyc && grp_new_at[k] < 0 &&
      (exp_beats[2+k].size() == 0 ||
       (grp_drop_after[k] >= 0 && grp_taken[k] >= grp_drop_after[k]))) begin
      if (exp_beats[2+k].size() == 0 || $urandom_range(0, 1)) begin
        pulse[k] = 1'b1;
        grp_pulse_q[k] = 1'b1;
      end
    end
  in_grp_done <= pulse;
  // in_sel: a register of the consumer
  for (int k = 0; k < 8; k++) if (!grp_stopped[k] && !grp_pulse_q[k]) cand.push_back(k);
  if (sel_fixed >= 0) begin
    in_sel <= 3'(sel_fixed);
    sel_row_cnt = 0;
  end else if (sel_row_beats > 0) begin
    if (cand.size() != 0 && (grp_stopped[cur] || grp_pulse_q[cur] ||
                             sel_row_cnt >= sel_row_beats)) begin
      int nx = -1;
      for (int k = 1; k <= 8 && nx < 0; k++)
      if (!grp_stopped[(cur+k)%8] && !grp_pulse_q[(cur+k)%8]) nx = (cur + k) % 8;
      in_sel <= 3'(nx);
      sel_row_cnt = 0;
    end
  end else if (cand.size() != 0 && (grp_stopped[cur] || grp_pulse_q[cur] || $urandom_range(
          1, 100
      ) <= sel_switch_pct)) begin
    in_sel <= 3'(cand[$urandom_range(0, cand.size()-1)]);
  end
  in_ready <= ($urandom_range(1, 100) <= in_ready_pct);
  // the kernel consumer takes k_stop_after beats, then stops the region
  if (k_stop_after >= 0 && k_taken >= k_stop_after) begin
    kd_ready <= k_held;  // takes (and drops) only a beat held across the stop, as the loader does
    kd_stop  <= !k_stop_sent && !k_stopped;
    if (!k_stop_sent && !k_stopped) k_stop_sent = 1'b1;
  end else begin
    kd_ready <= ($urandom_range(1, 100) <= kd_ready_pct);
    kd_stop  <= 1'b0;
  end
  dsc_ready <= ($urandom_range(1, 100) <= dsc_ready_pct);
  if (!dsc_req_v && dsc_budget > 0 && !grace && cyc >= dsc_req_from && $urandom_range(
          1, 100
      ) <= dsc_req_pct) begin
    dsc_req_v = 1'b1;
    dsc_req_valid <= 1'b1;
    dsc_req_addr  <= 40'(DSC_LO + 128 * $urandom_range(0, dsc_addr_span - 1));
    dsc_budget--;
  end
endtask

// ------------------------------------------------------------ the rising edge
always @(posedge clk) begin
  cyc++;
  if (!rst_n) begin
    model_reset();
  end else begin
    if (pass_start) last_start_cyc = cyc;
    foreach (bp_rgn[i]) begin
      if (cyc == bp_rgn[i].clr_t) bp_rgn[i].k0 = n_ar;
      if (cyc >= bp_rgn[i].clr_t && !ar_valid) bp_rgn[i].gap = 1'b1;
    end
    if (ar_valid && !ar_wait_q) ar_first = cyc;
    if (ar_valid && ar_ready) on_ar();
    ar_wait_q = ar_valid && !ar_ready;
    if (r_valid && r_ready) on_r();
    if (rd_beat) n_rd_beat++;
    clients();
    check_events();
    ar_ready <= ($urandom_range(1, 100) <= ar_ready_pct);
    drive_r();
    drive_clients();
  end
end

// ------------------------------------------------------------ end of test
task automatic finish_test();
  repeat (20) @(negedge clk);
  if (exp_rerr.size() != 0) fail("rerr_ev missing at the end");
  if (n_rd_beat != n_r)
    fail($sformatf("rd_beat high in %0d cycles for %0d R handshakes", n_rd_beat, n_r));
  if (n_err == 0) begin
    $display("%s: %0d ARs, %0d R beats, most outstanding %0d, client beats dsc %0d kernel %0d",
             NAME, n_ar, n_r, max_outst, n_rd_beats[0], n_rd_beats[1]);
    $display("TEST PASSED %s", NAME);
  end
  $finish;
endtask

// a test that hangs fails
initial begin
  #(2 * 64'd4_000_000);
  fail("simulation time limit");
end
