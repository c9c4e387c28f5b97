// ----------------------------------------------------------------------------
// seq_env.svh: common harness of the lsn_seq unit tests.
//
// Included once in module tb_seq (tb_seq.sv). Holds the DUT and behavioural models of
// its neighbours, written from the seq, descriptor and interfaces pages:
//  * descriptor responder (rdma client side): random dsc_req_ready, random
//    latency and dsc_valid gaps, SLVERR (dsc_err) per descriptor, and on
//    flush either drops the rest of a fetch or keeps delivering it;
//  * datapath: kl/idp/pre/wd pass-done levels cleared by pass_start and
//    raised after random delays; units_idle low while a pass, a fetch, a
//    write-back or a post-flush drain is in progress; trk_resident = bit 0
//    of the layer tag (the vector files are generated that way);
//  * wdma: random wb_ready, wb_done after a random delay, wd_idle, layer
//    totals that change at every layer_start;
//  * kernel-pass commands (kp_*; sequencer page, Kernel passes): checked at
//    every kp_start against the vectors (region, Np'-1, half, last; for a
//    WCOMP layer the region from kl_kend, the end of the previous part), the
//    count per layer and, without prefetch, kp_start with every pass_start;
//    kl_kend is driven by the kernel-loader model of tb_seq_kpass (else 0);
//  * expectation data from tests/cases/seq/seq_*_<cfg>.txt, produced by
//    tests/cases/seq/gen_seq_vectors.py from dv/model/desc_ref.py;
//  * a scoreboard: layer_cfg at layer_start and pass_cfg at every pass_start
//    against the vectors, every write-back and every layer end (last_*,
//    irq_*) against the queue of expected ends that the test fills.
// Cycle n is the value sampled at the n-th rising edge; stimulus is driven
// with nonblocking assignments after an edge. lsn_seq_chk is bound.
// ----------------------------------------------------------------------------
`include "lsn_defs.vh"

localparam int DW = LSN_AXI_DW;
localparam int BEATS = 1024 / DW;
localparam string CFGN = (LSN_CFG_ID == 0) ? "fc" : "dm";

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

// ------------------------------------------------------------ DUT signals
logic job_push = 1'b0;
logic [39:0] job_head = '0;
wire job_full;
wire [2:0] job_count;
logic sw_abort = 1'b0;
logic qch_hold = 1'b0;
logic [31:0] drain_limit = 32'h0001_0000;
wire seq_busy, seq_drain_tmo;
wire seq_chain_active;  // interfaces page; checked by tb_seq_chain_active
wire irq_layer_ev, irq_chain_ev, irq_abort_ev, irq_error_ev, last_ev;
wire [31:0] last_status, last_out_bytes, last_out_crc, last_kernel_crc;
wire [39:0] last_desc;
wire dsc_req_valid, dsc_ready;
logic dsc_req_ready = 1'b0;
wire [39:0] dsc_req_addr;
logic dsc_valid = 1'b0;
logic [DW-1:0] dsc_data = '0;
logic dsc_last = 1'b0, dsc_err = 1'b0;
wire [LC_W-1:0] layer_cfg;
wire [PC_W-1:0] pass_cfg;
wire layer_start, pass_start, layer_active, flush;
logic kl_pass_done = 1'b0, idp_pass_done = 1'b0, pre_pass_done = 1'b0, wd_pass_done = 1'b0;
logic trk_resident = 1'b0;
wire units_idle;
wire wb_valid;
logic wb_ready = 1'b0;
wire [39:0] wb_addr;
wire [127:0] wb_data;
logic wb_done = 1'b0;
wire wd_idle;
logic [31:0] wd_out_bytes = '0, wd_out_crc = '0, kl_kernel_crc = '0;
// kernel passes (sequencer page, Kernel passes and next-pass prefetch)
wire kp_start;
wire [31:0] kp_koff, kp_kbytes;
wire [7:0] kp_np_m1;
wire kp_half, kp_last;
logic [31:0] kl_kend = '0;
logic fault_abort = 1'b0;
logic layer_err_ev = 1'b0;
logic [7:0] layer_err_code = '0;
wire desc_err_ev, desc_par_ev;
wire [39:0] desc_err_addr, desc_par_addr;
logic inj_par = 1'b0;
wire inj_par_done;
// descriptor slot RAM test port (tb_seq_mbist); idle otherwise
logic mbist_en = 1'b0;
logic [7:0] mbist_id = '0;
logic [15:0] mbist_addr = '0;
logic mbist_we = 1'b0;
logic [143:0] mbist_wdata = '0;
wire [143:0] mbist_rdata;

lsn_seq #(
    .LCW(LC_W),
    .PCW(PC_W)
) dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_push        (job_push),
    .job_head        (job_head),
    .job_full        (job_full),
    .job_count       (job_count),
    .sw_abort        (sw_abort),
    .qch_hold        (qch_hold),
    .drain_limit     (drain_limit),
    .seq_busy        (seq_busy),
    .seq_chain_active(seq_chain_active),
    .seq_drain_tmo   (seq_drain_tmo),
    .irq_layer_ev    (irq_layer_ev),
    .irq_chain_ev    (irq_chain_ev),
    .irq_abort_ev    (irq_abort_ev),
    .irq_error_ev    (irq_error_ev),
    .last_ev         (last_ev),
    .last_status     (last_status),
    .last_desc       (last_desc),
    .last_out_bytes  (last_out_bytes),
    .last_out_crc    (last_out_crc),
    .last_kernel_crc (last_kernel_crc),
    .dsc_req_valid   (dsc_req_valid),
    .dsc_req_ready   (dsc_req_ready),
    .dsc_req_addr    (dsc_req_addr),
    .dsc_valid       (dsc_valid),
    .dsc_ready       (dsc_ready),
    .dsc_data        (dsc_data),
    .dsc_last        (dsc_last),
    .dsc_err         (dsc_err),
    .layer_cfg       (layer_cfg),
    .pass_cfg        (pass_cfg),
    .layer_start     (layer_start),
    .pass_start      (pass_start),
    .layer_active    (layer_active),
    .flush           (flush),
    .kl_pass_done    (kl_pass_done),
    .kp_start        (kp_start),
    .kp_koff         (kp_koff),
    .kp_kbytes       (kp_kbytes),
    .kp_np_m1        (kp_np_m1),
    .kp_half         (kp_half),
    .kp_last         (kp_last),
    .kl_kend         (kl_kend),
    .idp_pass_done   (idp_pass_done),
    .pre_pass_done   (pre_pass_done),
    .wd_pass_done    (wd_pass_done),
    .trk_resident    (trk_resident),
    .units_idle      (units_idle),
    .wb_valid        (wb_valid),
    .wb_ready        (wb_ready),
    .wb_addr         (wb_addr),
    .wb_data         (wb_data),
    .wb_done         (wb_done),
    .wd_idle         (wd_idle),
    .wd_out_bytes    (wd_out_bytes),
    .wd_out_crc      (wd_out_crc),
    .kl_kernel_crc   (kl_kernel_crc),
    .fault_abort     (fault_abort),
    .layer_err_ev    (layer_err_ev),
    .layer_err_code  (layer_err_code),
    .desc_err_ev     (desc_err_ev),
    .desc_err_addr   (desc_err_addr),
    .desc_par_ev     (desc_par_ev),
    .desc_par_addr   (desc_par_addr),
    .inj_par         (inj_par),
    .inj_par_done    (inj_par_done),
    .scan_en         (1'b0),
    .mbist_en        (mbist_en),
    .mbist_id        (mbist_id),
    .mbist_addr      (mbist_addr),
    .mbist_we        (mbist_we),
    .mbist_wdata     (mbist_wdata),
    .mbist_rdata     (mbist_rdata)
);

int errors = 0;
longint cyc = 0;
longint max_cycles = 3000000;  // the test hangs: fail, never pass
always @(posedge clk) begin
  cyc <= cyc + 1;
  if (cyc == max_cycles) begin
    $display("TEST FAILED %s: no end after %0d cycles (a wait never completed)", NAME, cyc);
    $finish;
  end
end

task automatic fail(input string msg);
  errors++;
  if (errors <= 30) $display("%s: cycle %0d: ERROR %s", NAME, cyc, msg);
endtask

// ------------------------------------------------------------ vectors
typedef struct {
  logic [39:0] addr;
  bit ferr;
  logic [7:0] st;
  int rule;
  int npass;
  logic [15:0] tag;
  logic [31:0] ctrl;
  logic [1023:0] img;
  logic [LC_W-1:0] lc;
  int pc_base;
  int kp_base;
} dinfo_t;
// expected kernel-pass command (K line of the vectors)
typedef struct {
  bit wcomp;
  bit pf;
  logic [7:0] np_m1;
  bit half;
  bit last;
  logic [31:0] koff;
  logic [31:0] kbytes;
} kpinfo_t;
dinfo_t dv[$];
int chain_first[$];
int chain_len[$];
logic [PC_W-1:0] pcq[$];
kpinfo_t kpq[$];
int by_addr[logic [39:0]];
int by_tag[logic [15:0]];
logic [1023:0] extra_img[logic [39:0]];  // images added by a test
bit extra_ferr[logic [39:0]];

task automatic load_vectors(input string kind);
  int fd, n;
  string fn, tok;
  fn = $sformatf("tests/cases/seq/seq_%s_%s.txt", kind, CFGN);
  fd = $fopen(fn, "r");
  if (fd == 0) begin
    $display("TEST FAILED %s: cannot open %s", NAME, fn);
    $finish;
  end
  while ($fscanf(
      fd, "%s", tok
  ) == 1) begin
    if (tok == "C") begin
      n = 0;
      void'($fscanf(fd, "%d", n));
      chain_first.push_back(dv.size());
      chain_len.push_back(n);
    end else if (tok == "D") begin
      dinfo_t d;
      logic [31:0] w;
      int fe;
      void'($fscanf(fd, "%h %d %h %d %d %h %h", d.addr, fe, d.st, d.rule, d.npass, d.tag, d.ctrl));
      d.ferr = (fe != 0);
      for (int i = 0; i < 32; i++) begin
        void'($fscanf(fd, "%h", w));
        d.img[32*i+:32] = w;
      end
      d.lc = '0;
      d.pc_base = pcq.size();
      d.kp_base = kpq.size();
      by_addr[d.addr] = dv.size();
      by_tag[d.tag] = dv.size();
      dv.push_back(d);
    end else if (tok == "L") begin
      logic [LC_W-1:0] lc;
      void'($fscanf(fd, "%h", lc));
      dv[dv.size()-1].lc = lc;
    end else if (tok == "P") begin
      logic [PC_W-1:0] pc;
      void'($fscanf(fd, "%h", pc));
      pcq.push_back(pc);
    end else if (tok == "K") begin
      kpinfo_t k;
      int wc, pf, hf, ls;
      void'($fscanf(fd, "%d %d %h %d %d %h %h", wc, pf, k.np_m1, hf, ls, k.koff, k.kbytes));
      k.wcomp = (wc != 0);
      k.pf = (pf != 0);
      k.half = (hf != 0);
      k.last = (ls != 0);
      kpq.push_back(k);
    end else begin
      $display("TEST FAILED %s: unparsed token '%s' in %s", NAME, tok, fn);
      $finish;
    end
  end
  $fclose(fd);
  $display("%s: %0d chains, %0d descriptors, %0d passes from %s", NAME, chain_first.size(),
           dv.size(), pcq.size(), fn);
endtask

// ------------------------------------------------------------ knobs
int req_ready_pct = 60;  // dsc_req_ready probability
int lat_max = 30;  // fetch latency
int lat_min = 1;
int gap_pct = 25;  // dsc_valid gap probability per beat
int done_max = 40;  // pass-done delays
int wb_ready_pct = 50;
int wb_done_max = 20;
int drain_delay_max = 80;  // units busy after flush
bit units_hang = 1'b0;  // units never idle after the next flush
bit wd_idle_force_low = 1'b0;
bit ferr_all_beats = 1'b0;

// ------------------------------------------------------------ descriptor responder
typedef struct {
  logic [39:0] addr;
  longint t_req;
} freq_t;
freq_t fq[$];
longint dsc_fetches = 0;
logic [39:0] fetch_addrs[$];  // every accepted request, in order
int fetch_busy = 0;  // accepted fetches not yet fully delivered (or dropped)
logic [39:0] cur_fetch_addr;
logic dsc_beat0 = 1'b0;  // driven with each beat: first beat of a fetch
logic [39:0] dsc_beat_addr = '0;  // driven with each beat: its descriptor

always @(posedge clk) begin
  if (!rst_n) dsc_req_ready <= 1'b0;
  else dsc_req_ready <= ($urandom_range(0, 99) < req_ready_pct);
end

always @(posedge clk) begin
  if (rst_n && dsc_req_valid && dsc_req_ready) begin
    freq_t r;
    r.addr  = dsc_req_addr;
    r.t_req = cyc;
    fq.push_back(r);
    fetch_addrs.push_back(dsc_req_addr);
    dsc_fetches++;
  end
end

function automatic logic [1023:0] image_of(input logic [39:0] a, output bit fe);
  if (extra_img.exists(a)) begin
    fe = extra_ferr.exists(a) ? extra_ferr[a] : 1'b0;
    return extra_img[a];
  end
  if (by_addr.exists(a)) begin
    fe = dv[by_addr[a]].ferr;
    return dv[by_addr[a]].img;
  end
  fe = 1'b0;
  return '0;
endfunction

bit flush_seen = 1'b0;  // a flush since the current fetch started
bit drop_rest = 1'b0;
initial begin
  forever begin
    freq_t r;
    logic [1023:0] img;
    bit fe;
    int err_beat;
    @(posedge clk);
    if (!rst_n) begin
      fq.delete();
      fetch_busy = 0;
      dsc_valid <= 1'b0;
      continue;
    end
    fetch_busy = fq.size();
    if (fq.size() == 0) continue;
    r = fq.pop_front();
    fetch_busy = fq.size() + 1;
    img = image_of(r.addr, fe);
    cur_fetch_addr = r.addr;
    err_beat = $urandom_range(0, BEATS - 1);
    flush_seen = 1'b0;
    drop_rest = 1'b0;
    repeat ($urandom_range(lat_min, lat_max)) @(posedge clk);
    for (int b = 0; b < BEATS; b++) begin
      while ($urandom_range(
          0, 99
      ) < gap_pct) begin
        dsc_valid <= 1'b0;
        @(posedge clk);
      end
      if (flush_seen && drop_rest) break;
      dsc_beat0 <= (b == 0);
      dsc_beat_addr <= r.addr;
      dsc_valid <= 1'b1;
      dsc_data <= img[DW*b+:DW];
      dsc_last <= (b == BEATS - 1);
      dsc_err <= fe && (ferr_all_beats || b == err_beat);
      @(posedge clk);
      while (!dsc_ready) @(posedge clk);
      if (!rst_n) break;
    end
    dsc_valid <= 1'b0;
    dsc_last  <= 1'b0;
    dsc_err   <= 1'b0;
  end
end
always @(posedge clk) begin
  if (flush) begin
    flush_seen <= 1'b1;
    drop_rest  <= $urandom_range(0, 1);
  end
end

// ------------------------------------------------------------ datapath model
int dp_pass_busy = 0;  // a pass is running in the units
int drain_left = 0;  // cycles the units stay busy after a flush
int done_delay[4];
longint pass_start_cyc = -1;
bit done_hold = 1'b0;  // the test holds the done levels low
always @(posedge clk) begin
  if (!rst_n) begin
    kl_pass_done <= 1'b0;
    idp_pass_done <= 1'b0;
    pre_pass_done <= 1'b0;
    wd_pass_done <= 1'b0;
    dp_pass_busy <= 0;
    drain_left <= 0;
  end else begin
    if (pass_start) begin
      kl_pass_done  <= 1'b0;
      idp_pass_done <= 1'b0;
      pre_pass_done <= 1'b0;
      wd_pass_done  <= 1'b0;
      for (int i = 0; i < 4; i++) done_delay[i] = $urandom_range(1, done_max);
      done_delay[3] = done_delay[3] + done_delay[2];  // wd after pre
      dp_pass_busy   <= 1;
      pass_start_cyc <= cyc;
    end else if (flush) begin
      dp_pass_busy <= 0;
      kl_pass_done <= 1'b0;
      idp_pass_done <= 1'b0;
      pre_pass_done <= 1'b0;
      wd_pass_done <= 1'b0;
      drain_left <= units_hang ? 32'h7FFF_FFFF : $urandom_range(0, drain_delay_max);
    end else begin
      if (drain_left > 0 && !units_hang)
        drain_left <= (drain_left > 100000) ? 20 : drain_left - 1;  // released from a hang
      if (dp_pass_busy != 0) begin
        for (int i = 0; i < 4; i++) if (done_delay[i] > 0) done_delay[i]--;
        if (done_delay[0] == 0 && !done_hold) kl_pass_done <= 1'b1;
        if (done_delay[1] == 0 && !done_hold) idp_pass_done <= 1'b1;
        if (done_delay[2] == 0 && !done_hold) pre_pass_done <= 1'b1;
        if (done_delay[3] == 0 && !done_hold) wd_pass_done <= 1'b1;
        if (kl_pass_done && idp_pass_done && pre_pass_done && wd_pass_done) dp_pass_busy <= 0;
      end
    end
  end
end
// trk_resident from the tag of the layer (vector convention), totals per layer
always @(posedge clk) begin
  if (layer_start) begin
    trk_resident <= layer_cfg[LC_TAG];
    wd_out_bytes <= $urandom;
    wd_out_crc <= $urandom;
    kl_kernel_crc <= $urandom;
  end
end

// ------------------------------------------------------------ wdma model
int wb_pending = 0;
int wb_done_cnt = 0;
typedef struct {
  logic [39:0] addr;
  logic [127:0] data;
  longint t;
} wb_t;
wb_t wbs[$];  // write-backs seen
always @(posedge clk) begin
  if (!rst_n) begin
    wb_ready <= 1'b0;
    wb_done <= 1'b0;
    wb_pending <= 0;
  end else begin
    wb_ready <= ($urandom_range(0, 99) < wb_ready_pct);
    wb_done  <= 1'b0;
    if (wb_valid && wb_ready) begin
      wb_t w;
      w.addr = wb_addr;
      w.data = wb_data;
      w.t = cyc;
      wbs.push_back(w);
      wb_pending <= $urandom_range(1, wb_done_max);
    end else if (wb_pending > 0) begin
      if (wb_pending == 1) begin
        wb_done <= 1'b1;
        wb_done_cnt++;
      end
      wb_pending <= wb_pending - 1;
    end
  end
end
assign wd_idle = (wb_pending == 0) && !wd_idle_force_low;
assign units_idle = (dp_pass_busy == 0) && (drain_left == 0) && (fetch_busy == 0) &&
    (fq.size() == 0) && (wb_pending == 0) && !dsc_valid;

// ------------------------------------------------------------ scoreboard
// Expected end of a layer (or of a chain before a layer was loaded).
typedef struct {
  logic [39:0] addr;
  bit chk_addr;
  logic [7:0] code;
  bit chk_tag;
  logic [15:0] tag;
  bit chk_tot;  // totals: the layer's values (OK, layer error, abort after start)
  bit zero_tot;  // totals zero (DESC_ERR, abort before layer_start)
  bit wb;  // a write-back with this status is expected
  bit irq_on_done;
  bit last;
} end_t;
end_t exp_end[$];
int n_ends = 0, n_layers_started = 0, n_passes_checked = 0;
int cur_idx = -1;  // vector index of the running layer (by tag at layer_start)
int cur_pass = 0;

always @(posedge clk) begin
  if (rst_n && layer_start) begin
    logic [15:0] t;
    t = layer_cfg[LC_TAG+:16];
    n_layers_started++;
    if (!by_tag.exists(t)) begin
      fail($sformatf("layer_start with unknown tag 0x%04h", t));
      cur_idx = -1;
    end else begin
      cur_idx = by_tag[t];
      if (dv[cur_idx].st != LSN_ST_OK)
        fail($sformatf("layer_start of a bad descriptor 0x%010h", dv[cur_idx].addr));
      else if (layer_cfg !== dv[cur_idx].lc)
        fail(
            $sformatf(
            "layer_cfg of 0x%010h:\n  got %h\n  exp %h", dv[cur_idx].addr, layer_cfg, dv[cur_idx].lc
            ));
    end
    cur_pass = 0;
  end
  if (rst_n && pass_start) begin
    if (cur_idx < 0) fail("pass_start without a known layer");
    else if (cur_pass >= dv[cur_idx].npass)
      fail($sformatf("pass_start %0d of a %0d-pass layer", cur_pass, dv[cur_idx].npass));
    else begin
      logic [PC_W-1:0] e;
      e = pcq[dv[cur_idx].pc_base+cur_pass];
      if (pass_cfg !== e)
        fail($sformatf(
             "pass_cfg of 0x%010h pass %0d:\n  got %h\n  exp %h",
             dv[cur_idx].addr,
             cur_pass,
             pass_cfg,
             e
             ));
      n_passes_checked++;
    end
    cur_pass++;
  end
end

// Kernel-pass commands: every kp_start against the vectors of the running layer
// (tag of layer_cfg). A WCOMP part k > 0 starts at kl_kend (the loader's end of
// part k-1) and runs to KERNEL_BYTES.
int kp_k = 0;  // kernel passes started in the running layer
int kp_pass = 0;  // passes started in the running layer
int n_kp_checked = 0;
longint kpk_cyc[$];  // cycles of the kernel-pass starts of the running layer
longint kps_cyc[$];  // cycles of the pass starts of the running layer
always @(posedge clk) begin
  if (!rst_n) begin
    kp_k = 0;
    kp_pass = 0;
  end else begin
    if (layer_start) begin
      kp_k = 0;
      kp_pass = 0;
      kpk_cyc.delete();
      kps_cyc.delete();
    end
    if (pass_start) begin
      kps_cyc.push_back(cyc);
      kp_pass++;
    end
    if (kp_start) begin
      logic [15:0] t;
      t = layer_cfg[LC_TAG+:16];
      kpk_cyc.push_back(cyc);
      if (!by_tag.exists(t)) fail($sformatf("kp_start with unknown tag 0x%04h", t));
      else begin
        int idx;
        idx = by_tag[t];
        if (kp_k >= dv[idx].npass)
          fail($sformatf(
               "kp_start %0d of a %0d-pass layer (0x%010h)", kp_k, dv[idx].npass, dv[idx].addr));
        else begin
          kpinfo_t e;
          logic [31:0] eko, ekb, kbv;
          e   = kpq[dv[idx].kp_base+kp_k];
          eko = e.koff;
          ekb = e.kbytes;
          if (e.wcomp) begin
            kbv = layer_cfg[LC_KBYTES+:32];
            eko = (kp_k == 0) ? 32'h0 : kl_kend;
            ekb = (kbv > eko) ? kbv - eko : 32'h0;
          end
          if (kp_koff !== eko || kp_kbytes !== ekb || kp_np_m1 !== e.np_m1 ||
              kp_half !== e.half || kp_last !== e.last)
            fail($sformatf(
                 "kernel pass %0d of 0x%010h: koff %h kbytes %h np-1 %0d half %b last %b, expected %h %h %0d %b %b",
                 kp_k,
                 dv[idx].addr,
                 kp_koff,
                 kp_kbytes,
                 kp_np_m1,
                 kp_half,
                 kp_last,
                 eko,
                 ekb,
                 e.np_m1,
                 e.half,
                 e.last
                 ));
          // kernel pass 0 with pass 0; without prefetch every kernel pass with its pass;
          // with prefetch kernel pass k with pass k or while pass k-1 runs
          if (kp_k == 0 || !e.pf) begin
            if (!pass_start || kp_pass != kp_k + 1)
              fail($sformatf(
                   "kernel pass %0d of 0x%010h not in the cycle of pass_start %0d",
                   kp_k,
                   dv[idx].addr,
                   kp_k
                   ));
          end else if (!(pass_start && kp_pass == kp_k + 1) && kp_pass != kp_k)
            fail($sformatf(
                 "kernel pass %0d of 0x%010h during pass %0d", kp_k, dv[idx].addr, kp_pass - 1));
          n_kp_checked++;
        end
      end
      kp_k++;
    end else if (pass_start && rst_n) begin
      // a pass that starts without its kernel pass: prefetched, or an error
      logic [15:0] t;
      t = layer_cfg[LC_TAG+:16];
      if (by_tag.exists(t)) begin
        int idx;
        idx = by_tag[t];
        if (kp_pass - 1 < dv[idx].npass && kp_pass - 1 < kpq.size() - dv[idx].kp_base) begin
          if (!kpq[dv[idx].kp_base+kp_pass-1].pf || kp_pass == 1)
            fail($sformatf(
                 "pass %0d of 0x%010h started without its kernel pass", kp_pass - 1, dv[idx].addr));
          else if (kp_k != kp_pass)
            fail($sformatf(
                 "pass %0d of 0x%010h started, %0d kernel passes started",
                 kp_pass - 1,
                 dv[idx].addr,
                 kp_k
                 ));
        end
      end
    end
  end
end

// every kernel pass of a layer that ended OK was started
always @(posedge clk) begin
  if (rst_n && last_ev && last_status[7:0] == LSN_ST_OK && by_tag.exists(last_status[31:16])) begin
    int idx;
    idx = by_tag[last_status[31:16]];
    if (kp_k != dv[idx].npass)
      fail($sformatf(
           "layer 0x%010h ended with %0d kernel passes of %0d", dv[idx].addr, kp_k, dv[idx].npass));
  end
end

// Write-back and end-of-layer checks.
always @(posedge clk) begin
  if (rst_n && wb_valid && wb_ready) begin
    if (exp_end.size() == 0) fail($sformatf("unexpected write-back to 0x%010h", wb_addr));
    else begin
      end_t x;
      logic [31:0] st;
      x  = exp_end[0];
      st = {x.tag, 8'h00, x.code};
      if (!x.wb)
        fail($sformatf("write-back to 0x%010h not expected (status %02h)", wb_addr, x.code));
      else begin
        if (wb_addr !== x.addr + 40'h70)
          fail($sformatf("wb_addr 0x%010h expected 0x%010h", wb_addr, x.addr + 40'h70));
        if (wb_data[31:0] !== st)
          fail($sformatf("write-back STATUS 0x%08h expected 0x%08h", wb_data[31:0], st));
        if (x.zero_tot && wb_data[127:32] !== '0)
          fail($sformatf("write-back totals %h expected zero", wb_data[127:32]));
        if (x.chk_tot && wb_data[127:32] !== {kl_kernel_crc, wd_out_crc, wd_out_bytes})
          fail($sformatf(
               "write-back totals %h expected %h",
               wb_data[127:32],
               {
                 kl_kernel_crc, wd_out_crc, wd_out_bytes
               }
               ));
      end
    end
  end
  if (rst_n && last_ev) begin
    n_ends++;
    if (exp_end.size() == 0) fail($sformatf("unexpected layer end, status 0x%08h", last_status));
    else begin
      end_t x;
      bit wbk, e_layer, e_chain, e_err, e_abort;
      x = exp_end.pop_front();
      if (last_status[7:0] !== x.code)
        fail($sformatf(
             "last_status code %02h expected %02h (desc 0x%010h)", last_status[7:0], x.code, x.addr
             ));
      if (x.chk_tag && last_status !== {x.tag, 8'h00, x.code})
        fail($sformatf("last_status 0x%08h expected 0x%08h", last_status, {x.tag, 8'h00, x.code}));
      if (x.chk_addr && last_desc !== x.addr)
        fail($sformatf("last_desc 0x%010h expected 0x%010h", last_desc, x.addr));
      if (x.zero_tot && {last_kernel_crc, last_out_crc, last_out_bytes} !== '0)
        fail("last_* totals not zero");
      if (x.chk_tot &&
          {last_kernel_crc, last_out_crc, last_out_bytes} !== {kl_kernel_crc, wd_out_crc, wd_out_bytes})
        fail($sformatf(
             "last_* totals %h expected %h",
             {
               last_kernel_crc, last_out_crc, last_out_bytes
             },
             {
               kl_kernel_crc, wd_out_crc, wd_out_bytes
             }
             ));
      wbk = (x.code == LSN_ST_OK) || (x.code >= LSN_ST_FORMAT_ERR && x.code <= LSN_ST_OUT_BOUND) ||
          (x.code == LSN_ST_DESC_ERR && x.wb);
      e_layer = wbk && x.irq_on_done;
      e_chain = (x.code != LSN_ST_OK) || x.last;
      e_err = (x.code != LSN_ST_OK);
      e_abort = (x.code == LSN_ST_ABORTED) || (x.code == LSN_ST_FAULT) ||
          (x.code == LSN_ST_DRAIN_TMO);
      if (irq_layer_ev !== e_layer || irq_chain_ev !== e_chain || irq_error_ev !== e_err ||
          irq_abort_ev !== e_abort)
        fail($sformatf(
             "status %02h: irq layer/chain/error/abort = %b%b%b%b expected %b%b%b%b",
             x.code,
             irq_layer_ev,
             irq_chain_ev,
             irq_error_ev,
             irq_abort_ev,
             e_layer,
             e_chain,
             e_err,
             e_abort
             ));
    end
  end
  if (rst_n && (irq_layer_ev || irq_chain_ev || irq_error_ev || irq_abort_ev) && !last_ev)
    fail("interrupt event without last_ev");
end

// ------------------------------------------------------------ flush and drain monitor
// DRAIN ends in the first cycle d >= 32 after the flush with units_idle high;
// for an abort end (no write-back) DONE follows and last_ev is one cycle later.
longint flush_cyc = -1;
longint drain_end = -1;
int n_flush = 0;
bit chk_drain_timing = 1'b1;
always @(posedge clk) begin
  if (!rst_n) begin
    flush_cyc <= -1;
    drain_end <= -1;
  end else begin
    if (flush) begin
      flush_cyc <= cyc;
      drain_end <= -1;
      n_flush++;
    end else if (flush_cyc >= 0 && drain_end < 0 && cyc - flush_cyc >= 32 && units_idle)
      drain_end <= cyc;
  end
end
always @(posedge clk) begin
  if (rst_n && last_ev && chk_drain_timing && (last_status[7:0] == LSN_ST_ABORTED ||
      last_status[7:0] == LSN_ST_FAULT)) begin
    if (drain_end < 0 || cyc != drain_end + 2)
      fail($sformatf(
           "abort end: last_ev in %0d, flush in %0d, drain could end in %0d",
           cyc,
           flush_cyc,
           drain_end
           ));
  end
end
// desc_err_ev: the address and the failing rule (white-box: u_valid.rule)
int n_desc_err = 0;
always @(posedge clk) begin
  if (rst_n && desc_err_ev) begin
    n_desc_err++;
    if (!by_addr.exists(desc_err_addr))
      fail($sformatf("desc_err_ev at unknown 0x%010h", desc_err_addr));
    else if (dv[by_addr[desc_err_addr]].st != LSN_ST_DESC_ERR && !extra_ferr.exists(desc_err_addr))
      fail($sformatf("desc_err_ev for the valid descriptor 0x%010h", desc_err_addr));
    else if (!extra_ferr.exists(
            desc_err_addr
        ) && dut.u_valid.rule != dv[by_addr[desc_err_addr]].rule)
      fail($sformatf(
           "0x%010h: failing rule %0d, desc_ref.py gives %0d",
           desc_err_addr,
           dut.u_valid.rule,
           dv[by_addr[desc_err_addr]].rule
           ));
  end
end

// ------------------------------------------------------------ helpers
function automatic end_t end_of(input int idx);
  end_t x;
  x.addr = dv[idx].addr;
  x.chk_addr = 1'b1;
  x.code = dv[idx].st;
  x.chk_tag = 1'b1;
  x.tag = dv[idx].tag;
  x.chk_tot = (dv[idx].st == LSN_ST_OK);
  x.zero_tot = (dv[idx].st == LSN_ST_DESC_ERR);
  x.wb = !dv[idx].ferr;
  x.irq_on_done = dv[idx].ctrl[LSN_DC_IRQ];
  x.last = dv[idx].ctrl[LSN_DC_LAST];
  if (dv[idx].ferr) x.chk_tag = 1'b0;  // the tag of a failed read is not defined
  return x;
endfunction

// Expected ends of chain ci: its layers up to the first that fails.
task automatic expect_chain(input int ci);
  for (int k = 0; k < chain_len[ci]; k++) begin
    int idx;
    idx = chain_first[ci] + k;
    exp_end.push_back(end_of(idx));
    if (dv[idx].st != LSN_ST_OK) break;
  end
endtask

task automatic push_job(input logic [39:0] head, input bit dirty_low = 1'b1);
  job_push <= 1'b1;
  job_head <= dirty_low ? (head | 40'($urandom_range(0, 127))) : head;
  @(posedge clk);
  job_push <= 1'b0;
  job_head <= {$urandom, $urandom};
  // doorbells come through lsn_regs: at least four cycles apart
  repeat (3) @(posedge clk);
endtask

task automatic wait_idle(input longint max_cycles, input string what);
  longint t0;
  t0 = cyc;
  while ((exp_end.size() != 0 || seq_busy || !units_idle) && cyc - t0 < max_cycles) @(posedge clk);
  if (exp_end.size() != 0 || seq_busy)
    fail($sformatf(
         "%s: not finished after %0d cycles (%0d ends outstanding, busy %b)",
         what,
         max_cycles,
         exp_end.size(),
         seq_busy
         ));
  exp_end.delete();
endtask

task automatic do_reset();
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  #0.3 rst_n = 1'b1;
  @(posedge clk);
endtask

task automatic pulse_abort(input bit fault);
  if (fault) fault_abort <= 1'b1;
  else sw_abort <= 1'b1;
  @(posedge clk);
  fault_abort <= 1'b0;
  sw_abort <= 1'b0;
endtask

task automatic finish_test();
  repeat (10) @(posedge clk);
  $display("%s: %0d layers started, %0d passes checked, %0d ends, %0d fetches, %0d write-backs",
           NAME, n_layers_started, n_passes_checked, n_ends, dsc_fetches, wbs.size());
  if (errors == 0) $display("TEST PASSED %s", NAME);
  else $display("TEST FAILED %s: %0d errors", NAME, errors);
  $finish;
endtask
