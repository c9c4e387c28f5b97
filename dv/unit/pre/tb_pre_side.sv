// tb_pre_side: ONCE injection across the PRE-side partitions (the PRE page,
// Injection; the partitions page, PRE side: every PRE-side partition holds an
// lsn_bnd_inj filter whose done is the same write cycle term, so with ONCE
// all of them mask from the same cycle). Bench of lsn_part_preside with the
// kernel path idle (no kernel pass, no bias write: the output words and the
// bias parity are not checked here; tb_pre checks them on lsn_pre).
// Layer: INT16, K = 2, Np' = 16 (slices 0 and 1 active, one map group),
// POOL with row pairs, HCV = 2, WCV = 4: 4 columns, 2 units each. Both slices
// hand every column in the same cycle (4 credits each, one hand-off per cycle
// while a credit is left), so the pass's first write cycle holds the
// hand-offs of two slices.
//   Pass 0 (ce) and pass 1 (ue, after the request was seen low): inj_once
//   set, inj_ecc_pre (01; 10 or 11) raised before the first hand-off and held
//   to the end of the pass. Expected: one inj_done_pre; events of the class
//   only from column 0's units (0, r), address {slice 0 (the lowest lane), 0,
//   RAM 4r, word 0}: 0x000 and 0x080; none of the other class, none later
//   (later hand-offs, pool-state and chunk writes are clean); after the pass
//   MBIST reads buffer 0 (column 0) of both slices, all 8 words with code bit
//   0 (or bits 0 and 1) inverted, and buffers 1..3 as clean codewords.
//   Pass 2: inj_once clear, no request: no event, no inj_done_pre, clean
//   buffers.
//   Pass 3: inj_once clear, 01 held over the pass: every write cycle is
//   corrupted: the 4 hand-off cycles and the 8 units' pool-state or chunk
//   writes (one per cycle, after the hand-offs): 12 inj_done_pre; PRE_CE of
//   every unit, {0, RAM 4r, word n} for column n, and of both chunks (0x100
//   + e, 0x100 + e + 1 mod 32: consecutive entries); pool-state events
//   (0x140) allowed (forwarding decides), no
//   PRE_UE; all buffers corrupted.
//   Passes 4 to 10: probes of a 16-column pass (hand-offs overlapping the
//   activation partition's writes), each slice idle 0 to 5 cycles, or the
//   first hand-off's distance to the first pact write plus one, after each
//   hand-off; passes 11 to 14: ONCE raised so that the first write cycle it
//   meets holds a hand-off and a pact write (a chunk where one fits; ce, then
//   ue), a hand-off followed by a pact write, a pact write followed by a
//   hand-off (section ONCE at a chosen cycle below); pass 15 as pass 2.
//   Then MBIST of the chunk FIFO and the pool state through the activation
//   partition's bus copies, at their read latency (mbist_pact below).
// the activation partition's wr_cycle, the crossing observed by the ONCE passes
`ifndef LSN_TB_SIDE_WR_CYCLE
`define LSN_TB_SIDE_WR_CYCLE dut.u_part_pact.wr_cycle
`endif
// the unit link (valid, and the tag's last bit: {pass_end, row_end, cnt, last, first, g})
`ifndef LSN_TB_SIDE_UX_VALID
`define LSN_TB_SIDE_UX_VALID dut.u_part_pact.ux_valid
`define LSN_TB_SIDE_UX_LAST dut.u_part_pact.ux_tag[LSN_C_W+2]
`endif
module tb_pre_side;
  `include "lsn_defs.vh"
  `include "secded_ref.svh"

  localparam int C = LSN_C;
  localparam int HW = 16 * LSN_HAND_W;
  localparam int EAW = LSN_C_W + 9;
  localparam int NCOL = 4;
  localparam int CREDITS = 4;
  localparam int MB_PRE = LSN_MB_ID_PRE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  logic [LC_W-1:0] layer_cfg = '0;
  logic [PC_W-1:0] pass_cfg = '0;
  logic layer_start = 1'b0;
  logic pass_start = 1'b0;
  logic flush = 1'b0;
  logic [C-1:0] hand_valid = '0;
  logic [C*HW-1:0] hand_data = '0;
  logic [C-1:0] credit_ret;
  logic pre_pass_done, pre_idle;
  logic wd_valid, wd_last;
  logic [127:0] wd_words;
  logic [  3:0] wd_count;
  logic pre_ce_ev, pre_ue_ev;
  logic [EAW-1:0] pre_ce_addr, pre_ue_addr;
  logic [1:0] inj_ecc_pre = 2'b00;
  logic inj_done_pre;
  logic inj_once = 1'b0;
  logic mbist_en = 1'b0;
  logic mbist_we = 1'b0;
  logic [143:0] mbist_wdata = '0;
  logic [7:0] mbist_id = '0;
  logic [15:0] mbist_addr = '0;
  logic [143:0] mbist_rdata;
  // outputs of the kernel path, not checked
  logic kd_ready, kd_stop, kl_pass_done, kf_ev, bias_par_ev, inj_par_done_bias;
  logic stall_output, stall_kernel, pre_progress;
  logic [C-1:0] slc_kw_valid, slc_kwr_half, slc_kl_pass_done;
  logic [C*LSN_C_W-1:0] slc_kw_slice;
  logic [C*16-1:0] slc_kw_be;
  logic [C*LSN_KB_AW-1:0] slc_kw_addr;
  logic [C*256-1:0] slc_kw_data;
  logic [31:0] kl_kernel_crc, kl_kend;
  logic [39:0] kf_addr;
  logic [LSN_C_W+5-1:0] bias_par_addr;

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
      .kd_ready         (kd_ready),
      .kd_data          ('0),
      .kd_last          (1'b0),
      .kd_gen           (1'b0),
      .kd_clr           (1'b0),
      .kd_stop          (kd_stop),
      .wd_valid         (wd_valid),
      .wd_ready         (1'b1),
      .wd_words         (wd_words),
      .wd_count         (wd_count),
      .wd_last          (wd_last),
      .slc_kw_valid     (slc_kw_valid),
      .slc_kw_slice     (slc_kw_slice),
      .slc_kw_be        (slc_kw_be),
      .slc_kw_addr      (slc_kw_addr),
      .slc_kwr_half     (slc_kwr_half),
      .slc_kw_data      (slc_kw_data),
      .slc_kl_pass_done (slc_kl_pass_done),
      .slc_hand_valid   (hand_valid),
      .slc_hand_data    (hand_data),
      .slc_credit_ret   (credit_ret),
      .kl_pass_done     (kl_pass_done),
      .pre_pass_done    (pre_pass_done),
      .kl_kernel_crc    (kl_kernel_crc),
      .kl_kend          (kl_kend),
      .pre_idle         (pre_idle),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .inj_par_bias     (1'b0),
      .inj_par_done_bias(inj_par_done_bias),
      .par_once         (1'b0),
      .pre_ce_ev        (pre_ce_ev),
      .pre_ce_addr      (pre_ce_addr),
      .pre_ue_ev        (pre_ue_ev),
      .pre_ue_addr      (pre_ue_addr),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .inj_once         (inj_once),
      .scan_en          (1'b0),
      // the block's MBIST port (the column and reduction partitions' own
      // copies) and the host side's copy (the kernel loader's) carry the same
      // request: the port's is a cycle earlier in the block, here a cycle later
      // (the read below ORs the whole latency window)
      .mb_port          ({mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en}),
      .mb_port_enable   (1'b1),
      .mbist_en         (mbist_en),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (mbist_rdata),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel),
      .pre_progress     (pre_progress)
  );

  int errors = 0;
  int cur_pass = -1;
  task automatic err(input string msg);
    errors++;
    if (errors <= 12) $display("ERROR cycle %0d pass %0d: %s", cyc, cur_pass, msg);
  endtask

  // ---------------------------------------------------------------- slice models
  localparam logic [C-1:0] ACT = C'(2'b11);  // K = 2, Np' = 16: slices 0 and 1
  int ncol = NCOL;  // columns of the pass (WCV; HCV = 2 row pairs, one stored row)
  int hand_gap = 0;  // idle cycles of a slice after each of its hand-offs
  int wait_s[C];
  logic hand_go = 1'b0;
  int cred[C];
  int col_idx[C];
  int n_wr_pairs = 0;  // hand-off cycles of both slices
  always @(posedge clk) begin
    logic [C-1:0] hv;
    hv = '0;
    if (!rst_n || pass_start) begin
      for (int s = 0; s < C; s++) begin
        cred[s] = CREDITS;
        col_idx[s] = 0;
        wait_s[s] = 0;
      end
    end else begin
      for (int s = 0; s < C; s++) if (credit_ret[s]) cred[s]++;
      if (credit_ret != '0 && credit_ret != ACT) err($sformatf("credit_ret %b", credit_ret));
      for (int s = 0; s < C; s++) begin
        if (hand_go && ACT[s] && col_idx[s] < ncol && cred[s] > 0 && wait_s[s] == 0) begin
          hv[s] = 1'b1;
          col_idx[s]++;
          cred[s]--;
          wait_s[s] = hand_gap;
        end else if (wait_s[s] > 0) begin
          wait_s[s]--;
        end
        for (int k = 0; k < HW / 32; k++) hand_data[HW*s+32*k+:32] <= $urandom;
      end
    end
    if (hv == ACT) n_wr_pairs++;
    hand_valid <= hv;
  end

  // ---------------------------------------------------------------- monitor
  int n_done, n_last;
  longint ce_q[$], ue_q[$];
  always @(posedge clk) begin
    if (rst_n) begin
      if (inj_done_pre) n_done++;
      if (wd_valid && wd_last) n_last++;
      if (pre_ce_ev) ce_q.push_back(longint'(pre_ce_addr));
      if (pre_ue_ev) ue_q.push_back(longint'(pre_ue_addr));
    end
  end

  // the word read: the OR of mbist_rdata over the read latency
  task automatic mb_read(input int id, input int a, output logic [143:0] v);
    @(negedge clk);
    mbist_en   = 1'b1;
    mbist_id   = 8'(id);
    mbist_addr = 16'(a);
    @(negedge clk);
    mbist_en = 1'b0;
    mbist_id = '0;
    v = '0;
    repeat (LSN_MBIST_RD_LAT + 2) begin
      v = v | mbist_rdata;
      @(negedge clk);
    end
  endtask

  task automatic check_buffers(input logic [1:0] req);
    logic [143:0] v;
    logic [255:0] cw;
    logic [136:0] f;
    for (int s = 0; s < 2; s++)
      for (int b = 0; b < NCOL; b++)
        for (int r = 0; r < 2; r++)
          for (int k = 0; k < 4; k++) begin
            mb_read(MB_PRE + s, (r << 7) | (k << 5) | b, v);
            f = '0;
            if (b == 0 && req != 2'b00) f = req[1] ? 137'h3 : 137'h1;
            cw = secded_ref_encode({128'b0, v[127:0] ^ f[127:0]}, 128);
            if (v[143:137] !== '0 || (v[136:0] ^ f) !== cw[136:0])
              err($sformatf(
                  "slice %0d buffer %0d RAM (0,%0d,%0d): %h is not a clean codeword %s %h",
                  s,
                  b,
                  r,
                  k,
                  v,
                  "after the XOR with",
                  f
                  ));
          end
  endtask

  // configuration and pass_start of a pass of ncol columns; the counters cleared
  task automatic start_pass(input int p);
    cur_pass = p;
    @(negedge clk);
    layer_cfg = '0;
    layer_cfg[LC_CLOG2+:LC_CLOG2_W] = 1;
    layer_cfg[LC_NP_M1+:LC_NP_M1_W] = 15;
    layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W] = 15;
    layer_cfg[LC_SHIFT+:LC_SHIFT_W] = 4;
    layer_cfg[LC_POOL] = 1'b1;
    layer_cfg[LC_HCV_M1+:LC_HCV_M1_W] = 1;
    layer_cfg[LC_WCV_M1+:LC_WCV_M1_W] = LC_WCV_M1_W'(ncol - 1);
    layer_cfg[LC_HO_M1+:LC_HO_M1_W] = 0;
    layer_cfg[LC_WO_M1+:LC_WO_M1_W] = LC_WO_M1_W'(ncol / 2 - 1);
    layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W] = 0;
    pass_cfg = '0;
    pass_cfg[PC_NP_M1+:PC_NP_M1_W] = 15;
    pass_cfg[PC_OSEG+:PC_OSEG_W] = PC_OSEG_W'((ncol / 2 * 16 + 15) / 16);
    pass_cfg[PC_FIRST] = 1'b1;
    layer_start = 1'b1;
    pass_start = 1'b1;
    @(negedge clk);
    layer_start = 1'b0;
    pass_start = 1'b0;
    n_done = 0;
    n_last = 0;
    n_wr_pairs = 0;
    ce_q.delete();
    ue_q.delete();
  endtask

  task automatic run_pass(input int p, input logic once, input logic [1:0] req);
    int t0;
    longint exp[$];
    start_pass(p);
    repeat (5) @(negedge clk);
    inj_once = once;
    inj_ecc_pre = req;
    repeat (3) @(negedge clk);
    hand_go = 1'b1;
    t0 = cyc;
    while (!pre_pass_done && cyc - t0 < 5000) @(negedge clk);
    if (!pre_pass_done) err("time-out: no pre_pass_done");
    repeat (10) @(negedge clk);
    hand_go = 1'b0;
    inj_ecc_pre = 2'b00;
    repeat (5) @(negedge clk);
    if (n_last != 1) err($sformatf("%0d wd_last bundles", n_last));
    if (n_wr_pairs < 1) err("no cycle with hand-offs of both slices");
    if (!once && req != 2'b00) begin
      check_all(req);
      return;
    end
    if (n_done != (req != 2'b00 ? 1 : 0))
      err($sformatf("%0d inj_done_pre pulses, expected %0d", n_done, req != 2'b00 ? 1 : 0));
    if (req != 2'b00) begin
      exp.push_back(64'h000);
      exp.push_back(64'h080);
    end
    if (req[1]) begin
      cmp("PRE_UE", ue_q, exp);
      exp.delete();
      cmp("PRE_CE", ce_q, exp);
    end else begin
      cmp("PRE_CE", ce_q, exp);
      exp.delete();
      cmp("PRE_UE", ue_q, exp);
    end
    check_buffers(req);
    $display("pass %0d: inj_once %b request %b: %0d inj_done_pre, %0d PRE_CE, %0d PRE_UE", p, once,
             req, n_done, ce_q.size(), ue_q.size());
  endtask

  // pass without ONCE: every write cycle of the pass corrupted
  task automatic check_all(input logic [1:0] req);
    longint cb[$], ck[$], e_cb[$], e_ck[$];
    if (n_done != NCOL + 2 * NCOL)
      err($sformatf(
          "%0d inj_done_pre pulses without ONCE, expected %0d write cycles", n_done, 3 * NCOL));
    foreach (ce_q[i]) begin
      if (ce_q[i][8] == 1'b0) cb.push_back(ce_q[i]);
      else if (ce_q[i][6] == 1'b0) ck.push_back(ce_q[i]);
      else if (ce_q[i] != 64'h140) err($sformatf("pool-state event address %03h", ce_q[i]));
    end
    for (int n = 0; n < NCOL; n++)
      for (int r = 0; r < 2; r++) e_cb.push_back(longint'((r << 7) | n));
    // the chunks of columns 1 and 3: two consecutive entries of the chunk FIFO
    // (its write pointer is not reset by pass_start)
    ck.sort();
    if (ck.size() == 2 && ck[0][4:0] == 5'(ck[1][4:0] + 1)) ck.reverse();
    e_ck.push_back(ck.size() != 0 ? (ck[0] & 64'h11F) : 64'h100);
    e_ck.push_back(64'h100 | ((e_ck[0] + 1) & 64'h1F));
    cmp("PRE_CE (column buffers)", cb, e_cb);
    cmp("PRE_CE (chunk FIFO)", ck, e_ck);
    e_ck.delete();
    cmp("PRE_UE", ue_q, e_ck);
    for (int s = 0; s < 2; s++)
      for (int b = 0; b < NCOL; b++)
        for (int r = 0; r < 2; r++)
          for (int k = 0; k < 4; k++) begin
            logic [143:0] v;
            logic [255:0] cw;
            mb_read(MB_PRE + s, (r << 7) | (k << 5) | b, v);
            cw = secded_ref_encode({128'b0, v[127:0] ^ 128'h1}, 128);
            if ((v[136:0] ^ 137'h1) !== cw[136:0])
              err($sformatf("slice %0d buffer %0d RAM (0,%0d,%0d): %h, not corrupted", s, b, r, k, v
                  ));
          end
    $display("pass %0d: no ONCE, request %b: %0d inj_done_pre, %0d PRE_CE, %0d PRE_UE", cur_pass,
             req, n_done, ce_q.size(), ue_q.size());
  endtask

  task automatic cmp(input string cls, input longint got[$], input longint exp[$]);
    longint g[$], e[$];
    g = got;
    e = exp;
    g.sort();
    e.sort();
    if (g.size() != e.size())
      err($sformatf("%0d %s events, expected %0d", g.size(), cls, e.size()));
    for (int i = 0; i < g.size() && i < e.size(); i++)
      if (g[i] != e[i]) err($sformatf("%s event address %03h, expected %03h", cls, g[i], e[i]));
  endtask


  // ---------------------------------------------------------------- ONCE at a chosen cycle
  // Passes of NCOL_X columns (K = 2, Np' = 16, POOL with row pairs: units (0, 0), (0, 1)
  // per column, a chunk for every odd column; the hand-offs of later columns overlap the
  // activation partition's pool-state and chunk writes). A probe pass without a request
  // records, per cycle after hand_go, the hand-offs (hand_valid) and the activation
  // partition's writes (wr_cycle, its crossing to the column partitions); the timing of
  // the next identical pass is the same. The request (ONCE) is then raised so that the
  // first write cycle it sees is the chosen one:
  //   kind 0: a cycle with a hand-off of both slices and a pact write;
  //   kind 1: a hand-off only, followed by a pact write only in the next cycle;
  //   kind 2: a pact write only, followed by a hand-off only in the next cycle.
  // Expected (PRE page, Injection; partitions page, PRE side, Injection with ONCE): one
  // inj_done_pre, one cycle after the chosen cycle; the words of that cycle only: a
  // corrupted hand-off of column n gives one event per unit of the column, {slice 0, RAM
  // 4r, word n mod 4} (r = 0, 1), and leaves buffer n mod 4 of both slices corrupted if
  // no later column rewrote it (n >= NCOL_X - 4), else clean; a corrupted chunk gives
  // exactly one event of the chunk FIFO (0x100 + entry), a corrupted pool-state word at
  // most one (0x140, or none when its reader takes the forwarded state); no event of
  // the other class, none of anything written later.
  localparam int NCOL_X = 16;
  localparam int MAXR = 400;
  // probes with hand_gap 0..5, and one with hand_gap L + 1 for the distance L from the first
  // hand-off to the first pact write in probe 0 (a hand-off then falls in the cycle after the
  // pact writes of an earlier column): hand-offs at other phases of the writes
  localparam int NGAP = 7;
  int probe_gap[NGAP];
  bit probe_hv[NGAP][MAXR];
  bit probe_wr[NGAP][MAXR];
  bit probe_ck[NGAP][MAXR];  // the pact write is a chunk (its unit crossed with last)
  int probe_col[NGAP][MAXR];  // column handed in that cycle, -1 if none
  wire side_ux_last = `LSN_TB_SIDE_UX_VALID && `LSN_TB_SIDE_UX_LAST;

  // the activation partition's wr_cycle (a crossing of lsn_part_preside)
  wire side_wr_cycle = `LSN_TB_SIDE_WR_CYCLE;

  // units with last on the unit link in the last three cycles (their pact write comes in the
  // third cycle after: partitions page, PRE side, Latency)
  logic [2:0] ux_last_q = '0;
  always @(posedge clk) ux_last_q <= {ux_last_q[1:0], side_ux_last};

  task automatic probe_pass(input int p, input int g);
    int t_go, ncols_seen;
    string pat;
    ncol = NCOL_X;
    hand_gap = probe_gap[g];
    start_pass(p);
    repeat (8) @(negedge clk);
    for (int r = 0; r < MAXR; r++) begin
      probe_hv[g][r]  = 1'b0;
      probe_wr[g][r]  = 1'b0;
      probe_ck[g][r]  = 1'b0;
      probe_col[g][r] = -1;
    end
    hand_go = 1'b1;
    t_go = cyc;
    ncols_seen = 0;
    pat = "";
    while (!pre_pass_done && cyc - t_go < MAXR) begin
      @(posedge clk);
      // the values of the cycle that ends at this edge
      if (cyc - t_go >= 0 && cyc - t_go < MAXR) begin
        probe_hv[g][cyc-t_go] = hand_valid != '0;
        probe_wr[g][cyc-t_go] = side_wr_cycle;
        if (hand_valid != '0) begin
          if (hand_valid != ACT) err($sformatf("probe: hand_valid %b", hand_valid));
          probe_col[g][cyc-t_go] = ncols_seen;
          ncols_seen++;
        end
        if (cyc - t_go >= 3) probe_ck[g][cyc-t_go] = side_wr_cycle && ux_last_q[2];
        pat = {pat, hand_valid != '0 ? (side_wr_cycle ? "X" : "H") : (side_wr_cycle ? "W" : ".")};
      end
      @(negedge clk);
    end
    if (!pre_pass_done) err("probe pass: time-out");
    repeat (10) @(negedge clk);
    hand_go  = 1'b0;
    hand_gap = 0;
    if (ncols_seen != NCOL_X) err($sformatf("probe pass: %0d columns handed", ncols_seen));
    $display("pass %0d: probe, hand-off gap %0d: %0d columns, %0d cycles: %s", p, probe_gap[g],
             ncols_seen, cyc - t_go, pat);
  endtask


  // the first (gap, cycle) of the probes that fits kind k (after the first four columns);
  // kinds 0 and 2 take a chunk write where one fits, else a pool-state write
  task automatic pick_cycle(input int k, output int g_o, output int r_o);
    g_o = -1;
    r_o = -1;
    for (int pass = 0; pass < 2 && r_o < 0; pass++)
      for (int g = 0; g < NGAP && r_o < 0; g++)
        for (int r = 1; r + 1 < MAXR && r_o < 0; r++) begin
          if (probe_col[g][r] >= 0 && probe_col[g][r] < 4) continue;
          if (k == 0 && probe_hv[g][r] && probe_wr[g][r] && (probe_ck[g][r] || pass == 1)) begin
            g_o = g;
            r_o = r;
          end
          if (pass == 0 && k == 1 && probe_hv[g][r] && !probe_wr[g][r] && !probe_hv[g][r+1] &&
          probe_wr[g][r+1]) begin
            g_o = g;
            r_o = r;
          end
          if (k == 2 && !probe_hv[g][r] && probe_wr[g][r] && probe_hv[g][r+1] &&
          !probe_wr[g][r+1] && (probe_ck[g][r] || pass == 1)) begin
            g_o = g;
            r_o = r;
          end
        end
  endtask

  task automatic once_pass(input int p, input int k, input logic [1:0] req);
    int t_go, r, g, n, t_done_exp, t_done_got;
    string wkind, cls;
    longint cb[$], ck[$], ps[$], other[$], e_cb[$], q[$];
    pick_cycle(k, g, r);
    if (r < 0) begin
      err($sformatf("no cycle of kind %0d in the probes: the case cannot run", k));
      return;
    end
    n = probe_col[g][r];
    if (k == 2) n = -1;  // the hand-off is in the next cycle, clean
    ncol = NCOL_X;
    hand_gap = probe_gap[g];
    start_pass(p);
    inj_once = 1'b1;
    repeat (8) @(negedge clk);
    hand_go = 1'b1;
    t_go = cyc;
    t_done_got = -1;
    // raise the request between the edge that ends cycle r-1 and the one that ends cycle r
    while (cyc - t_go < r) @(negedge clk);
    inj_ecc_pre = req;
    t_done_exp  = t_go + r + 1;
    while (!pre_pass_done && cyc - t_go < MAXR) begin
      @(posedge clk);
      if (inj_done_pre && t_done_got < 0) t_done_got = cyc;
      if ((hand_valid != '0) != probe_hv[g][cyc-t_go] || side_wr_cycle != probe_wr[g][cyc-t_go])
        err($sformatf(
            "cycle %0d after hand_go: the write cycles differ from the probe's", cyc - t_go));
      @(negedge clk);
    end
    if (!pre_pass_done) err("ONCE pass: time-out");
    repeat (10) @(negedge clk);
    hand_go = 1'b0;
    inj_ecc_pre = 2'b00;
    repeat (5) @(negedge clk);
    if (n_done != 1) err($sformatf("kind %0d: %0d inj_done_pre pulses, expected 1", k, n_done));
    if (t_done_got != t_done_exp)
      err($sformatf(
          "kind %0d: inj_done_pre at %0d, expected %0d (the cycle after the chosen one)",
          k,
          t_done_got - t_go,
          t_done_exp - t_go
          ));
    q = req[1] ? ue_q : ce_q;
    foreach (q[i]) begin
      if (q[i][8] == 1'b0) cb.push_back(q[i]);
      else if (q[i][6] == 1'b0) ck.push_back(q[i]);
      else if (q[i] == 64'h140) ps.push_back(q[i]);
      else other.push_back(q[i]);
    end
    if (n >= 0) begin
      e_cb.push_back(longint'(n % 4));
      e_cb.push_back(longint'(128 | (n % 4)));
    end
    cmp(req[1] ? "PRE_UE (column buffers)" : "PRE_CE (column buffers)", cb, e_cb);
    if (k == 1 && (ck.size() != 0 || ps.size() != 0))
      err($sformatf(
          "kind 1: %0d chunk and %0d pool-state events from a clean write", ck.size(), ps.size()));
    if (k != 1 && probe_ck[g][r] && (ck.size() != 1 || ps.size() != 0))
      err($sformatf(
          "kind %0d: %0d chunk and %0d pool-state events, the corrupted chunk's one",
          k,
          ck.size(),
          ps.size()
          ));
    if (k != 1 && !probe_ck[g][r] && ck.size() != 0)
      err($sformatf("kind %0d: %0d chunk events from a pool-state write", k, ck.size()));
    if (k != 1 && ck.size() + ps.size() > 1)
      err($sformatf(
          "kind %0d: %0d chunk and %0d pool-state events, at most one expected",
          k,
          ck.size(),
          ps.size()
          ));
    if (other.size() != 0)
      err($sformatf("event address %03h outside the expected classes", other[0]));
    if ((req[1] ? ce_q.size() : ue_q.size()) != 0)
      err($sformatf("kind %0d: %0d events of the other class", k, req[1] ? ce_q.size() : ue_q.size()
          ));
    if (k != 1 && ck.size() == 0 && ps.size() == 0)
      $display("pass %0d: kind %0d: the corrupted pact word was a pool state read forwarded", p, k);
    // buffers: column n's corrupted unless a later column rewrote it
    for (int s = 0; s < 2; s++)
      for (int b = 0; b < 4; b++)
        for (int rr = 0; rr < 2; rr++)
          for (int kk = 0; kk < 4; kk++) begin
            logic [143:0] v;
            logic [255:0] cw;
            logic [136:0] f;
            mb_read(MB_PRE + s, (rr << 7) | (kk << 5) | b, v);
            f = '0;
            if (n >= NCOL_X - 4 && b == n % 4) f = req[1] ? 137'h3 : 137'h1;
            cw = secded_ref_encode({128'b0, v[127:0] ^ f[127:0]}, 128);
            if (v[143:137] !== '0 || (v[136:0] ^ f) !== cw[136:0])
              err($sformatf(
                  "kind %0d: slice %0d buffer %0d RAM (0,%0d,%0d): %h, expected %s",
                  k,
                  s,
                  b,
                  rr,
                  kk,
                  v,
                  f != '0 ? "corrupted" : "clean"
                  ));
          end
    wkind = probe_ck[g][r] ? "chunk" : "pool-state or no";
    cls   = req[1] ? "PRE_UE" : "PRE_CE";
    $display("pass %0d: ONCE kind %0d, hand-off gap %0d, cycle %0d (column %0d, %s write): %0d %s",
             p, k, probe_gap[g], r, probe_col[g][r], wkind, n_done,
             $sformatf("inj_done_pre, %0d %s events", q.size(), cls));
    inj_once = 1'b0;
    hand_gap = 0;
  endtask

  // ---------------------------------------------------------------- pact's MBIST copies
  // MBIST of the chunk FIFO (LSN_MB_ID_PRE + 8: [5] half, [4:0] word) and the pool state
  // (+ 10) through the activation partition's bus copies and read-data register
  // (partitions page, PRE side, MBIST; MBIST bus copies): a raw word written at the block's
  // port in cycle T is done at the end of T+1; a read presented in cycle T reaches pact's
  // read-data register, the PRE side's mbist_rdata, in T+3 (the host side's register makes
  // the block's T + LSN_MBIST_RD_LAT): the word exactly then, zero in the cycles around.
  localparam int SIDE_MB_LAT = LSN_MBIST_RD_LAT - 1;

  task automatic mbist_pact();
    logic [143:0] w[2][2][4];
    int ids[2];
    int words[4];
    ids   = '{MB_PRE + 8, MB_PRE + 10};
    words = '{0, 5, 17, 31};
    for (int i = 0; i < 2; i++)
      for (int h = 0; h < 2; h++)
        for (int k = 0; k < 4; k++) begin
          w[i][h][k] = {$urandom, $urandom, $urandom, $urandom, $urandom};
          // raw words: 137 bits, 144 for the chunk FIFO's half 1 (PRE page, Storage)
          if (!(i == 0 && h == 1)) w[i][h][k][143:137] = '0;
          @(negedge clk);
          mbist_en = 1'b1;
          mbist_we = 1'b1;
          mbist_id = 8'(ids[i]);
          mbist_addr = 16'((h << 5) | words[k]);
          mbist_wdata = w[i][h][k];
          @(negedge clk);
          mbist_en = 1'b0;
          mbist_we = 1'b0;
          mbist_wdata = '0;
        end
    repeat (4) @(negedge clk);
    for (int i = 0; i < 2; i++)
      for (int h = 0; h < 2; h++)
        for (int k = 0; k < 4; k++) begin
          @(negedge clk);
          mbist_en   = 1'b1;
          mbist_id   = 8'(ids[i]);
          mbist_addr = 16'((h << 5) | words[k]);
          for (int t = 1; t <= SIDE_MB_LAT + 1; t++) begin
            @(negedge clk);
            mbist_en = 1'b0;
            mbist_id = '0;
            if (t == SIDE_MB_LAT && mbist_rdata !== w[i][h][k])
              err($sformatf(
                  "MBIST id %02h address %02h: read %h at the latency, wrote %h",
                  ids[i],
                  (h << 5) | words[k],
                  mbist_rdata,
                  w[i][h][k]
                  ));
            if (t != SIDE_MB_LAT && mbist_rdata !== '0)
              err($sformatf(
                  "MBIST id %02h: read data %h %0d cycles after the read", ids[i], mbist_rdata, t));
          end
        end
    $display("MBIST of the chunk FIFO and the pool state: 16 words written and read back");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("name=%s", name)) name = "tb_pre_side";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    run_pass(0, 1'b1, 2'b01);
    run_pass(1, 1'b1, ($urandom % 2 != 0) ? 2'b10 : 2'b11);
    run_pass(2, 1'b0, 2'b00);
    run_pass(3, 1'b0, 2'b01);
    for (int g = 0; g < NGAP; g++) begin
      if (g < NGAP - 1) begin
        probe_gap[g] = g;
      end else begin
        int fh, fw;
        fh = -1;
        fw = -1;
        for (int r = 0; r < MAXR; r++) begin
          if (fh < 0 && probe_hv[0][r]) fh = r;
          if (fw < 0 && probe_wr[0][r]) fw = r;
        end
        probe_gap[g] = (fh >= 0 && fw > fh) ? fw - fh + 1 : 0;
      end
      probe_pass(4 + g, g);
    end
    once_pass(4 + NGAP, 0, 2'b01);
    once_pass(5 + NGAP, 1, 2'b01);
    once_pass(6 + NGAP, 2, 2'b01);
    once_pass(7 + NGAP, 0, ($urandom % 2 != 0) ? 2'b10 : 2'b11);
    ncol = NCOL;
    run_pass(8 + NGAP, 1'b0, 2'b00);
    mbist_pact();
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors (first ones above)", name, errors);
    $finish;
  end
endmodule
