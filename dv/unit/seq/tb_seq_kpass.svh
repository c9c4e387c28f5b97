// ----------------------------------------------------------------------------
// tb_seq_kpass: kernel passes and next-pass prefetch (sequencer page, Kernel
// passes and next-pass prefetch; kernel memory page, lsn_kmem_loader, done
// levels).
//
// A kernel-loader model drives kl_pass_done and kl_kend as the kernel memory
// page defines them: a kp_start in the cycle of a pass_start loads the
// running pass's kernel (its done level cleared), a kp_start alone loads the
// next pass's (the running pass's level unchanged), a pass_start without
// kp_start makes the prefetched kernel the running one (its done level, or
// the load in progress), and a load ends after a random 1..KM_MAX cycles
// with the flag of its pass and a new kl_kend (for a WCOMP layer a random
// part end up to KERNEL_BYTES). The other done levels come from the shared
// model. Chains of seq_good2 (VERSION 0x01 and 0x02 layers: INT8, WCOMP), with short and long kernel loads, so that the prefetch
// starts mid-pass or, when the kernel is the last level of the pass, with
// the next pass_start. Checked, besides the shared scoreboard (pass_cfg with
// PC_KHALF = p & 1 with prefetch, every kp_start against desc_ref.py, the
// WCOMP region from kl_kend): no kp_start while a kernel pass loads; with
// prefetch the next kernel pass starts at most KP_LATE cycles after it may
// (the running kernel loaded and counted, the previous command set up) and
// it writes the half the running pass does not read (unless the pass ended
// first, its four done levels high); a pass that starts
// without a kernel pass had its kernel prefetched; mid-pass prefetches
// happen. Then aborts (software and fault) while a prefetch loads, each
// followed at once by the next queued chain, which must start again from
// kernel pass 0.
//
// Test body of tb_seq (tb_seq.sv, +test=kpass), included after seq_env.svh;
// test_kpass() holds the statements of the test.
// ----------------------------------------------------------------------------

localparam int KP_SETUP = 12;  // cycles from one kp_start to the next command's set-up
localparam int KP_LATE = LSN_BND_DONE_LAT + 4;  // slack after the prefetch may start

int km_max = 40;  // kernel load cycles, at most
int km_min = 1;  // and at least
logic km_cur = 1'b0;  // kernel of the running pass in the banks
logic km_nxt = 1'b0;  // kernel of the next pass in the banks
int km_left = 0;  // cycles until the load in progress ends (0: none)
bit km_tgt = 1'b0;  // load in progress: 0 the running pass's, 1 the next pass's
logic [31:0] km_kend_end = '0;  // kl_kend at the end of the load in progress
int n_pf_mid = 0;  // kernel passes started while the previous pass ran
int n_pf_at = 0;  // prefetch layers: kernel passes started with their pass_start
int n_pf_none = 0;  // passes started with their kernel already loaded
longint km_ps = -1;  // cycle of the last pass_start
longint km_ok = -1;  // first cycle the prefetch of the next kernel pass may start
bit km_pf = 1'b0;  // the running layer prefetches
bit km_last = 1'b1;  // the running pass is the layer's last
bit km_ended = 1'b0;  // the running pass's four done levels were high after the blank
longint km_kpt = -1;  // cycle of the last kp_start

// WCOMP part end: a random 16-byte multiple above the previous end, below
// KERNEL_BYTES, leaving room for the remaining parts
function automatic logic [31:0] next_kend(input logic [31:0] cur, input logic [31:0] kb,
                                          input int left);
  longint room, step;
  room = (longint'(kb) - longint'(cur)) / 16;
  if (room <= 0) return cur;
  step = room / ((left < 1) ? 1 : left);
  if (step < 1) step = 1;
  return cur + 32'(16 * $urandom_range(1, int'(step)));
endfunction

always @(posedge clk)
  if (test_case == "kpass") begin
    if (!rst_n || flush || layer_start) begin
      km_cur  <= 1'b0;
      km_nxt  <= 1'b0;
      km_left <= 0;
      if (!rst_n || layer_start) kl_kend <= '0;
    end else begin
      logic cur, nxt;
      bit tgt;
      int left;
      cur  = km_cur;
      nxt  = km_nxt;
      tgt  = km_tgt;
      left = km_left;
      if (kp_start) begin
        if (left != 0) fail("kp_start while a kernel pass loads");
        if (pass_start) cur = 1'b0;
        else nxt = 1'b0;
        tgt  = !pass_start;
        left = $urandom_range(km_min, km_max);
        if (layer_cfg[LC_WCOMP])
          km_kend_end <= next_kend(kl_kend, layer_cfg[LC_KBYTES+:32], kp_last ? 1 : 2);
        else km_kend_end <= kp_koff + kp_kbytes;
      end else if (pass_start) begin
        // the prefetched kernel becomes the running pass's: its done flag, or the
        // load in progress, which now counts for the running pass (not loaded yet)
        if (left != 0 && tgt) begin
          tgt = 1'b0;
          cur = 1'b0;
        end else cur = nxt;
        if (left == 0 && nxt) n_pf_none++;
        nxt = 1'b0;
      end
      if (!kp_start && left != 0) begin
        left--;
        if (left == 0) begin
          if (tgt) nxt = 1'b1;
          else cur = 1'b1;
          kl_kend <= km_kend_end;
        end
      end
      km_cur  <= cur;
      km_nxt  <= nxt;
      km_tgt  <= tgt;
      km_left <= left;
    end
  end

