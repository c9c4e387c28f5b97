// ----------------------------------------------------------------------------
// tb_kmem_loader: stimulus bench of lsn_kmem_loader (the kernel memory page).
//
// Reads +stim (written by dv/unit/kmem/run_kmem.py). Two record sets:
//  * L (layer) and P (a pass with its kernel-blob beats, the idle gaps before
//    each beat, an optional flush at a beat index): layer_start, then per P a
//    pass_start with its kernel pass (kp_start in the same cycle, half 0) and
//    the kd stream (valid held until ready, kd_gen of the kernel pass). Logs
//    every kw and bias write, the last-beat cycle, the kl_pass_done rise and
//    kl_kernel_crc. Bench checks: kd_ready high and stall_kernel equal to
//    !kd_valid while a pass loads, kl_idle low while loading and high when
//    kl_pass_done rises, no write and no kl_pass_done after a flush.
//  * L2 (layer with INT8, WCOMP, KERNEL_BYTES and KERNEL_BASE; the kernel
//    memory page, INT8 and compressed blobs), C (one command cycle: pass_start
//    and/or kp_start with their fields), S .. s (a kernel stream: b items are
//    beats offered in order, each with its gap, generation (current or the
//    previous one: a stale beat), kd_last and data; c items are commands
//    issued between beats; the beats left are dropped at kd_stop or kf_ev, or
//    when a beat is not taken within 300 cycles), WT (idle cycles), WD (wait
//    for kl_idle), FL (flush). Logs, besides the writes (with kw_half and
//    bias_bank), every command, beat taken, kd_stop, kf_ev with kf_addr,
//    change of kl_pass_done and kl_kend, and the CRC at each WD.
//  * Aborts and stream timing: AB <delay> <kind> arms an abort (kind 0 flush,
//    1 layer_start with the layer's own layer_cfg) in the cycle <delay> cycles
//    after the AB record (0: the next cycle); once it has fired the stream
//    offers no more beats (a flush clears the read DMA too and the beat offered
//    is withdrawn; after a layer_start it stays offered until it is taken). WA waits until the
//    armed abort has fired and then 3 cycles. Logs AB (the abort's cycle) and
//    AI (kl_idle in each of the 3 cycles after it). TR 1/0 turns on/off a
//    trace of kd_valid and kd_ready (V records) for the checker. Stream items:
//    n (this stream keeps offering beats after kd_stop: the rest of the region
//    the read DMA had delivered) and w <d> (offer nothing until kl_pass_done
//    is high, then d cycles more).
// Partition bench (+define+LSN_TB_PART): the same records drive lsn_part_kload
// (the kernel-loader partition, partitions page, PRE side), the kernel stream
// through its receiving skid buffer, the writes observed on the per-slice
// kernel-write copies (at most one slice a cycle), the status and events on
// the partition's output flops. Every record the log gives is of the
// loader's frame one cycle later: the commands and aborts (inputs, logged at
// their cycle + 1), the loader's own beat handshakes and trace (logged one
// cycle late), its bias writes (registered here), and the partition's
// outputs (kernel writes, done level, kd_stop, kf_ev, kl_kend, idle: one flop
// after the loader), so that the checker applies the loader's timing rules.
// A flush is the host side's kd_clr in cycle T and the partition's flush in
// T+1, the sender withdrawing its beat from T+1; in the partition bench an
// abort is always that flush. RQ <en> <bank> <gmin> <gmax> turns a random
// stream of bias requests on (groups gmin..gmax, random counts, that bank) or
// off: Q
// records (request) and R records (the 16 biases LEAD = LV + 4 cycles later,
// the PRE page, Bias file); PE records any bias parity event.
// Inputs change after the falling edge; outputs are sampled 1 ns later.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_kmem_loader;

  // verilator lint_off WIDTHEXPAND
  // verilator lint_off UNUSEDPARAM
  `include "lsn_defs.vh"
  // verilator lint_on UNUSEDPARAM
  // verilator lint_on WIDTHEXPAND

  localparam integer DW = LSN_AXI_DW;
`ifdef LSN_TB_PART
  localparam int SH = 1;  // the partition's outputs are one flop after the loader's
