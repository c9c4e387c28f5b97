// tb_pre: self-checking unit bench of lsn_pre, driven by the case files of
// gen_pre.py (+case_dir=<folder>, +name=<test name>); a case is a list of
// passes. Per pass: layer_cfg/pass_cfg, pass_start, the loader model's bias
// beats (random gaps, inj_par on marked beats, raised ahead of them), then a
// slice model per active slice handing the columns in order with its own
// random delay under its credits (4 at reset, flush and pass_start, +1 per
// credit_ret, usable from the next cycle): lanes run up to three columns apart.
// Random wd_ready. Sequencer and loader models drive at the falling edge.
// Checks: bundle words equal the expected stream word for word; one wd_last,
// on the bundle with the last word; pre_pass_done in the cycle after both the
// wd_last bundle and the free of the last column (its credit_ret cycle), held
// until pass_start; one credit_ret per column, for all active slices at once;
// the par_addr sequence of par_ev; inj_par_done in each injected beat only;
// stall_output after a refused bundle; pre_idle low while work is held, high
// after the pass and in the cycle after flush. Abort passes (flush or reset
// under traffic) compare the words sent before the abort as a prefix, allow
// no credit_ret after a flush, and the next pass must be correct. Rate passes
// print words/cycle and need RATE_MIN (INT16) or RATE_MIN8 (INT8).
// INT8 passes (field int8; the PRE page, section INT8 mode) set LC_INT8 and
// hand both accumulator sets of every block (128 bits per block; in INT16
// passes set 1 carries random data, which PRE ignores); a slice is active iff
// 32q < Np'. Field khalf sets PC_KHALF; the bias beats name their bank.
// PRE-side bench (+define+LSN_TB_SIDE): the same cases through
// lsn_part_preside (the partitions page, PRE side: kernel-loader, column,
// reduction, activation and encoder partitions with their links, and the
// bound checkers of run_pre.py's SIDE_CHK). The kernel loader stays
// idle, so the biases of each pass are written before its pass_start by
// MBIST raw writes into the bias file (identifier LSN_MB_ID_PRE + 9; entry e
// of bank k in RAM e mod 16 at word {k, e >> 4}, {parity, value} with even
// parity, inverted for the entries of a beat marked inj_par), in beat order;
// par_ev is the partition's bias_par_ev. Side timing (the partitions page,
// PRE side, Status): pre_pass_done rises SIDE_DONE_CR or more cycles after
// the last credit_ret and at most SIDE_DONE_LAST after the wd_last handshake
// or SIDE_DONE_CR after the last credit_ret, whichever is later (the encoder
// partition reports the wd_last bundle when its sending skid buffer takes
// it, so under back-pressure the rise may precede the port's handshake; a
// pass ends with both); pre_pass_done clears in the second cycle after
// pass_start; pre_idle is high within SIDE_IDLE cycles of a flush and may
// stay high for IDLE_LAG cycles after the first hand-off. stall_output is not checked
// here (its penc term is the encoder's own stall behind the skid buffer, not
// the port's refusal). No ECC scenario runs here.
module tb_pre;
  `include "lsn_defs.vh"

  localparam int C = LSN_C;
  localparam int M = LSN_M;
  localparam int NF = 25;  // fields per pass line (gen_pre.py FIELDS)
  localparam int MAXP = 128;
  localparam int MAXB = 4096;
  localparam int MAXH = 8192;
  localparam int MAXW = 65536;
  localparam int MAXPAR = 8192;
  localparam real RATE_MIN = 7.9;  // target 8 words/cycle (the PRE page, Throughput)
  // INT8: the write side's 6.4 words (12.8 bytes) per core cycle (requirements: eight
  // 16-bit values per 400 MHz bus cycle), which the PRE page's INT8 rates exceed
  localparam real RATE_MIN8 = 6.4;
  localparam int HW = 16 * LSN_HAND_W;  // hand-off bits per slice
  localparam int FLUSH_AT_DELAY = 2000000;  // gen_pre.py: abort_at from here is a delay
`ifdef LSN_TB_SIDE
  localparam bit SIDE_MODE = 1'b1;
  localparam int IDLE_LAG = 4;  // cycles pre_idle may stay high after the first hand-off