// Prefetch timing: in a prefetching layer, pass p not the last, the next
// kernel pass may start once the running kernel is loaded and counted (after
// the blank of pass_start) and the previous command is set up; it must come
// within KP_LATE cycles of that, or with the next pass_start when the pass
// ended first.
always @(posedge clk)
  if (test_case == "kpass" && rst_n) begin
    if (flush || layer_start) begin
      km_ok  <= -1;
      km_pf  <= 1'b0;
      km_ps  <= -1;
      km_kpt <= -1;
    end
    if (pass_start) begin
      logic [15:0] t;
      t = layer_cfg[LC_TAG+:16];
      km_ps    <= cyc;
      km_ok    <= -1;
      km_ended <= 1'b0;
      km_last  <= pass_cfg[PC_LAST];
      if (by_tag.exists(t)) km_pf <= kpq[dv[by_tag[t]].kp_base].pf;
    end
    if (kp_start) begin
      km_kpt <= cyc;
      if (!pass_start) begin
        n_pf_mid++;
        if (kp_half === pass_cfg[PC_KHALF])
          fail($sformatf("prefetch writes half %0d, which the running pass reads", kp_half));
        if (!km_cur) fail("prefetch before the running pass's kernel is loaded");
      end else if (km_pf && cyc != km_ps && kp_k > 1) n_pf_at++;
    end
    if (!pass_start && !kp_start && km_pf && !km_last && km_ps >= 0 && kp_k == kp_pass) begin
      // the running pass's kernel pass is the last started: the next one is due
      longint may;
      if (km_ok < 0 && km_cur && cyc > km_ps + LSN_BND_DONE_LAT) km_ok <= cyc;
      // the pass ends once its four levels are high: no prefetch is due then (the
      // next kernel pass starts with the next pass_start)
      if (cyc > km_ps + LSN_BND_DONE_LAT && km_cur && idp_pass_done && pre_pass_done &&
          wd_pass_done)
        km_ended <= 1'b1;
      may = (km_ok < 0) ? -1 : ((km_ok > km_kpt + KP_SETUP) ? km_ok : km_kpt + KP_SETUP);
      if (may >= 0 && cyc == may + KP_LATE && !km_ended)
        fail($sformatf(
             "no prefetch of kernel pass %0d by cycle %0d (running kernel loaded in %0d)",
             kp_k,
             cyc,
             km_ok
             ));
    end
  end

initial
  if (test_case == "kpass") begin
    force kl_pass_done = km_cur;
  end

task automatic kpass_chains(input string kind);
  int ci;
  load_vectors(kind);
  ci = 0;
  while (ci < chain_first.size()) begin
    int n;
    n = $urandom_range(1, 3);
    lat_max = $urandom_range(1, 40);
    done_max = $urandom_range(1, 60);
    case ($urandom_range(
        0, 2
    ))
      0: km_max = 4;
      1: km_max = done_max;
      default: km_max = 3 * done_max + 20;
    endcase
    for (int k = 0; k < n && ci < chain_first.size(); k++) begin
      expect_chain(ci);
      push_job(dv[chain_first[ci]].addr);
      ci++;
    end
    wait_idle(400000, $sformatf("%s chains up to %0d", kind, ci - 1));
  end
endtask

task automatic test_kpass();
  int n_ab;
  void'($urandom(32'h5E90_0030));
  do_reset();
  // seq_good2 mixes VERSION 0x01 and 0x02 layers (the tags of one file are
  // unique, those of two files need not be)
  kpass_chains("good2");
  $display(
      "%s: %0d kernel passes checked, %0d prefetched mid-pass, %0d with their pass_start, %0d passes with the kernel already loaded",
      NAME, n_kp_checked, n_pf_mid, n_pf_at, n_pf_none);
  if (n_pf_mid == 0) fail("no kernel pass was prefetched while a pass ran");
  if (n_pf_none == 0) fail("no pass started with its kernel prefetched");
  // aborts while a prefetch loads, then the next queued chain at once
  n_ab = 0;
  km_min = 150;
  km_max = 300;
  done_max = 400;
  for (int ci = 0; ci + 1 < chain_first.size() && n_ab < 8; ci++) begin
    int idx;
    bit fault;
    idx = chain_first[ci];
    if (dv[idx].st != LSN_ST_OK || dv[idx].npass < 2 || !kpq[dv[idx].kp_base].pf) continue;
    fault = n_ab[0];
    push_job(dv[idx].addr);
    push_job(dv[chain_first[ci+1]].addr);
    while (!(kp_start && !pass_start)) @(posedge clk);
    repeat ($urandom_range(1, 20)) @(posedge clk);
    if (km_left == 0) fail("the prefetch load ended before the abort");
    exp_end.push_back(abort_end(cur_idx, fault, 1'b1));
    pulse_abort(fault);
    while (exp_end.size() != 0) @(posedge clk);
    km_min   = 1;
    km_max   = 40;
    done_max = 40;
    expect_chain(ci + 1);
    wait_idle(400000, $sformatf("chain after abort %0d", n_ab));
    km_min   = 150;
    km_max   = 300;
    done_max = 400;
    n_ab++;
    ci++;
  end
  if (n_ab < 4) fail($sformatf("only %0d aborts during a prefetch", n_ab));
  finish_test();
endtask