`else
  localparam int SH = 0;
`endif
  localparam int GW = $clog2(LSN_C) + 1;
  localparam int LEAD = $clog2(LSN_C) + 4;  // request to biases (PRE page, Bias file)

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       flush = 1'b0;
  logic [           LC_W-1:0] layer_cfg = '0;
  logic [           PC_W-1:0] pass_cfg = '0;
  logic                       layer_start = 1'b0;
  logic                       pass_start = 1'b0;
  logic                       kp_start = 1'b0;
  logic [                7:0] kp_np_m1 = '0;
  logic                       kp_half = 1'b0;
  logic                       kp_last = 1'b0;
  logic                       kd_gen = 1'b0;
  logic                       kd_stop;
  logic                       kw_half;
  logic                       bias_bank;
  logic [               31:0] kl_kend;
  logic                       kf_ev;
  logic [               39:0] kf_addr;
  logic                       kd_valid = 1'b0;
  logic                       kd_ready;
  logic [             DW-1:0] kd_data = '0;
  logic                       kd_last = 1'b0;
  logic                       kw_valid;
  logic [        LSN_C_W-1:0] kw_slice;
  logic [               15:0] kw_be;
  logic [      LSN_KB_AW-1:0] kw_addr;
  logic [              255:0] kw_data;
  logic                       bias_valid;
  logic [                7:0] bias_base;
  logic [                3:0] bias_be;
  logic [              127:0] bias_data;
  logic                       kl_pass_done;
  logic [               31:0] kl_kernel_crc;
  logic                       kl_idle;
  logic                       stall_kernel;

  logic                       kd_clr = 1'b0;
  logic [          LSN_C-1:0] slc_kw_valid;
  logic [  LSN_C*LSN_C_W-1:0] slc_kw_slice;
  logic [       LSN_C*16-1:0] slc_kw_be;
  logic [LSN_C*LSN_KB_AW-1:0] slc_kw_addr;
  logic [          LSN_C-1:0] slc_kwr_half;
  logic [      LSN_C*256-1:0] slc_kw_data;
  logic [          LSN_C-1:0] slc_kl_pass_done;
  logic                       br_valid = 1'b0;
  logic [             GW-1:0] br_grp = '0;
  logic [                4:0] br_cnt = '0;
  logic                       br_bank = 1'b0;
  logic [          16*32-1:0] bias_rd;
  logic                       bias_par_ev;
  logic [      LSN_C_W+5-1:0] bias_par_addr;
  logic                       inj_par_done_bias;
  logic [              143:0] mbist_rdata;
  logic                       kl_progress;

