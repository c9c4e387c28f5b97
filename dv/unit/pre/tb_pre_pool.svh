// --------------------------------------------------------------------------
// tb_pre_pool.svh: pool-state RAM cases of tb_pre (the PRE page: Pool state,
// Storage, Pipeline, Error behaviour, Error addresses, Injection). Included
// by tb_pre_ecc.svh; +ecc=<scenario> on the case pool_ecc. A scenario applies
// to every pool pass of the case whose stripe 0 has row pairs (R = 2) and
// WCV >= 2; every other pass must raise no ECC event. Units of a column come
// g = 0..G-1 and, for each g, r = 0 then 1 (the PRE page, Pool state), so
// unit (g, 1) reads the state of (g, 0) one cycle after it, forwarded, for
// every G = ceil(Np'/16). In an applied pass the slices
// hand column 0 only (even: its units start windows and write the state, no
// chunk), then:
//   pool_mb_ce, pool_mb_ue  20 cycles after column 0's credit_ret (its last
//       pool-state write is LV+9 cycles after its last unit), MBIST reads
//       both halves of every group g < G (each a clean SEC-DED codeword
//       {p, c[7:0], data}) and writes back, for every g, half 0, half 1 or
//       both (random) with one random bit (ce) or two (ue) inverted in each;
//       the slices go on. Column 1 (odd: no unit starts a window) reads word
//       g with its unit (g, 0) long after the write (no forwarding): G events
//       of the class, addresses 0x140 + 32h + g (h = 0 when both halves
//       fail); no event of the other class; ce: words exact.
//       In INT8 passes pool_mb_ue takes the two bits from bits 6:0 of the
//       pixels and the check bits (the uncorrected pixels stay INT8 values).
//   pool_mb_ue8  pool_mb_ue on the INT8 passes only, one random group and
//       half, pixels 0 and 1 of the half made 16384 or more: the uncorrected
//       state passes the max into the chunk (the PRE page, Error behaviour:
//       data pass uncorrected, so the chunk may lie outside the INT8 range).
//       Expected: one PRE_UE as in pool_mb_ue, and the bound checker's INT8
//       range property on chunk pixels quiet after the uncorrectable read.
//   pool_inj_ce, pool_inj_ue  inj_ecc (01, or 10/11) raised in the cycle after
//       column 0's last hand-off and held (no ONCE) until column 0's G*R
//       pool-state writes are done: inj_ecc_done high in exactly G*R cycles,
//       none with a hand-off; MBIST then reads both halves of every g < G as
//       codewords with code bit 0 (ce) or code bits 0 and 1 (ue) inverted.
//       Column 0's units (g, 1) take the state of (g, 0) forwarded (written
//       one cycle before): no event; column 1's units (g, 0)
//       read the corrupted words: G events of the class, addresses 0x140 + g
//       (half 0 before half 1); ce: words exact.
//   pool_once_ce, pool_once_ue  as pool_inj, but the request is dropped after
//       the first inj_ecc_done (ONCE): only the first pool-state write, of
//       column 0's first unit (0, 0), is corrupted; its reader (0, 1) takes
//       the state forwarded and writes word 0 again: no event in the pass,
//       every word g < G clean after column 0, words exact in both classes.
// Event timing in every scenario: a read by a unit issued in cycle t is
// decoded in s8+LV (the PRE page, Pipeline, with the activation partition's
// receiving register) and gives its event 2 cycles later, t+LV+10; column
// 1's units are issued in the GR cycles before its credit_ret t1, so each
// event lies in t1 - GR + LV + 10 .. t1 + LV + 9.
// --------------------------------------------------------------------------
localparam int LV = $clog2(C);
localparam logic [39:0] PS_ADDR = 40'h140;  // pool-state class: bit 8, RAM 2 + half
localparam int PS_GAP = 20;  // cycles from column 0's credit_ret to the MBIST access

int ps_cr_n = 0;  // credit_ret cycles of the pass
int ps_t_cr1 = -1;  // column 1's credit_ret
int ps_done_hand = 0;  // inj_ecc_done cycles with a hand-off
longint ps_exp_addr[$];  // expected event addresses of the pass

