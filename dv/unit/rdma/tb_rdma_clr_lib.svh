// ----------------------------------------------------------------------------
// tb_rdma_clr_lib.svh: the replayed runs of the clear-after-grant cases
// (tb_rdma_clr_flush, _grp, _kstop, _kstart).
//
// A clear of a client (flush, in_grp_done, kd_stop, a kernel or group start)
// is put in a chosen cycle relative to a chosen grant of the read DMA's
// arbiter, seen only at the ports. The read DMA page gives the grant's
// place: the allocation follows the grant by one cycle and ar_valid the
// allocation by one cycle (AR buffer), so with ar_ready always high a burst
// granted in cycle G is first presented on AR in cycle G + 2. A scenario
// (every knob fixed, R bursts in the order they fall due) is run once in full
// from reset (calibration: the AR log gives each grant's cycle, client and
// ID, and how soon after the ID's previous burst it was granted); each
// replayed run repeats it from reset and puts the clear in cycle G + d. The
// replay's ARs up to the clear must equal the calibration's (cycle, ID,
// address, length), or the run fails as not a replay.
// After the clear: the clear's own restart (a new kernel region, the groups'
// restart by pass_start) or an immediate restart of the cleared client;
// every delivered beat is checked against the memory image by the harness,
// a dropped burst (an AR of the cleared region allocated before the clear
// took effect) must not reach a client, at most two such ARs per clear, and
// rd_idle must rise at the end (every slot, the dropped ones included, free).
// ----------------------------------------------------------------------------
localparam longint CLR_KBASE = 64'h19_0000_0000;
localparam longint CLR_INBASE = 64'h29_0000_0000;
localparam longint CLR_STRIDE = 4096;  // bytes per group
localparam int CLR_NGRP = 3;
localparam longint CLR_KBYTES = 16 * 1024;
localparam longint CLR_KOFF2 = 64 * 1024;  // kernel region of a restart
localparam int CLR_LIMIT = 200000;  // cycles for a pass to be delivered

typedef struct {
  longint g;  // grant cycle, relative to the pass_start cycle
  int id;
  longint addr;
  int len;
  int cli;
  longint reuse;
} clr_gnt_t;

clr_gnt_t clr_cal[$];  // grants of the calibration run
bl_t clr_cal_beats[$];  // client beats taken in the calibration run (relative cycles)
longint clr_p = 0;  // pass_start cycle of the current run
int clr_runs = 0;
int clr_sc_lat[2] = '{60, 190};