`else
  localparam bit SIDE_MODE = 1'b0;
  localparam int IDLE_LAG = 0;
`endif

  // ---------------------------------------------------------------- clock, reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // ---------------------------------------------------------------- DUT
  logic            flush = 1'b0;
  logic [LC_W-1:0] layer_cfg = '0;
  logic [PC_W-1:0] pass_cfg = '0;
  logic            pass_start = 1'b0;
  logic            pre_pass_done;
  logic            pre_idle;
  logic [   C-1:0] hand_valid = '0;
  logic [C*HW-1:0] hand_data;
  logic [   C-1:0] credit_ret;
  logic            bias_valid = 1'b0;
  logic [     7:0] bias_base = '0;
  logic            bias_bank = 1'b0;
  logic [     3:0] bias_be = '0;
  logic [   127:0] bias_data = '0;
  logic            wd_valid;
  logic            wd_ready = 1'b0;
  logic [   127:0] wd_words;
  logic [     3:0] wd_count;
  logic            wd_last;
  logic            par_ev;
  logic [    39:0] par_addr;
  logic            inj_par = 1'b0;
  logic            inj_par_done;
  logic            stall_output;
  logic            ecc_ce_ev;
  logic [    39:0] ecc_ce_addr;
  logic            ecc_ue_ev;
  logic [    39:0] ecc_ue_addr;
  logic [     1:0] inj_ecc = 2'b00;
  logic            inj_ecc_done;
  logic            mbist_en = 1'b0;
  logic [     7:0] mbist_id = '0;
  logic [    15:0] mbist_addr = '0;
  logic            mbist_we = 1'b0;
  logic [   143:0] mbist_wdata = '0;
  logic [   143:0] mbist_rdata;