function automatic bit scn_pool();
  return ecc_scn == "pool_mb_ce" || ecc_scn == "pool_mb_ue" || ecc_scn == "pool_mb_ue8" ||
      ecc_scn == "pool_inj_ce" ||
      ecc_scn == "pool_inj_ue" || ecc_scn == "pool_once_ce" || ecc_scn == "pool_once_ue";
endfunction

function automatic bit scn_pool_ue();
  return ecc_scn == "pool_mb_ue" || ecc_scn == "pool_mb_ue8" || ecc_scn == "pool_inj_ue" ||
      ecc_scn == "pool_once_ue";
endfunction

function automatic bit scn_pool_inj();
  return ecc_scn == "pool_inj_ce" || ecc_scn == "pool_inj_ue" || ecc_scn == "pool_once_ce" ||
      ecc_scn == "pool_once_ue";
endfunction

function automatic bit scn_pool_once();
  return ecc_scn == "pool_once_ce" || ecc_scn == "pool_once_ue";
endfunction

function automatic int ps_g(input int p);  // unit groups per conv row
  return (pv[p][1] + 15) / 16;
endfunction

function automatic int ps_r0(input int p);  // rows of stripe 0's units
  return (pv[p][4] != 0 && pv[p][6] >= 2) ? 2 : 1;
endfunction