`ifdef LSN_TB_PART
  lsn_part_kload #(
      .LCW(LC_W),
      .PCW(PC_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .layer_start      (layer_start),
      .pass_start       (pass_start),
      .flush            (flush),
      .kp_start         (kp_start),
      .kp_np_m1         (kp_np_m1),
      .kp_half          (kp_half),
      .kp_last          (kp_last),
      .kd_valid         (kd_valid),
      .kd_ready         (kd_ready),
      .kd_data          (kd_data),
      .kd_last          (kd_last),
      .kd_gen           (kd_gen),
      .kd_clr           (kd_clr),
      .kd_stop          (kd_stop),
      .slc_kw_valid     (slc_kw_valid),
      .slc_kw_slice     (slc_kw_slice),
      .slc_kw_be        (slc_kw_be),
      .slc_kw_addr      (slc_kw_addr),
      .slc_kwr_half     (slc_kwr_half),
      .slc_kw_data      (slc_kw_data),
      .slc_kl_pass_done (slc_kl_pass_done),
      .kl_pass_done     (kl_pass_done),
      .kl_kernel_crc    (kl_kernel_crc),
      .kl_kend          (kl_kend),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .br_valid         (br_valid),
      .br_grp           (br_grp),
      .br_cnt           (br_cnt),
      .br_bank          (br_bank),
      .bias_rd          (bias_rd),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .inj_par_bias     (1'b0),
      .inj_par_done_bias(inj_par_done_bias),
      .par_once         (1'b0),
      .scan_en          (1'b0),
      .mbist_en         (1'b0),
      .mbist_id         (8'd0),
      .mbist_addr       (16'd0),
      .mbist_we         (1'b0),
      .mbist_wdata      (144'd0),
      .mbist_rdata      (mbist_rdata),
      .stall_kernel     (stall_kernel),
      .kl_idle_out      (kl_idle),
      .kl_progress      (kl_progress)
  );

  // the slice copy that carries a write (at most one; the bound checker checks it)
  always_comb begin
    kw_valid = 1'b0;
    kw_slice = '0;
    kw_be    = '0;
    kw_addr  = '0;
    kw_half  = 1'b0;
    kw_data  = '0;
    for (int i = 0; i < LSN_C; i++) begin
      if (slc_kw_valid[i]) begin
        kw_valid = 1'b1;
        kw_slice = slc_kw_slice[i*LSN_C_W+:LSN_C_W];
        kw_be    = slc_kw_be[i*16+:16];
        kw_addr  = slc_kw_addr[i*LSN_KB_AW+:LSN_KB_AW];
        kw_half  = slc_kwr_half[i];
        kw_data  = slc_kw_data[i*256+:256];
      end
    end
  end

  // the loader's bias writes (the bias file's write port) and its own beat handshake,
  // one cycle late: the log is of the loader's frame one cycle later
  logic l_hs = 1'b0;
  logic l_gen = 1'b0;
  logic l_valid = 1'b0;
  logic l_ready = 1'b0;
  always @(posedge clk) begin
    bias_valid <= dut.u_kl.bias_valid;
    bias_base  <= dut.u_kl.bias_base;
    bias_be    <= dut.u_kl.bias_be;
    bias_bank  <= dut.u_kl.bias_bank;
    bias_data  <= dut.u_kl.bias_data;
    l_valid    <= dut.u_kl.kd_valid;
    l_ready    <= dut.u_kl.kd_ready;
    l_hs       <= dut.u_kl.kd_valid && dut.u_kl.kd_ready;
    l_gen      <= dut.u_kl.kd_gen;
  end
`else
  lsn_kmem_loader #(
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
      .kp_start     (kp_start),
      .kp_np_m1     (kp_np_m1),
      .kp_half      (kp_half),
      .kp_last      (kp_last),
      .kd_valid     (kd_valid),
      .kd_ready     (kd_ready),
      .kd_data      (kd_data),
      .kd_last      (kd_last),
      .kd_gen       (kd_gen),
      .kd_stop      (kd_stop),
      .kw_valid     (kw_valid),
      .kw_slice     (kw_slice),
      .kw_be        (kw_be),
      .kw_addr      (kw_addr),
      .kw_half      (kw_half),
      .kw_data      (kw_data),
      .bias_valid   (bias_valid),
      .bias_base    (bias_base),
      .bias_be      (bias_be),
      .bias_bank    (bias_bank),
      .bias_data    (bias_data),
      .kl_pass_done (kl_pass_done),
      .kl_kend      (kl_kend),
      .kl_kernel_crc(kl_kernel_crc),
      .kl_idle      (kl_idle),
      .stall_kernel (stall_kernel),
      .kf_ev        (kf_ev),
      .kf_addr      (kf_addr)
  );

  // no bias file without the partition
  assign bias_rd = '0;
  assign bias_par_ev = 1'b0;
  wire l_hs = kd_valid && kd_ready;
  wire l_gen = kd_gen;
  wire l_valid = kd_valid;
  wire l_ready = kd_ready;