`ifdef LSN_TB_SIDE
  // skid take (a cycle or more before the port's handshake) -> penc flop -> pass-done flop
  // -> port
  localparam int SIDE_DONE_LAST = 2;
  localparam int SIDE_DONE_CR = 1;  // credit flop -> pass-done flop -> port (credit_ret sampled)
  localparam int SIDE_IDLE = 4;  // flop chain of pre_idle (pred, penc, kload) and clear windows
  localparam int BIAS_GW = $clog2(2 * M / 16);  // bias-file word bits below the bank bit
  logic                   kd_ready_s;
  logic                   kd_stop_s;
  logic                   kl_pass_done_s;
  logic [           31:0] kl_kernel_crc_s;
  logic [           31:0] kl_kend_s;
  logic                   kf_ev_s;
  logic [           39:0] kf_addr_s;
  logic [          C-1:0] slc_kw_valid_s;
  logic [          C-1:0] slc_kwr_half_s;
  logic [          C-1:0] slc_kl_pass_done_s;
  logic [  C*LSN_C_W-1:0] slc_kw_slice_s;
  logic [       C*16-1:0] slc_kw_be_s;
  logic [C*LSN_KB_AW-1:0] slc_kw_addr_s;
  logic [      C*256-1:0] slc_kw_data_s;
  logic [  LSN_C_W+5-1:0] par_addr_s;
  logic [  LSN_C_W+9-1:0] ce_addr_s;
  logic [  LSN_C_W+9-1:0] ue_addr_s;
  logic                   stall_kernel_s;
  logic                   pre_progress_s;
  logic                   layer_start = 1'b0;
  assign par_addr    = 40'(par_addr_s);
  assign ecc_ce_addr = 40'(ce_addr_s);
  assign ecc_ue_addr = 40'(ue_addr_s);
  assign inj_par_done = 1'b0;

  lsn_part_preside #(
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
      .kp_start         (1'b0),
      .kp_np_m1         (8'd0),
      .kp_half          (1'b0),
      .kp_last          (1'b0),
      .kd_valid         (1'b0),
      .kd_ready         (kd_ready_s),
      .kd_data          ('0),
      .kd_last          (1'b0),
      .kd_gen           (1'b0),
      .kd_clr           (1'b0),
      .kd_stop          (kd_stop_s),
      .wd_valid         (wd_valid),
      .wd_ready         (wd_ready),
      .wd_words         (wd_words),
      .wd_count         (wd_count),
      .wd_last          (wd_last),
      .slc_kw_valid     (slc_kw_valid_s),
      .slc_kw_slice     (slc_kw_slice_s),
      .slc_kw_be        (slc_kw_be_s),
      .slc_kw_addr      (slc_kw_addr_s),
      .slc_kwr_half     (slc_kwr_half_s),
      .slc_kw_data      (slc_kw_data_s),
      .slc_kl_pass_done (slc_kl_pass_done_s),
      .slc_hand_valid   (hand_valid),
      .slc_hand_data    (hand_data),
      .slc_credit_ret   (credit_ret),
      .kl_pass_done     (kl_pass_done_s),
      .pre_pass_done    (pre_pass_done),
      .kl_kernel_crc    (kl_kernel_crc_s),
      .kl_kend          (kl_kend_s),
      .pre_idle         (pre_idle),
      .kf_ev            (kf_ev_s),
      .kf_addr          (kf_addr_s),
      .bias_par_ev      (par_ev),
      .bias_par_addr    (par_addr_s),
      .inj_par_bias     (1'b0),
      .inj_par_done_bias(),
      .par_once         (1'b0),
      .pre_ce_ev        (ecc_ce_ev),
      .pre_ce_addr      (ce_addr_s),
      .pre_ue_ev        (ecc_ue_ev),
      .pre_ue_addr      (ue_addr_s),
      .inj_ecc_pre      (inj_ecc),
      .inj_done_pre     (inj_ecc_done),
      .inj_once         (1'b0),
      .scan_en          (1'b0),
      // the block's MBIST port and the host side's copy carry the same request
      .mb_port          ({mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en}),
      .mb_port_enable   (1'b1),
      .mbist_en         (mbist_en),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (mbist_rdata),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel_s),
      .pre_progress     (pre_progress_s)
  );

  // the biases of a pass as MBIST raw writes into the bias file, in beat order
  task automatic side_bias_writes(input int first, input int nb);
    for (int b = first; b < first + nb; b++)
      for (int j = 0; j < 4; j++) begin
        int e;
        logic [31:0] v;
        logic par;
        e = int'(b_base[b]) + j;
        if (!b_be[b][j] || e >= 2 * M) continue;
        v   = b_data[b][32*j+:32];
        par = (^v) ^ b_inj[b];
        @(negedge clk);
        mbist_en = 1'b1;
        mbist_we = 1'b1;
        mbist_id = 8'(LSN_MB_ID_PRE + 9);
        mbist_addr = 16'(((e % 16) << 7) | (int'(b_bank[b]) << BIAS_GW) | (e >> 4));
        mbist_wdata = 144'({par, v});
        @(negedge clk);
        mbist_en = 1'b0;
        mbist_we = 1'b0;
        mbist_wdata = '0;
      end
    repeat (LSN_MBIST_RD_LAT + 2) @(negedge clk);
  endtask
`else
  lsn_pre #(
      .LCW(LC_W),
      .PCW(PC_W),
      .C  (C)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (pass_start),
      .pre_pass_done(pre_pass_done),
      .pre_idle     (pre_idle),
      .hand_valid   (hand_valid),
      .hand_data    (hand_data),
      .credit_ret   (credit_ret),
      .bias_valid   (bias_valid),
      .bias_base    (bias_base),
      .bias_bank    (bias_bank),
      .bias_be      (bias_be),
      .bias_data    (bias_data),
      .wd_valid     (wd_valid),
      .wd_ready     (wd_ready),
      .wd_words     (wd_words),
      .wd_count     (wd_count),
      .wd_last      (wd_last),
      .par_ev       (par_ev),
      .par_addr     (par_addr),
      .inj_par      (inj_par),
      .inj_par_done (inj_par_done),
      .stall_output (stall_output),
      .ecc_ce_ev    (ecc_ce_ev),
      .ecc_ce_addr  (ecc_ce_addr),
      .ecc_ue_ev    (ecc_ue_ev),
      .ecc_ue_addr  (ecc_ue_addr),
      .inj_ecc      (inj_ecc),
      .inj_ecc_done (inj_ecc_done),
      .scan_en      (1'b0),
      .mbist_en     (mbist_en),
      .mbist_id     (mbist_id),
      .mbist_addr   (mbist_addr),
      .mbist_we     (mbist_we),
      .mbist_wdata  (mbist_wdata),
      .mbist_rdata  (mbist_rdata)
  );