// the pass gets the scenario
function automatic bit ps_applies(input int p);
  if (!scn_pool() || pv[p][4] == 0 || ps_r0(p) != 2 || pv[p][7] < 2) return 1'b0;
  if (ecc_scn == "pool_mb_ue8" && pv[p][23] == 0) return 1'b0;
  return 1'b1;
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (credit_ret != '0) begin
      ps_cr_n++;
      if (ps_cr_n == 2) ps_t_cr1 = cyc;
    end
    if (inj_ecc_done && hand_valid != '0) ps_done_hand++;
  end
end

task automatic pool_before_hand(input int p);
  ps_cr_n = 0;
  ps_t_cr1 = -1;
  ps_done_hand = 0;
  if (!ps_applies(p)) return;
  hand_limit = 1;
  skip_words = scn_pool_ue() && !scn_pool_once();
endtask

// pool-state word read by MBIST: the word XOR flip must be a clean SEC-DED
// codeword of the page's layout {p, c[7:0], data}
task automatic ps_check_word(input int g, input int h, input logic [143:0] flip, input string what);
  logic [143:0] v;
  logic [255:0] d, cw;
  mb_read(MB_PRE + 10, (h << 5) | g, v);
  d  = {128'b0, v[127:0] ^ flip[127:0]};
  cw = secded_ref_encode(d, 128);
  if ({v[143:137], v[136:0] ^ flip[136:0]} !== {7'b0, cw[136:0]})
    err($sformatf(
        "%s: pool state group %0d half %0d: MBIST word %h is not a clean codeword %s %h",
        what,
        g,
        h,
        v,
        "after the XOR with",
        flip
        ));
endtask

task automatic ps_wait(input string what, input int lim, ref int n);
  @(negedge clk);
  if (++n > lim) err($sformatf("time-out waiting for %s", what));
endtask

task automatic pool_during_pass(input int p);
  int n, gsel, hsel, nexp;
  logic [1:0] req;
  if (!ps_applies(p)) return;
  nexp = ps_g(p) * 2;  // column 0's pool-state writes: G units, rows 0 and 1
  if (scn_pool_inj()) begin
    // the cycle after column 0's last hand-off: no hand-off is left, the first
    // pool-state write is LV+8 cycles after the first unit
    n = 0;
    while (n <= 20000) begin
      bit all;
      all = 1'b1;
      for (int s = 0; s < C; s++) if (cur_act[s] && col_idx[s] < 1) all = 1'b0;
      if (all && hand_valid == '0) break;
      ps_wait("column 0's hand-offs", 20000, n);
    end
    req = (ecc_scn == "pool_inj_ce" || ecc_scn == "pool_once_ce") ? 2'b01 : ue_req();
    inj_hold = !scn_pool_once();
    inj_ecc = req;
    $display("%s: pass %0d: inj_ecc %b after column 0's hand-offs (%s)", name, p, req,
             inj_hold ? "held" : "ONCE");
    n = 0;
    while (n_ecc_done - n_done0 < (inj_hold ? nexp : 1) && n <= 2000)
    ps_wait("the pool-state writes of column 0", 2000, n);
    repeat (PS_GAP) @(negedge clk);
    if (n_ecc_done - n_done0 != (inj_hold ? nexp : 1))
      err($sformatf(
          "%0d inj_ecc_done cycles, expected %0d (%s)",
          n_ecc_done - n_done0,
          inj_hold ? nexp : 1,
          inj_hold ? "column 0's pool-state writes" : "ONCE"
          ));
    if (ps_done_hand != 0) err($sformatf("%0d inj_ecc_done cycles with a hand-off", ps_done_hand));
    inj_ecc  = 2'b00;
    inj_hold = 1'b0;
  end
  n = 0;
  while (t_cr0 < 0 && n <= 20000) ps_wait("column 0's credit_ret", 20000, n);
  repeat (PS_GAP) @(negedge clk);
  for (int g = 0; g < ps_g(p); g++)
    for (int h = 0; h < 2; h++) begin
      logic [143:0] f;
      f = '0;
      if (scn_pool_inj() && !scn_pool_once()) f = scn_pool_ue() ? 144'h3 : 144'h1;
      ps_check_word(g, h, f, "after column 0");
    end
  ps_exp_addr.delete();
  if (ecc_scn == "pool_mb_ce" || ecc_scn == "pool_mb_ue") begin
    // every group: half 0, half 1 or both halves (then the event names half 0)
    for (int g = 0; g < ps_g(p); g++) begin
      int m;
      m = $urandom_range(0, 2);
      if (m != 1) ps_flip(p, g, 0);
      if (m != 0) ps_flip(p, g, 1);
      ps_exp_addr.push_back(PS_ADDR | 40'(32 * (m == 1) + g));
    end
  end
  if (ecc_scn == "pool_mb_ue8") begin
    gsel = $urandom_range(0, ps_g(p) - 1);
    hsel = $urandom_range(0, 1);
    ps_flip(p, gsel, hsel);
    ps_exp_addr.push_back(PS_ADDR | 40'(32 * hsel + gsel));
  end
  if (scn_pool_inj()) begin
    if (!scn_pool_once()) for (int g = 0; g < ps_g(p); g++) ps_exp_addr.push_back(PS_ADDR | 40'(g));
  end
  hand_limit = 1 << 30;
endtask

// pool_mb_*: one bit (ce) or two (ue) of half h of group g inverted by MBIST
task automatic ps_flip(input int p, input int g, input int h);
  int b0, b1;
  logic [143:0] v;
  b0 = $urandom_range(0, CBW - 1);
  b1 = (b0 + 1 + $urandom_range(0, CBW - 2)) % CBW;
  mb_read(MB_PRE + 10, (h << 5) | g, v);
  if (ecc_scn == "pool_mb_ue" && pv[p][23] != 0) begin
    // INT8: bits 6:0 of pixels or check bits, so that the uncorrected pixels
    // stay INT8 values (bits 15:7 equal)
    b0 = ps_bit8($urandom_range(0, 64));
    b1 = ps_bit8($urandom_range(0, 64));
    while (b1 == b0) b1 = ps_bit8($urandom_range(0, 64));
  end
  if (ecc_scn == "pool_mb_ue8") begin
    // INT8: pixels 0 and 1 of the half made 16384 or more (bit 14 set on a
    // non-negative pixel, bit 15 cleared on a negative one)
    b0 = v[15] ? 15 : 14;
    b1 = v[31] ? 31 : 30;
  end
  v[b0] = ~v[b0];
  if (ecc_scn != "pool_mb_ce") v[b1] = ~v[b1];
  mb_write(MB_PRE + 10, (h << 5) | g, v);
  $display("%s: pass %0d: pool state group %0d half %0d: bit %0d%s inverted by MBIST", name, p, g,
           h, b0, ecc_scn != "pool_mb_ce" ? $sformatf(" and %0d", b1) : "");
endtask

// bit i of 0..55: bit i mod 7 of pixel i / 7; 56..64: check and parity bits
function automatic int ps_bit8(input int i);
  return (i < 56) ? 16 * (i / 7) + (i % 7) : 128 + (i - 56);
endfunction

task automatic pool_after_pass(input int p);
  int tq [$];
  int gr;
  if (!ps_applies(p)) return;
  hand_limit = 1 << 30;
  tq = scn_pool_ue() ? ue_t : ce_t;
  if (scn_pool_ue()) begin
    cmp_events("PRE_UE", ue_q, ps_exp_addr);
    if (ce_q.size() != 0) err($sformatf("%0d PRE_CE events for a double error", ce_q.size()));
  end else begin
    cmp_events("PRE_CE", ce_q, ps_exp_addr);
    if (ue_q.size() != 0) err($sformatf("%0d PRE_UE events for a single error", ue_q.size()));
  end
  // column 1's units: GR cycles before its credit_ret (row pairs in stripe 0)
  gr = ps_g(p) * 2;
  if (ps_t_cr1 < 0 && tq.size() != 0) err("events, but no credit_ret of column 1");
  foreach (tq[i])
    if (tq[i] < ps_t_cr1 - gr + LV + 10 || tq[i] > ps_t_cr1 + LV + 9)
      err($sformatf(
          "pool-state event in cycle %0d: column 1 freed in %0d, window %0d..%0d",
          tq[i],
          ps_t_cr1,
          ps_t_cr1 - gr + LV + 10,
          ps_t_cr1 + LV + 9
          ));
  $display("%s: pass %0d: G=%0d, %0d PRE_CE, %0d PRE_UE events checked (%0d expected)", name, p,
           ps_g(p), ce_q.size(), ue_q.size(), ps_exp_addr.size());
  skip_words = 1'b0;
endtask

// --------------------------------------------------------------------------
// fwd_cover (case pool_fwd): the forwarding distances the stimulus reached.
// A column's units are issued in the GR cycles before its credit_ret, so in a
// pooled pass with G = 1 the first unit (0, 0) of an odd column x reads the
// state that the last unit of column x-1 wrote d = (its first issue) - (the
// last issue of column x-1) cycles before; d = 1 and 2 are the forwarded
// reads of the PRE page (Pool state), d >= 3 reads the RAM. Units (0, 1) read
// at d = 1 in every row-pair column. Required over the case: at least one
// read at d = 1 and one at d = 2 across columns.
// --------------------------------------------------------------------------
int fw_tcr[$];
int fw_d  [4];
always @(posedge clk) if (rst_n && credit_ret != '0) fw_tcr.push_back(cyc);

task automatic fwd_before_hand();
  fw_tcr.delete();
endtask

task automatic fwd_after_pass(input int p);
  int hcv, wcv, ho, wo, n, r_y, r_p;
  if (ecc_scn != "fwd_cover" || pv[p][4] == 0 || ps_g(p) != 1) return;
  hcv = pv[p][6];
  wcv = pv[p][7];
  ho  = pv[p][8];
  wo  = pv[p][9];
  if (fw_tcr.size() != cur_ncols) begin
    err($sformatf("fwd_cover: %0d credit_ret cycles for %0d columns", fw_tcr.size(), cur_ncols));
    return;
  end
  for (int y = 0; y < ho; y++) begin
    r_y = (2 * y + 1 < hcv) ? 2 : 1;
    for (int x = 1; x < wcv && x < 2 * wo; x += 2) begin
      int d;
      n = y * wcv + x;
      d = (fw_tcr[n] - r_y) - (fw_tcr[n-1] - 1);
      fw_d[(d>=3)?3 : (d<0?0 : d)]++;
    end
  end
  $display("%s: pass %0d: cross-column forwarding distances so far: d=1 %0d, d=2 %0d, d>=3 %0d",
           name, p, fw_d[1], fw_d[2], fw_d[3]);
endtask

task automatic fwd_final();
  if (ecc_scn != "fwd_cover") return;
  if (fw_d[0] != 0) err($sformatf("fwd_cover: %0d overlapping columns", fw_d[0]));
  if (fw_d[1] == 0 || fw_d[2] == 0)
    err($sformatf("fwd_cover: forwarding distances d=1 %0d, d=2 %0d: both needed", fw_d[1], fw_d[2]
        ));
endtask

// --------------------------------------------------------------------------
// ord_cb_ps (case pool_ecc, pass 0: K = 1, G = 1, row pairs): a column-buffer
// word and a pool-state word, both with a single error, decoded in one cycle
// (the PRE page, Error behaviour: one event per class, the address of the
// first in the order column buffers, chunk FIFO, pool state). The slices hand
// column 0 only; 20 cycles after its credit_ret MBIST inverts one bit of half
// 0 of pool-state word 0; then columns 1 .. c (c = 1 + (LV+5)/2) are handed
// as credits allow and inj_ecc = 01 is raised in the hand-off cycle of column
// c only (its 8 words). Column 1's unit (0, 0), issued in t, reads the pool
// word (decode in s8+LV, t+LV+8); column c's unit (0, u), u = (LV+5) mod 2,
// issued in t+LV+5, reads the corrupted words of its row u (decode in s3,
// t+LV+8): expected, with w = c mod 4, one PRE_CE {0, RAM 4r, word w} from
// each unit (0, r) of column c, the one of unit (0, u) in t+LV+10 for the
// merged cycle, no pool-state event, no PRE_UE, words exact. The issue
// cycles come from the columns' credit_ret; a stimulus that misses the
// common cycle fails.
// --------------------------------------------------------------------------
localparam int ORD_C = 1 + (LV + 5) / 2;
localparam int ORD_U = (LV + 5) % 2;

function automatic bit ord_applies(input int p);
  return ecc_scn == "ord_cb_ps" && p == 0;
endfunction

task automatic ord_before_hand(input int p);
  if (ord_applies(p)) hand_limit = 1;
endtask

task automatic ord_during_pass(input int p);
  int n;
  logic [143:0] v;
  if (!ord_applies(p)) return;
  n = 0;
  while (t_cr0 < 0 && n <= 20000) ps_wait("column 0's credit_ret", 20000, n);
  repeat (PS_GAP) @(negedge clk);
  mb_read(MB_PRE + 10, 0, v);
  n = $urandom_range(0, CBW - 1);
  v[n] = ~v[n];
  mb_write(MB_PRE + 10, 0, v);
  $display("%s: pass %0d: pool state word 0 half 0: bit %0d inverted; columns 1..%0d next", name,
           p, n, ORD_C);
  cur_hand_pct = 100;
  hand_limit = ORD_C + 1;
  n = 0;
  while (!(col_idx[0] == ORD_C + 1 && hand_valid[0]) && n <= 2000)
    ps_wait("column c's hand-off", 2000, n);
  inj_ecc = 2'b01;  // this cycle's write: column c's hand-off only
  @(negedge clk);
  if (inj_ecc != 2'b00) err("ord_cb_ps: no inj_ecc_done in column c's hand-off cycle");
  inj_ecc = 2'b00;
  repeat (PS_GAP) @(negedge clk);
  hand_limit = 1 << 30;
endtask

task automatic ord_after_pass(input int p);
  longint exp[$];
  int t_b, t_a, w, hit;
  if (!ord_applies(p)) return;
  hand_limit = 1 << 30;
  if (fw_tcr.size() <= ORD_C) begin
    err("ord_cb_ps: too few credit_ret cycles");
    return;
  end
  t_b = fw_tcr[1] - 2;  // column 1's first unit (two units per column)
  t_a = fw_tcr[ORD_C] - 2 + ORD_U;
  if (t_a - t_b != LV + 5)
    err($sformatf(
        "ord_cb_ps: stimulus: column %0d's unit issued %0d cycles after column 1's, needs %0d",
        ORD_C,
        t_a - t_b,
        LV + 5
        ));
  w = ORD_C % 4;
  exp.push_back(longint'(w));
  exp.push_back(longint'(32'h80 | w));
  cmp_events("PRE_CE", ce_q, exp);
  if (ue_q.size() != 0) err($sformatf("%0d PRE_UE events for single errors", ue_q.size()));
  if (n_ecc_done != n_done0 + 1) err($sformatf("%0d inj_ecc_done", n_ecc_done - n_done0));
  hit = 0;
  foreach (ce_q[i]) if (ce_q[i] == ((ORD_U << 7) | w) && ce_t[i] == t_a + 5) hit = 1;
  if (!hit)
    err($sformatf(
        "ord_cb_ps: no PRE_CE %03h in cycle %0d (the merged decode cycle + 2)",
        (ORD_U << 7) | w,
        t_a + 5
        ));
  $display("%s: pass %0d: %0d PRE_CE events checked (merged cycle %0d)", name, p, ce_q.size(),
           t_a + 5);
endtask