// per-run state of the harness back to what a run from reset sees
task automatic clr_init(int sc);
  do_reset();
  axi_timeout = 32'd20000;
  ar_ready_pct = 100;
  r_gap_pct = 0;
  lat_min = clr_sc_lat[sc];
  lat_max = clr_sc_lat[sc];
  r_interleave = 1'b0;
  r_in_order = 1'b1;
  r_pat45 = 1'b0;
  kd_ready_pct = 100;
  in_ready_pct = 100;
  dsc_ready_pct = 100;
  dsc_req_pct = 100;
  dsc_addr_span = 1;
  dsc_budget = 0;
  sel_fixed = -1;
  sel_switch_pct = 0;
  sel_row_beats = 16;
  sel_row_cnt = 0;
  in_sel = 3'd0;
  chk_avail_stop = 1'b1;
  k_stop_after = -1;
  k_stopped = 1'b0;
  k_held = 1'b0;
  k_old_lo = -1;
  k_old_hi = -2;
  k_extra_ar = 0;
  k_quiet_until = -1;
  flush_cyc = -100;
  after_flush = 1'b0;
  flush_extra_ar = 0;
  old_rgn.delete();
  n_old_ar = 0;
  ar_log.delete();
  beat_log.delete();
  for (int k = 0; k < 8; k++) begin
    grp_new_at[k]   = -1;
    grp_stop_cyc[k] = -1;
    grp_pulse_q[k]  = 1'b0;
  end
  @(negedge clk);
  set_layer(CLR_KBASE, CLR_INBASE, CLR_STRIDE, CLR_NGRP);
  set_pass(0, 0, CLR_KBYTES, 1'b0, 0);
  @(negedge clk);
  // pass_start and kp_start in the next cycle; a descriptor fetch requested
  // 150 cycles later, while the streams run
  pass_start = 1'b1;
  kp_start = 1'b1;
  dsc_budget = 1;
  clr_p = cyc + 1;
  dsc_req_from = clr_p + 150;
  @(negedge clk);
  pass_start = 1'b0;
  kp_start   = 1'b0;
endtask

// wait at falling edges until the next rising edge is that of cycle t
task automatic clr_wait_to(longint t);
  if (cyc > t - 1) fail($sformatf("bench: cycle %0d already past (now %0d)", t, cyc));
  while (cyc < t - 1) @(negedge clk);
endtask

task automatic clr_finish_run(string what);
  wait_cond_pass(CLR_LIMIT, what);
  wait_idle(CLR_LIMIT, what);
  if (n_old_ar > 2) fail($sformatf("%s: %0d ARs of dropped regions (at most 2)", what, n_old_ar));
  clr_runs++;
endtask

task automatic clr_calibrate(int sc);
  clr_init(sc);
  clr_finish_run($sformatf("scenario %0d calibration", sc));
  clr_cal.delete();
  foreach (ar_log[i]) begin
    clr_gnt_t e;
    e.g = ar_log[i].t - 2 - clr_p;
    e.id = ar_log[i].id;
    e.addr = ar_log[i].addr;
    e.len = ar_log[i].len;
    e.cli = ar_log[i].cli;
    e.reuse = ar_log[i].reuse;
    clr_cal.push_back(e);
  end
  clr_cal_beats.delete();
  foreach (beat_log[i]) begin
    bl_t b = beat_log[i];
    b.t -= clr_p;
    clr_cal_beats.push_back(b);
  end
  $display("%s: scenario %0d (latency %0d): %0d grants in the calibration run", NAME, sc,
           clr_sc_lat[sc], clr_cal.size());
endtask

// the replay up to cycle t (relative) presented the calibration's ARs
function automatic void clr_check_replay(longint t, string what);
  int n = 0;
  foreach (ar_log[i]) begin
    if (ar_log[i].t - clr_p > t) break;
    if (n >= clr_cal.size() || ar_log[i].t - 2 - clr_p != clr_cal[n].g ||
        ar_log[i].id != clr_cal[n].id || ar_log[i].addr != clr_cal[n].addr ||
        ar_log[i].len != clr_cal[n].len)
      fail($sformatf("%s: not a replay of the calibration run at AR %0d", what, n));
    n++;
  end
  for (int i = n; i < clr_cal.size(); i++)
  if (clr_cal[i].g + 2 <= t)
    fail($sformatf(
         "%s: calibration AR %0d (cycle %0d) missing in the replay", what, i, clr_cal[i].g + 2));
endfunction

// grants of the calibration run chosen as targets for clients lo..hi: the
// first (after skip grants of these clients), the first grant of an ID that
// was used before, the grant of a reused ID granted soonest after its
// previous burst completed (the free mask one cycle behind), the middle one
// and the last one of these clients
function automatic void clr_targets(int lo, int hi, int skip, ref int tg[$]);
  int mine[$];
  int first = -1, reuse = -1, tight = -1;
  int pick[5];
  tg.delete();
  foreach (clr_cal[i]) if (clr_cal[i].cli >= lo && clr_cal[i].cli <= hi) mine.push_back(i);
  foreach (mine[k]) begin
    int i = mine[k];
    if (first < 0 && k >= skip) first = i;
    if (reuse < 0 && clr_cal[i].reuse >= 0) reuse = i;
    if (clr_cal[i].reuse >= 0 && i != reuse &&
        (tight < 0 || clr_cal[i].reuse < clr_cal[tight].reuse))
      tight = i;
  end
  pick[0] = first;
  pick[1] = reuse;
  pick[2] = tight;
  pick[3] = (mine.size() != 0) ? mine[mine.size()/2] : -1;
  pick[4] = (mine.size() != 0) ? mine[mine.size()-1] : -1;
  foreach (pick[k]) begin
    bit dup = 1'b0;
    if (pick[k] < 0) continue;
    foreach (tg[j]) if (tg[j] == pick[k]) dup = 1'b1;
    if (!dup) tg.push_back(pick[k]);
  end
  foreach (tg[j])
  $display(
      "%s:   target grant %0d: cycle %0d, client %0d, ID %0d, %s",
      NAME,
      tg[j],
      clr_cal[tg[j]].g,
      clr_cal[tg[j]].cli,
      clr_cal[tg[j]].id,
      (clr_cal[tg[j]].reuse < 0) ? "first use of the ID" : $sformatf(
          "ID reused %0d cycles after its previous burst", clr_cal[tg[j]].reuse
      )
  );
endfunction

// beats of the calibration run chosen as targets for clients lo..hi (relative
// cycles in which the beat was taken): the tenth beat of these clients and
// the one in the middle of their beats. A clear from four cycles before such
// a beat to the beat's own cycle finds beats of the client in the read
// DMA's read pipeline and output FIFO (grants come right after a slot's
// last beat was read, when that client's read pipeline may be empty).
function automatic void clr_beat_targets(int lo, int hi, ref int tb[$]);
  int mine[$];
  tb.delete();
  foreach (clr_cal_beats[i])
  if (clr_cal_beats[i].cli >= lo && clr_cal_beats[i].cli <= hi) mine.push_back(i);
  if (mine.size() > 10) tb.push_back(mine[9]);
  if (mine.size() > 20) tb.push_back(mine[mine.size()/2]);
  foreach (tb[j])
  $display(
      "%s:   target beat %0d: client %0d, taken in cycle %0d",
      NAME,
      tb[j],
      clr_cal_beats[tb[j]].cli,
      clr_cal_beats[tb[j]].t
  );
endfunction

// client regions of the running pass become dropped regions, allocations up
// to cycle last_t (absolute) included
function automatic void clr_drop_regions(int lo, int hi, longint last_t);
  for (int c = lo; c <= hi; c++) begin
    old_rgn_t o;
    if (c == 0) begin
      o.lo = DSC_LO;
      o.hi = DSC_HI - 1;
    end else begin
      if (cl_hi[c] < cl_lo[c]) continue;
      o.lo = cl_lo[c];
      o.hi = cl_hi[c];
    end
    o.last_t = last_t;
    old_rgn.push_back(o);
  end
endfunction

// a pass_start in cycle t (absolute) that restarts the groups of the layer
// (same regions), without a kernel pass: group g's old region is legal up to
// its start cycle t + g + 1, its new region from then on
task automatic clr_restart_groups(longint t);
  clr_wait_to(t);
  pass_start = 1'b1;
  last_start_cyc = t;
  after_flush = 1'b0;
  for (int g = 0; g < CLR_NGRP; g++) begin
    old_rgn_t o;
    grp_new_at[g] = t + g + 1;
    o.lo = cl_lo[2+g];
    o.hi = cl_hi[2+g];
    if (o.hi < o.lo) begin
      o.lo = CLR_INBASE + g * CLR_STRIDE;
      o.hi = o.lo + CLR_STRIDE - BB;
    end
    o.last_t = t + g + 1;
    old_rgn.push_back(o);
  end
  @(negedge clk);
  pass_start = 1'b0;
endtask

// a kp_start in cycle t (absolute) with the kernel region at koff: the
// kernel stream starts (and the old region is dropped) in cycle t + 1
task automatic clr_kstart(longint t, longint koff);
  clr_wait_to(t);
  if (cl_hi[1] >= cl_lo[1]) begin
    old_rgn_t o;
    o.lo = cl_lo[1];
    o.hi = cl_hi[1];
    o.last_t = t + 1;
    old_rgn.push_back(o);
  end
  kp_koff = koff[31:0];
  kp_kbytes = CLR_KBYTES[31:0];
  k_preset = 1'b0;
  kp_start = 1'b1;
  after_flush = 1'b0;
  last_start_cyc = t;
  @(negedge clk);
  kp_start = 1'b0;
endtask

// a pass_start with its kernel pass in cycle t (absolute): the layer again
// from its start
task automatic clr_restart_pass(longint t);
  clr_wait_to(t - 1);
  set_pass(1, CLR_KOFF2, CLR_KBYTES, 1'b0, 0);
  last_start_cyc = t;
  @(negedge clk);
  pass_start  = 1'b1;
  kp_start    = 1'b1;
  after_flush = 1'b0;
  @(negedge clk);
  pass_start = 1'b0;
  kp_start   = 1'b0;
endtask

// a one-cycle pulse in cycle t (absolute): 0 flush, 1 in_grp_done[g], 2 kd_stop
// The cleared client's regions become dropped regions for the ARs first
// presented up to cycle t (allocated before the clear).
task automatic clr_pulse(int kind, int g, longint t);
  clr_wait_to(t);
  case (kind)
    0: clr_drop_regions(0, NCL - 1, t);
    1: clr_drop_regions(2 + g, 2 + g, t);
    default: clr_drop_regions(1, 1, t);
  endcase
  case (kind)
    0: flush = 1'b1;
    1: in_grp_done[g] = 1'b1;
    default: kd_stop = 1'b1;
  endcase
  // in_grp_done and kd_stop are driven again by the client models at the
  // rising edge that samples them, so the pulse lasts one cycle
  @(negedge clk);
  flush = 1'b0;
endtask