`endif

  // ---------------------------------------------------------------- case data
  int             npass;
  int             pv         [  MAXP] [NF];
  logic  [   7:0] b_base     [  MAXB];
  logic           b_bank     [  MAXB];
  logic  [   3:0] b_be       [  MAXB];
  logic  [ 127:0] b_data     [  MAXB];
  logic           b_inj      [  MAXB];
  logic  [HW-1:0] hand_mem   [  MAXH];
  logic  [  15:0] word_mem   [  MAXW];
  logic  [   7:0] par_mem    [MAXPAR];
  string          name;
  string          dir;

  // ---------------------------------------------------------------- error report
  int             errors = 0;
  task automatic err(input string msg);
    errors++;
    if (errors <= 12) $display("ERROR cycle %0d pass %0d: %s", cyc, cur_pass, msg);
  endtask

  // ---------------------------------------------------------------- pass state
  int cur_pass = -1;
  int cur_ncols, cur_nact, cur_hoff, cur_hand_pct, cur_ready_pct;
  int cur_nwords, cur_woff, cur_npar, cur_poff;
  logic [C-1:0] cur_act = '0;
  int rank[C];
  logic hand_go = 1'b0;  // slice models may hand off
  logic mon_on = 1'b0;  // monitor compares (off from an abort to the next pass)
  logic after_flush = 1'b0;  // no credit_ret allowed until the next pass
  int hand_limit = 1 << 30;  // columns a slice may hand in the pass (ECC cases)
  int hand_lim_s[C];  // the same per slice (ECC case cb_set1)
  initial for (int s = 0; s < C; s++) hand_lim_s[s] = 1 << 30;
  logic skip_words = 1'b0;  // the pass's words are not compared (uncorrectable case)
  logic skip_q;  // skip_words of the pass that just ended

  // ---------------------------------------------------------------- slice models
  localparam int CREDITS = 4;  // column buffers per slice (the PRE page)
  int cred[C];
  int col_idx[C];
  int handed_total = 0;
  int cr_count[C];
  int t_cr = -1;  // sample of the last credit_ret of the pass

  always @(posedge clk) begin
    logic [C-1:0] hv;
    hv = '0;
    if (!rst_n) begin
      for (int s = 0; s < C; s++) begin
        cred[s] = CREDITS;
        col_idx[s] = 0;
      end
      hand_valid <= '0;
    end else begin
      // a column is freed for every active slice at once
      if (credit_ret != '0 && credit_ret != cur_act && !after_flush)
        err($sformatf("credit_ret %b, active slices %b", credit_ret, cur_act));
      for (int s = 0; s < C; s++) begin
        if (credit_ret[s]) begin
          cred[s]++;
          cr_count[s]++;
          t_cr = cyc;
          if (after_flush) err($sformatf("credit_ret[%0d] after flush", s));
          if (!cur_act[s]) err($sformatf("credit_ret[%0d] of an inactive slice", s));
        end
      end
      if (flush || pass_start) begin
        for (int s = 0; s < C; s++) begin
          cred[s] = CREDITS;
          col_idx[s] = 0;
        end
      end
      for (int s = 0; s < C; s++) begin
        if (hand_go && cur_act[s] && col_idx[s] < cur_ncols && col_idx[s] < hand_limit &&
            col_idx[s] < hand_lim_s[s] &&
            cred[s] > 0 &&
            ($urandom % 100) < cur_hand_pct) begin
          hv[s] = 1'b1;
          hand_data[HW*s+:HW] <= hand_mem[cur_hoff+col_idx[s]*cur_nact+rank[s]];
          col_idx[s]++;
          cred[s]--;
          handed_total++;
        end else begin
          // garbage on idle slices: PRE must not take data without hand_valid
          for (int k = 0; k < HW / 32; k++) hand_data[HW*s+32*k+:32] <= $urandom;
        end
      end
      hand_valid <= hv;
    end
  end

  // ---------------------------------------------------------------- wd_ready
  always @(posedge clk) wd_ready <= ($urandom % 100) < cur_ready_pct;

  // ---------------------------------------------------------------- monitor
  int widx, got_last, t_last, t_first, t_lastb, npar_seen, t_done, ninj_done;
  int   first_hand;
  logic stall_expect = 1'b0;
  logic done_q = 1'b0;
  logic pass_start_q = 1'b0;  // pass_start a cycle ago (side: pred's pass-done flop clears in T+1)
  always @(posedge clk) pass_start_q <= pass_start;
  logic started = 1'b0;  // pass_start of the pass seen
  logic idle_check = 1'b0;
  bit   trace = 1'b0;
  int   dump_fd = 0;  // +dump=<file>: every received word as "pass word"
  initial begin
    string fn;
    trace = $test$plusargs("trace");
    if ($value$plusargs("dump=%s", fn)) dump_fd = $fopen(fn, "w");
  end

  always @(posedge clk) begin
    if (rst_n && mon_on) begin
`ifndef LSN_TB_SIDE
      if (stall_expect && !stall_output)
        err("stall_output low after a cycle with wd_valid and not wd_ready");