`endif

  always #5 clk = ~clk;

  string name, spath, lpath, tok;
  int fs, fl;
  int cyc = 0;
  int errors = 0;
  bit loading = 0;  // a pass is between pass_start and its last beat
  bit quiet = 0;  // after a flush: no write allowed
  int quiet_viol = 0;
  bit hs;  // kd handshake in the sampled cycle
  bit s_done;  // kl_pass_done, kl_idle, kl_kernel_crc of the sampled cycle
  bit s_idle;
  logic [31:0] s_crc;
  bit newfmt = 0;  // an L2 record was read: log the new records
  bit gen = 0;  // generation of the current kernel pass (flips at kp_start)
  bit s_stop;  // kd_stop, kf_ev of the sampled cycle
  bit s_kf;
  logic prev_done = 1'b0;
  bit ab_arm = 0;  // an abort is armed
  int ab_cnt = 0;  // cycles until it fires
  int ab_kind = 0;
  bit ab_fired = 0;  // it fired; the stream stops offering beats
  int ab_after = -1;  // cycles since the abort, for the AI records
  bit ab_clr = 0;  // partition bench: kd_clr was given, the flush follows
  bit kf_seen = 0;  // a kf_ev in this layer
  bit rq_en = 0;  // bias requests on
  int rq_bank = 0;
  int rq_gmin = 0;
  int rq_gmax = 0;
  int rq_due[$];  // cycles the answers are due
  int rq_qcyc[$];  // and the logged cycles of their requests
  bit trace = 0;
  logic [31:0] prev_kend = '0;

  task automatic bench_err(input string msg);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cyc, msg);
    $fdisplay(fl, "ERR cycle %0d %s", cyc, msg);
  endtask

  // sample the cycle whose inputs were just set, then go to the next cycle
  task automatic step();
    bit ab_now;
    ab_now = 1'b0;
    if (ab_arm) begin
      if (ab_cnt == 0) begin
        ab_arm   = 1'b0;
        ab_fired = 1'b1;
        if (SH != 0) begin
          // the host side's clear first; the partition's flush in the next cycle
          kd_clr = 1'b1;
          ab_clr = 1'b1;
        end else begin
          ab_now   = 1'b1;
          ab_after = 0;
          if (ab_kind == 0) begin
            flush = 1'b1;
            gen   = 1'b0;
          end else begin
            layer_start = 1'b1;
          end
          $fdisplay(fl, "AB %0d %0d", cyc, ab_kind);
        end
      end else begin
        ab_cnt--;
      end
    end else if (ab_clr) begin
      ab_clr   = 1'b0;
      ab_now   = 1'b1;
      ab_after = 0;
      flush    = 1'b1;
      gen      = 1'b0;
      $fdisplay(fl, "AB %0d %0d", cyc + SH, 0);
    end
    br_valid = 1'b0;
    if (rq_en && ($urandom % 10) < 7) begin
      br_valid = 1'b1;
      br_grp   = GW'(rq_gmin + $urandom % (rq_gmax + 1 - rq_gmin));
      br_cnt   = 5'(1 + $urandom % 16);
      br_bank  = rq_bank[0];
      $fdisplay(fl, "Q %0d %0d %0d %0d", cyc + SH, br_grp, br_cnt, br_bank);
      rq_due.push_back(cyc + LEAD);
      rq_qcyc.push_back(cyc + SH);
    end
    #1;
    if (rq_due.size() > 0 && rq_due[0] == cyc) begin
      $fdisplay(fl, "R %0d %0128h", rq_qcyc[0], bias_rd);
      void'(rq_due.pop_front());
      void'(rq_qcyc.pop_front());
    end
    if (bias_par_ev) $fdisplay(fl, "PE %0d", cyc);
    if (ab_after > SH && ab_after <= 3 + SH) $fdisplay(fl, "AI %0d %0d", cyc, kl_idle);
    if (ab_after >= 0) ab_after++;
    if (trace) $fdisplay(fl, "V %0d %0d %0d", cyc, l_valid, l_ready);
    hs = kd_valid && kd_ready;
    s_done = kl_pass_done;
    s_idle = kl_idle;
    s_crc = kl_kernel_crc;
    s_stop = kd_stop;
    s_kf = kf_ev;
    if (quiet) begin
      if (kw_valid || bias_valid || kl_pass_done) quiet_viol++;
    end else begin
      if (kw_valid)
        $fdisplay(
            fl, "W %0d %0d %04h %h %064h %0d", cyc, kw_slice, kw_be, kw_addr, kw_data, kw_half
        );
      if (bias_valid)
        $fdisplay(fl, "B %0d %0d %h %032h %0d", cyc, bias_base, bias_be, bias_data, bias_bank);
    end
    if (newfmt) begin
      if (l_hs) $fdisplay(fl, "T %0d %0d", cyc, l_gen == gen);
      if (kd_stop) $fdisplay(fl, "KS %0d", cyc);
      if (kf_ev) begin
        $fdisplay(fl, "KF %0d %010h", cyc, kf_addr);
        kf_seen = 1'b1;
      end
      if (kl_pass_done !== prev_done) $fdisplay(fl, "DL %0d %0d", cyc, kl_pass_done);
      if (kl_kend !== prev_kend) $fdisplay(fl, "KE %0d %h", cyc, kl_kend);
    end
    prev_done = kl_pass_done;
    prev_kend = kl_kend;
    if (loading) begin
      if (!kd_ready) bench_err("kd_ready low while the pass loads (the kernel memory page)");
      if (stall_kernel !== !kd_valid) bench_err("stall_kernel differs from !kd_valid");
      if (kl_idle) bench_err("kl_idle high while the pass loads");
      if (kl_pass_done) bench_err("kl_pass_done high before the last beat");
    end
    @(negedge clk);
    cyc++;
    if (kd_clr) begin
      // the sender is cleared with kd_clr: nothing is offered from the next cycle
      kd_clr   = 1'b0;
      kd_valid = 1'b0;
      kd_last  = 1'b0;
    end
    if (ab_now) begin
      flush = 1'b0;
      layer_start = 1'b0;
      // a flush clears the sender too: nothing is offered from the next cycle; after
      // a layer_start a beat already offered stays offered until it is taken
      if (ab_kind == 0 || SH != 0) begin
        kd_valid = 1'b0;
        kd_last  = 1'b0;
        kd_gen   = gen;
      end
    end
  endtask

  // C <ps> <kp> <idx> <np_m1> <first> <last> <khalf> <kp_np_m1> <kp_half> <kp_last>:
  // one cycle with pass_start and/or kp_start
  task automatic command();
    int unsigned c_ps, c_kp, c_idx, c_np, c_first, c_last, c_khalf, c_knp, c_khf, c_kl;
    void'($fscanf(
        fs,
        "%h %h %h %h %h %h %h %h %h %h",
        c_ps,
        c_kp,
        c_idx,
        c_np,
        c_first,
        c_last,
        c_khalf,
        c_knp,
        c_khf,
        c_kl
    ));
    if (c_ps != 0) begin
      pass_cfg = '0;
      pass_cfg[PC_IDX+:PC_IDX_W] = c_idx;
      pass_cfg[PC_NP_M1+:PC_NP_M1_W] = c_np;
      pass_cfg[PC_FIRST] = c_first[0];
      pass_cfg[PC_LAST] = c_last[0];
      pass_cfg[PC_KHALF] = c_khalf[0];
      pass_start = 1'b1;
    end
    if (c_kp != 0) begin
      kp_start = 1'b1;
      kp_np_m1 = c_knp[7:0];
      kp_half = c_khf[0];
      kp_last = c_kl[0];
      gen = !gen;
    end
    kd_valid = 1'b0;
    $fdisplay(fl, "C %0d %0d %0d", cyc + SH, c_ps, c_kp);
    step();
    pass_start = 1'b0;
    kp_start   = 1'b0;
  endtask

  // S, then b <gap> <stale> <last> <data> and c <command> items, then s
  task automatic stream();
    string it;
    int unsigned b_gap, b_stale, b_last;
    logic [DW-1:0] b_data;
    bit dropping;
    bit held;
    bit nodrop;
    int t;
    int w_d;
    dropping = ab_fired;
    held = 1'b0;
    nodrop = 1'b0;
    forever begin
      void'($fscanf(fs, "%s", it));
      if (it == "s") break;
      if (it == "c") begin
        command();
        continue;
      end
      if (it == "n") begin
        nodrop = 1'b1;
        continue;
      end
      if (it == "w") begin
        void'($fscanf(fs, "%d", w_d));
        if (dropping) continue;
        t = 0;
        while (!kl_pass_done && t < 2000) begin
          step();
          t++;
        end
        if (!kl_pass_done) bench_err("kl_pass_done never rose (w)");
        repeat (w_d) step();
        continue;
      end
      void'($fscanf(fs, "%h %h %h %h", b_gap, b_stale, b_last, b_data));
      if (dropping) continue;
      repeat (b_gap) begin
        step();
        if ((s_stop && !nodrop) || s_kf || ab_fired) dropping = 1'b1;
      end
      if (dropping) continue;
      kd_valid = 1'b1;
      kd_data = b_data;
      kd_last = b_last[0];
      kd_gen = b_stale[0] ? !gen : gen;
      t = 0;
      do begin
        step();
        t++;
        if ((s_stop && !nodrop) || s_kf || (ab_fired && (ab_kind == 0 || SH != 0))) dropping = 1'b1;
      end while (!hs && !dropping && t < 300);
      if (ab_fired) begin
        kd_valid = 1'b0;
        kd_last  = 1'b0;
        dropping = 1'b1;
        continue;
      end
      if (!hs && !dropping) begin
        $fdisplay(fl, "NT %0d", cyc - 1);
        dropping = 1'b1;
      end
      if (!hs && s_kf) begin
        // after a format error the read DMA keeps offering the beat until the
        // flush (valid/ready rules): the beat stays on kd_* until FL
        held = 1'b1;
        continue;
      end
      kd_valid = 1'b0;
      kd_last  = 1'b0;
      kd_data  = {DW{1'bx}};
      kd_gen   = gen;
    end
    if (!held) kd_valid = 1'b0;
  endtask

  int unsigned f_nin, f_kh, f_kw, f_khkw, f_l, f_nout, f_np;
  int unsigned p_idx, p_np, p_kbytes, p_koff, p_first, p_last, p_nb, p_flush;
  int unsigned gap;
  logic [DW-1:0] beat;
  int lastbeat;
  int t;

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "kmem_loader";
    if (!$value$plusargs("stim=%s", spath)) $fatal(1, "TEST FAILED %s: no +stim", name);
    if (!$value$plusargs("log=%s", lpath)) $fatal(1, "TEST FAILED %s: no +log", name);
    fs = $fopen(spath, "r");
    fl = $fopen(lpath, "w");
    if (fs == 0 || fl == 0) $fatal(1, "TEST FAILED %s: cannot open files", name);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();
    forever begin
      if ($fscanf(fs, "%s", tok) != 1) begin
        bench_err("stimulus ends without E");
        break;
      end
      if (tok == "E") break;
      if (tok == "L2") begin
        int unsigned f_i8, f_wc, f_kb;
        logic [39:0] f_kbase;
        void'($fscanf(
            fs,
            "%h %h %h %h %h %h %h %h %h %h %h",
            f_nin,
            f_kh,
            f_kw,
            f_khkw,
            f_l,
            f_nout,
            f_np,
            f_i8,
            f_wc,
            f_kb,
            f_kbase
        ));
        newfmt = 1'b1;
        layer_cfg = '0;
        layer_cfg[LC_NIN_M1+:LC_NIN_M1_W] = f_nin;
        layer_cfg[LC_CPG_M1+:LC_CPG_M1_W] = (f_nin > 127) ? 127 : f_nin;
        layer_cfg[LC_KH_M1+:LC_KH_M1_W] = f_kh;
        layer_cfg[LC_KW_M1+:LC_KW_M1_W] = f_kw;
        layer_cfg[LC_KHKW+:LC_KHKW_W] = f_khkw;
        layer_cfg[LC_CLOG2+:LC_CLOG2_W] = f_l;
        layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W] = f_nout;
        layer_cfg[LC_NP_M1+:LC_NP_M1_W] = f_np;
        layer_cfg[LC_H_M1+:LC_H_M1_W] = 15;
        layer_cfg[LC_W_M1+:LC_W_M1_W] = 15;
        layer_cfg[LC_INT8] = f_i8[0];
        layer_cfg[LC_WCOMP] = f_wc[0];
        layer_cfg[LC_KBYTES+:LC_KBYTES_W] = f_kb;
        layer_cfg[LC_KBASE+:LC_KBASE_W] = f_kbase;
        layer_start = 1'b1;
        kf_seen = 1'b0;
        $fdisplay(fl, "LS %0d", cyc + SH);
        step();
        layer_start = 1'b0;
        step();
        continue;
      end
      if (tok == "C") begin
        command();
        continue;
      end
      if (tok == "S") begin
        stream();
        continue;
      end
      if (tok == "WT") begin
        void'($fscanf(fs, "%d", t));
        repeat (t) step();
        continue;
      end
      if (tok == "WD") begin
        t = 0;
        do begin
          step();
          t++;
          // the partition is not idle while a beat is offered to it, as after a
          // format error until the flush
        end while (!(s_idle && !kw_valid && !bias_valid) && !(SH != 0 && kf_seen && t >= 8) &&
                   t < 20000);
        if (t >= 20000) bench_err("kl_idle never came (WD)");
        step();
        $fdisplay(fl, "CRC %0d %08h", cyc - 1, s_crc);
        continue;
      end
      if (tok == "AB") begin
        void'($fscanf(fs, "%d %d", ab_cnt, ab_kind));
        ab_arm   = 1'b1;
        ab_fired = 1'b0;
        continue;
      end
      if (tok == "WA") begin
        t = 0;
        while (ab_arm && t < 20000) begin
          step();
          t++;
        end
        if (ab_arm) bench_err("the armed abort never fired (WA)");
        // the flush one cycle after kd_clr in the partition bench, its idle one flop later
        repeat (3 + 2 * SH) step();
        ab_fired = 1'b0;
        ab_after = -1;
        continue;
      end
      if (tok == "RQ") begin
        void'($fscanf(fs, "%d %d %d %d", rq_en, rq_bank, rq_gmin, rq_gmax));
        continue;
      end
      if (tok == "TR") begin
        int unsigned tr;
        void'($fscanf(fs, "%d", tr));
        trace = (tr != 0);
        continue;
      end
      if (tok == "FL") begin
        if (SH != 0) begin
          kd_clr = 1'b1;
          step();
        end
        flush = 1'b1;
        gen = 1'b0;
        kd_gen = 1'b0;
        $fdisplay(fl, "FL %0d", cyc + SH);
        step();
        flush = 1'b0;
        kd_valid = 1'b0;
        kd_last = 1'b0;
        step();
        continue;
      end
      if (tok == "L") begin
        void'($fscanf(fs, "%h %h %h %h %h %h %h", f_nin, f_kh, f_kw, f_khkw, f_l, f_nout, f_np));
        layer_cfg = '0;
        layer_cfg[LC_NIN_M1+:LC_NIN_M1_W] = f_nin;
        layer_cfg[LC_CPG_M1+:LC_CPG_M1_W] = (f_nin > 127) ? 127 : f_nin;
        layer_cfg[LC_KH_M1+:LC_KH_M1_W] = f_kh;
        layer_cfg[LC_KW_M1+:LC_KW_M1_W] = f_kw;
        layer_cfg[LC_KHKW+:LC_KHKW_W] = f_khkw;
        layer_cfg[LC_CLOG2+:LC_CLOG2_W] = f_l;
        layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W] = f_nout;
        layer_cfg[LC_NP_M1+:LC_NP_M1_W] = f_np;
        layer_cfg[LC_H_M1+:LC_H_M1_W] = 15;
        layer_cfg[LC_W_M1+:LC_W_M1_W] = 15;
        layer_start = 1'b1;
        $fdisplay(fl, "LS %0d", cyc);
        step();
        layer_start = 1'b0;
        step();
      end else if (tok == "P") begin
        void'($fscanf(
            fs,
            "%h %h %h %h %h %h %h %h",
            p_idx,
            p_np,
            p_kbytes,
            p_koff,
            p_first,
            p_last,
            p_nb,
            p_flush
        ));
        pass_cfg = '0;
        pass_cfg[PC_IDX+:PC_IDX_W] = p_idx;
        pass_cfg[PC_NP_M1+:PC_NP_M1_W] = p_np;
        pass_cfg[PC_KOFF+:PC_KOFF_W] = p_koff;
        pass_cfg[PC_KBYTES+:PC_KBYTES_W] = p_kbytes;
        pass_cfg[PC_FIRST] = p_first[0];
        pass_cfg[PC_LAST] = p_last[0];
        step();
        pass_start = 1'b1;
        kp_start = 1'b1;
        kp_np_m1 = p_np[7:0];
        kp_half = 1'b0;
        kp_last = p_last[0];
        gen = !gen;
        kd_gen = gen;
        $fdisplay(fl, "PS %0d", cyc);
        step();
        pass_start = 1'b0;
        kp_start = 1'b0;
        loading = 1'b1;
        lastbeat = -1;
        for (int i = 0; i < int'(p_nb); i++) begin
          void'($fscanf(fs, "%h %h", gap, beat));
          if (i == int'(p_flush)) begin
            // flush instead of this beat; skip the rest of the pass
            loading = 1'b0;
            flush   = 1'b1;
            gen     = 1'b0;
            kd_gen  = 1'b0;
            step();  // a beat taken in the cycle before still writes in this one
            $fdisplay(fl, "FL %0d %0d", cyc - 1, i);
            flush = 1'b0;
            quiet = 1'b1;
            quiet_viol = 0;
            repeat (8) step();
            quiet = 1'b0;
            $fdisplay(fl, "FQ %0d", quiet_viol);
            for (int j = i + 1; j < int'(p_nb); j++) void'($fscanf(fs, "%h %h", gap, beat));
            break;
          end
          repeat (gap) step();
          kd_valid = 1'b1;
          kd_data = beat;
          kd_last = (i == int'(p_nb) - 1);
          t = 0;
          do begin
            step();
            t++;
          end while (!hs && t < 1000);
          if (!hs) bench_err("kd_ready never came");
          if (i == int'(p_nb) - 1) lastbeat = cyc - 1;
          kd_valid = 1'b0;
          kd_last  = 1'b0;
          kd_data  = {DW{1'bx}};
        end
        if (lastbeat >= 0) begin
          loading = 1'b0;
          t = 0;
          do begin
            step();
            t++;
          end while (!s_done && t < 200);
          if (!s_done) bench_err("kl_pass_done never rose");
          if (!s_idle) bench_err("kl_idle low when kl_pass_done rose");
          $fdisplay(fl, "D %0d %0d %08h", cyc - 1, lastbeat, s_crc);
        end
      end
    end
    $fdisplay(fl, "END");
    $fclose(fl);
    if (errors == 0) $display("bench checks clean %s", name);
    else $display("TEST FAILED %s: %0d bench errors", name, errors);
    $finish;
  end

endmodule