`endif
      stall_expect <= wd_valid && !wd_ready;
      if (trace && hand_valid != '0) $display("trace %0d: hand_valid %b", cyc, hand_valid);
      if (trace && bias_valid)
        $display("trace %0d: bias base %0d be %b data %h", cyc, bias_base, bias_be, bias_data);
      if (trace && wd_valid && wd_ready)
        $display("trace %0d: bundle count %0d last %b words %h", cyc, wd_count, wd_last, wd_words);
      if (wd_valid && wd_ready && skip_words) begin
        if (wd_last) begin
          got_last++;
          t_last = cyc;
        end
        if (t_first < 0) t_first = cyc;
        t_lastb = cyc;
      end else if (wd_valid && wd_ready) begin
        if (got_last != 0) err("bundle after the wd_last bundle");
        if (t_first < 0) t_first = cyc;
        t_lastb = cyc;
        for (int k = 0; k < 8; k++) begin
          if (k < int'(wd_count)) begin
            if (widx >= cur_nwords) begin
              err($sformatf(
                  "extra word %0d = %04h (stream has %0d words)",
                  widx,
                  wd_words[16*k+:16],
                  cur_nwords
                  ));
            end else if (wd_words[16*k+:16] !== word_mem[cur_woff+widx]) begin
              err($sformatf(
                  "word %0d: expected %04h got %04h (bundle word %0d of %0d)",
                  widx,
                  word_mem[cur_woff+widx],
                  wd_words[16*k+:16],
                  k,
                  wd_count
                  ));
            end
            if (dump_fd != 0) $fdisplay(dump_fd, "%0d %04h", cur_pass, wd_words[16*k+:16]);
            widx++;
          end
        end
        if (wd_last) begin
          got_last++;
          t_last = cyc;
          if (widx != cur_nwords)
            err($sformatf("wd_last after word %0d, the stream has %0d words", widx, cur_nwords));
        end
      end
      if (par_ev) begin
        if (npar_seen >= cur_npar) err($sformatf("unexpected par_ev, par_addr %0d", par_addr));
        else if (par_addr !== 40'(par_mem[cur_poff+npar_seen]))
          err($sformatf(
              "par_ev %0d: par_addr expected %0d got %0d",
              npar_seen,
              par_mem[cur_poff+npar_seen],
              par_addr
              ));
        npar_seen++;
      end
      if (hand_valid != '0 && first_hand < 0) first_hand = cyc;
      // pre_idle low while a handed column or an unsent word is held
      if (first_hand >= 0 && got_last == 0 && pre_idle && cyc > first_hand + IDLE_LAG)
        err("pre_idle high while the pass holds work");
      if (pass_start) started = 1'b1;
      if (started && !pass_start && !(SIDE_MODE && pass_start_q) && pre_pass_done && !done_q)
        t_done = cyc;
`ifndef LSN_TB_SIDE
      if (started && !pass_start && pre_pass_done && got_last == 0)
        err("pre_pass_done before the wd_last bundle");
`endif
    end
    if (rst_n) begin
      // inj_par_done: exactly in the bias write beats that carried inj_par
      if (inj_par_done !== (bias_valid && inj_par))
        err($sformatf(
            "inj_par_done %b with bias_valid %b inj_par %b", inj_par_done, bias_valid, inj_par));
      if (inj_par_done) ninj_done++;
      if (!mon_on && par_ev) err("par_ev outside a checked pass");
    end
    done_q <= pre_pass_done;
  end

  `include "tb_pre_ecc.svh"

  // ---------------------------------------------------------------- configuration
  task automatic set_cfg(input int p, input int pidx);
    int f[NF];
    for (int i = 0; i < NF; i++) f[i] = pv[p][i];
    // fields: clog2 np shift relu pool poolc hcv wcv ho wo nstr ...
    if (f[20] != 0) begin
      layer_cfg <= '0;
      layer_cfg[LC_CLOG2+:LC_CLOG2_W] <= f[0][LC_CLOG2_W-1:0];
      layer_cfg[LC_NP_M1+:LC_NP_M1_W] <= LC_NP_M1_W'(f[1] - 1);
      layer_cfg[LC_INT8] <= f[23][0];
      layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W] <= 10'(f[1] - 1);
      layer_cfg[LC_SHIFT+:LC_SHIFT_W] <= f[2][4:0];
      layer_cfg[LC_RELU] <= f[3][0];
      layer_cfg[LC_POOL] <= f[4][0];
      layer_cfg[LC_POOLC] <= f[5][0];
      layer_cfg[LC_HCV_M1+:LC_HCV_M1_W] <= 10'(f[6] - 1);
      layer_cfg[LC_WCV_M1+:LC_WCV_M1_W] <= 10'(f[7] - 1);
      layer_cfg[LC_HO_M1+:LC_HO_M1_W] <= 10'(f[8] - 1);
      layer_cfg[LC_WO_M1+:LC_WO_M1_W] <= 10'(f[9] - 1);
      layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W] <= 10'(f[10] - 1);
    end
    pass_cfg <= '0;
    pass_cfg[PC_IDX+:PC_IDX_W] <= 10'(pidx);
    pass_cfg[PC_NP_M1+:PC_NP_M1_W] <= PC_NP_M1_W'(f[1] - 1);
    pass_cfg[PC_KHALF] <= f[24][0];
    pass_cfg[PC_OSEG+:PC_OSEG_W] <= 13'((f[9] * f[1] + 15) / 16);
    pass_cfg[PC_FIRST] <= (pidx == 0);
  endtask

  // ---------------------------------------------------------------- main
  int boff = 0, hoff = 0, woff = 0, poff = 0;
  int t0, limit;

  initial begin
    int fd, n;
    int base, be, inj, bank;
    logic [127:0] data;
    int pidx;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "+case_dir=<folder> missing");
    if (!$value$plusargs("name=%s", name)) name = "tb_pre";
    fd = $fopen({dir, "/passes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/passes.txt", dir);
    if ($fscanf(fd, "%d\n", npass) != 1 || npass > MAXP) $fatal(1, "bad passes.txt");
    for (int p = 0; p < npass; p++)
    for (int i = 0; i < NF; i++) if ($fscanf(fd, "%d", pv[p][i]) != 1) $fatal(1, "bad passes.txt");
    $fclose(fd);
    fd = $fopen({dir, "/bias.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open bias.txt");
    n = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h\n", base, be, data, inj, bank
    ) == 5) begin
      b_base[n] = 8'(base);
      b_bank[n] = bank[0];
      b_be[n]   = 4'(be);
      b_data[n] = data;
      b_inj[n]  = inj[0];
      n++;
    end
    $fclose(fd);
    $readmemh({dir, "/hand.hex"}, hand_mem);
    $readmemh({dir, "/words.hex"}, word_mem);
    $readmemh({dir, "/par.txt"}, par_mem);
    $display("%s: C=%0d M=%0d, %0d passes, %0d bias beats", name, C, M, npass, n);

    repeat (4) @(negedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (!pre_idle) err("pre_idle low after reset");
    if (ecc_scn == "mbist" || ecc_scn == "mbist_inj") mbist_idle_rw();

    pidx = 0;
    for (int p = 0; p < npass; p++) begin
      int   abort_kind;
      int   abort_at;
      logic aborted;
      abort_kind = pv[p][18];
      abort_at   = pv[p][19];
      if (pv[p][20] != 0) pidx = 0;
      // per-pass state, set away from the clock edge
      @(negedge clk);
      cur_pass = p;
      cur_ncols = pv[p][11];
      cur_nact = pv[p][12];
      cur_nwords = pv[p][13];
      cur_npar = pv[p][15];
      cur_hand_pct = pv[p][16];
      cur_ready_pct = pv[p][17];
      cur_hoff = hoff;
      cur_woff = woff;
      cur_poff = poff;
      n = 0;
      for (int s = 0; s < C; s++) begin
        cur_act[s] = ((pv[p][23] != 0 ? 32 : 16) * (s >> pv[p][0])) < pv[p][1];
        rank[s] = n;
        if (cur_act[s]) n++;
        cr_count[s] = 0;
      end
      if (n != cur_nact)
        $fatal(1, "active slice count %0d differs from the case (%0d)", n, cur_nact);
      widx = 0;
      got_last = 0;
      t_last = -1;
      t_first = -1;
      t_lastb = -1;
      t_done = -1;
      t_cr = -1;
      npar_seen = 0;
      ninj_done = 0;
      first_hand = -1;
      started = 1'b0;
      handed_total = 0;
      after_flush = 1'b0;
      stall_expect = 1'b0;
      mon_on = 1'b1;
      @(negedge clk);
      set_cfg(p, pidx);
      repeat (1 + $urandom % 4) @(negedge clk);
`ifdef LSN_TB_SIDE
      side_bias_writes(boff, pv[p][14]);
      layer_start <= (pidx == 0);
`endif
      pass_start <= 1'b1;
      @(negedge clk);
      pass_start <= 1'b0;
`ifdef LSN_TB_SIDE
      layer_start <= 1'b0;
`endif
      t0 = cyc;
`ifdef LSN_TB_SIDE
      @(negedge clk);
`endif
      if (pre_pass_done) err("pre_pass_done not cleared by pass_start");
      // loader model: the bias beats of the pass
      // one assignment per signal and step (two non-blocking assignments to one
      // signal in one step are avoided on purpose)
`ifndef LSN_TB_SIDE
      begin
        int b, gap;
        b   = 0;
        gap = $urandom % 3;
        while (b < pv[p][14]) begin
          if (gap > 0) begin
            bias_valid <= 1'b0;
            // safety raises inj_par ahead of the beat that consumes it
            inj_par <= b_inj[boff+b] && gap == 1;
            bias_data <= {4{$urandom}};
            gap--;
          end else begin
            bias_valid <= 1'b1;
            bias_base <= b_base[boff+b];
            bias_bank <= b_bank[boff+b];
            bias_be <= b_be[boff+b];
            bias_data <= b_data[boff+b];
            inj_par <= b_inj[boff+b];
            if (trace) $display("trace %0d: drive bias beat %0d", cyc, b);
            b++;
            gap = $urandom % 3;
          end
          @(negedge clk);
        end
        bias_valid <= 1'b0;
        inj_par <= 1'b0;
      end
`endif
      repeat (1 + $urandom % 3) @(negedge clk);
      ecc_before_hand(p);
      hand_go <= 1'b1;
      ecc_during_pass(p);
      limit = 20000 + 40 * (cur_nwords + cur_ncols * (100 / (cur_hand_pct > 0 ? cur_hand_pct : 1)))
          * (100 / (cur_ready_pct > 0 ? cur_ready_pct : 1));
      aborted = 1'b0;
      if (abort_kind != 0) begin
        // abort at the given hand-off count, or once everything is handed
        while (handed_total < abort_at && handed_total < cur_ncols * cur_nact && cyc - t0 < limit)
        @(negedge clk);
        // from FLUSH_AT_DELAY on (gen_pre.py), a fixed delay after the last hand-off
        if (abort_at >= FLUSH_AT_DELAY) repeat (abort_at - FLUSH_AT_DELAY) @(negedge clk);
        else if (abort_at >= cur_ncols * cur_nact) repeat (3 + $urandom % 8) @(negedge clk);
        if (got_last != 0) err("the pass ended before its abort point (case does not abort)");
        hand_go <= 1'b0;
        @(negedge clk);
        $display("pass %0d: %s at cycle %0d after %0d hand-offs and %0d of %0d words", p,
                 abort_kind == 1 ? "flush" : "reset", cyc, handed_total, widx, cur_nwords);
        if (abort_kind == 1) begin
          flush <= 1'b1;
          @(negedge clk);
          flush <= 1'b0;
          mon_on <= 1'b0;
          after_flush <= 1'b1;
          #0;  // the DUT took flush at the edge before: this is the cycle after it
`ifdef LSN_TB_SIDE
          if (wd_valid) err("wd_valid in the cycle after flush");
          repeat (SIDE_IDLE - 1) @(negedge clk);
          if (!pre_idle) err($sformatf("pre_idle low %0d cycles after flush", SIDE_IDLE));
          if (wd_valid) err("wd_valid after flush");
`else
          if (!pre_idle) err("pre_idle low in the cycle after flush");
          if (wd_valid) err("wd_valid in the cycle after flush");
`endif
          repeat (20) @(negedge clk);
          if (pre_pass_done) err("pre_pass_done after flush");
        end else begin
          @(negedge clk) rst_n = 1'b0;
          mon_on = 1'b0;
          repeat (3) @(negedge clk);
          @(negedge clk) rst_n = 1'b1;
          repeat (3) @(negedge clk);
          if (!pre_idle) err("pre_idle low after reset");
          if (wd_valid || pre_pass_done) err("wd_valid or pre_pass_done after reset");
        end
        aborted = 1'b1;
      end else begin
`ifdef LSN_TB_SIDE
        // the wd_last bundle may still be in the encoder partition's skid buffer when
        // pre_pass_done rises: the pass ends with both
        while ((t_done < 0 || got_last == 0) && cyc - t0 < limit) @(negedge clk);
`else
        while (t_done < 0 && cyc - t0 < limit) @(negedge clk);
`endif
        if (t_done < 0) begin
          err($sformatf("time-out: no pre_pass_done after %0d cycles", limit));
          err($sformatf(
              "at time-out: %0d of %0d words, %0d of %0d hand-offs, wd_last %0d",
              widx,
              cur_nwords,
              handed_total,
              cur_ncols * cur_nact,
              got_last
              ));
        end
`ifdef LSN_TB_SIDE
        repeat (SIDE_IDLE) @(negedge clk);
        if (t_done >= 0 && got_last != 0 && !pre_idle)
          err("pre_idle low after pre_pass_done and the wd_last handshake");
`else
        repeat (2) @(negedge clk);
        if (t_done >= 0 && !pre_idle) err("pre_idle low after pre_pass_done");
`endif
        repeat (4 + $urandom % 10) @(negedge clk);
        if (!pre_pass_done && t_done >= 0) err("pre_pass_done dropped before pass_start");
        hand_go <= 1'b0;
      end
      @(negedge clk);
      skip_q = skip_words;
      if (!aborted) ecc_after_pass(p);
      if (!aborted && skip_q) begin
        if (got_last != 1) err($sformatf("%0d wd_last bundles", got_last));
        $display("pass %0d: words not compared (uncorrectable error), done at cycle %0d", p, cyc);
      end else if (!aborted) begin
        if (widx != cur_nwords) err($sformatf("%0d of %0d words received", widx, cur_nwords));
        if (got_last != 1) err($sformatf("%0d wd_last bundles", got_last));
        if (npar_seen != cur_npar) err($sformatf("%0d par_ev, expected %0d", npar_seen, cur_npar));
`ifndef LSN_TB_SIDE
        if (ninj_done != pv[p][22])
          err($sformatf("%0d inj_par_done, expected %0d", ninj_done, pv[p][22]));
`endif
        for (int s = 0; s < C; s++) begin
          if (cur_act[s] && cr_count[s] != cur_ncols)
            err($sformatf("slice %0d got %0d credit_ret for %0d columns", s, cr_count[s], cur_ncols
                ));
          if (cur_act[s] && col_idx[s] != cur_ncols)
            err($sformatf("slice %0d handed %0d of %0d columns", s, col_idx[s], cur_ncols));
        end
        if (t_done >= 0 && t_last >= 0) begin
          int exp_done;
`ifdef LSN_TB_SIDE
          // the encoder partition reports the wd_last bundle when its sending skid buffer
          // takes it (a cycle or more before the port's handshake), so the rise may come
          // before the handshake; it comes SIDE_DONE_CR or more after the last credit_ret
          // and at most SIDE_DONE_LAST after the handshake or SIDE_DONE_CR after the credit
          exp_done = (t_last + SIDE_DONE_LAST > t_cr + SIDE_DONE_CR) ? t_last + SIDE_DONE_LAST :
              t_cr + SIDE_DONE_CR;
          if (t_done < t_cr + SIDE_DONE_CR || t_done > exp_done)
            err($sformatf(
                "pre_pass_done rose at sample %0d, expected %0d..%0d (wd_last %0d, %s %0d)",
                t_done,
                t_cr + SIDE_DONE_CR,
                exp_done,
                t_last,
                "last credit_ret",
                t_cr
                ));
`else
          exp_done = (t_last + 1 > t_cr) ? t_last + 1 : t_cr;
`endif
`ifndef LSN_TB_SIDE
          if (t_done != exp_done)
            err($sformatf(
                "pre_pass_done rose at sample %0d, expected %0d (wd_last %0d, last credit_ret %0d)",
                t_done,
                exp_done,
                t_last,
                t_cr
                ));
`endif
        end
        if (pv[p][21] != 0 && t_first >= 0) begin
          real rate;
          rate = real'(cur_nwords) / real'(t_lastb - t_first + 1);
          $display("PRE RATE %s: %0d words in %0d cycles from first to last bundle", name,
                   cur_nwords, t_lastb - t_first + 1);
          $display(
              "PRE RATE %s: %0.3f words/cycle (%0d columns x %0d slices handed, %0d cycles %s)",
              name, rate, cur_ncols, cur_nact, t_lastb - first_hand + 1,
              "from first hand-off to last word");
          if (rate < (pv[p][21] == 2 ? RATE_MIN8 : RATE_MIN))
            err($sformatf(
                "output rate %0.3f words/cycle below %0.1f",
                rate,
                pv[p][21] == 2 ? RATE_MIN8 : RATE_MIN
                ));
        end
        $display("pass %0d: %0d words, %0d columns, %0d par_ev, done at cycle %0d (%0d cycles)", p,
                 widx, cur_ncols, npar_seen, cyc, cyc - t0);
      end else begin
        $display("pass %0d: aborted after %0d of %0d words (prefix compared)", p, widx, cur_nwords);
      end
      mon_on = 1'b0;
      boff += pv[p][14];
      hoff += cur_ncols * cur_nact;
      woff += cur_nwords;
      poff += cur_npar;
      pidx++;
      if (errors > 12) break;
    end
    repeat (5) @(negedge clk);
    ecc_final();
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors (first ones above)", name, errors);
    $finish;
  end
endmodule
