// --------------------------------------------------------------------------
// tb_pre_ecc.svh: SEC-DED, injection and MBIST cases of tb_pre (the PRE
// page: Storage, Chunk FIFO, Bias file, Error behaviour, Error addresses;
// interfaces page, MBIST bus; common cells page, SEC-DED code). Included in
// tb_pre; +ecc=<scenario> selects one, applied to one pass of the case:
//   cb_ce, cb_ue  inj_ecc (01, or 10/11) raised before the pass's first
//                 hand-off and dropped at the first inj_ecc_done (as
//                 safety's ONCE filter does): the 8 words of every slice
//                 handing off in that cycle (column 0, buffer 0) are
//                 corrupted. Expected: for every unit (q, r) of column 0
//                 whose lanes (slices qK..qK+K-1) hold a corrupted slice,
//                 one event of the class with address {slice of the
//                 lowest such lane, 0, RAM 4r (quarter 0), word 0}, each
//                 between 5 cycles after the column's first unit and 4
//                 cycles after its credit_ret (read command in s1, decode
//                 in s3, event 2 cycles after the decode); no other event. cb_ce runs
//                 on the row-pair pass (R = 2) and its words must be exact
//                 (corrected); cb_ue on the single-row pass, whose words
//                 are not compared.
//   cb_two        cb_ce with every active slice handing column 0 of the
//                 row-pair pass in the same first cycle: the one write
//                 cycle of the request (ONCE) corrupts the words of all of
//                 them, none after (one inj_ecc_done); events as cb_ce.
//   ck_ce, ck_ue  single-row pass after reset: the slices hand only column
//                 0; after its credit_ret inj_ecc is raised, so the next
//                 write is the chunk of column 0's first unit at chunk
//                 entry 0; hand-offs resume after its inj_ecc_done, which
//                 must come with no hand-off. Expected: one event,
//                 address 0x100 (chunk FIFO, half 0, entry 0), at least 5
//                 cycles after the write (a chunk reaches the decode in
//                 its write cycle + 3 at the earliest).
//   mbist         idle after reset: one random raw word into a random word
//                 of every RAM (column buffers of each slice: row, quarter;
//                 chunk FIFO halves; bias banks; pool-state halves) by its
//                 identifier and
//                 field, then read back one cycle after each read (data
//                 zero-extended to 144 bits, zero in the other cycles), the
//                 same read with an address bit above the fields, and the
//                 identifiers without a RAM (C..7, and 11, the first after
//                 the pool state) read zero; after the first pass
//                 the column buffers of the last four columns read as the
//                 SEC-DED codewords (secded_ref.svh) of the handed data and
//                 the bias banks as {even parity, value} of the entries
//                 written.
//   mbist_inj     mbist with inj_ecc non-zero (01, 10 or 11) during the
//                 MBIST writes: they are never corrupted (the words read
//                 back exact) and raise no inj_ecc_done.
// INT8 passes (the PRE page, section INT8 mode, Storage and test): a hand-off
// writes 16 words per slice (both sets); unit (g, r) reads RAMs (0, r, 2h),
// (0, r, 2h+1), (1, r, 2h), (1, r, 2h+1) of its lanes (h = g & 1, slice group
// g >> 1), so the first failing word of a corrupted lane is RAM 4r + 2h of set
// 0. MBIST covers the set-1 RAMs (address bit 8) in both modes; after an INT8
// pass their words are the codewords of set 1 of the handed data.
//   cb_set1       INT8 pass 0 (K = 2): slice 0 hands column 0 while the other
//                 slices wait; MBIST flips data bit 5 of the set-1 word of
//                 RAM (1, 0, 0) (buffer 0) of slice 0, then the slices go on.
//                 Expected: one PRE_CE, address 0x010 (slice 0, RAM 4r + k =
//                 0, word 0 + 16 for set 1: the unit (g 0, r 0) finds it in
//                 decoder order after the clean set-0 words), words exact.
// Every pass without an injection must raise no ECC event. The pool-state
// scenarios (pool_*) are in tb_pre_pool.svh.
// --------------------------------------------------------------------------
`include "secded_ref.svh"

function automatic string ecc_plusarg();
  string x;
  if (!$value$plusargs("ecc=%s", x)) x = "";
  return x;
endfunction

string ecc_scn = ecc_plusarg();
int ecc_pass = (ecc_scn == "cb_ce" || ecc_scn == "cb_two") ? 1 : 0;  // the pass injected
localparam int MB_PRE = LSN_MB_ID_PRE;
localparam int CBW = 137;  // column-buffer and chunk half-0 raw word
localparam int CK1W = 144;  // chunk half-1 raw word
localparam int BIW = 33;  // bias word
localparam int POOL_DEPTH = 32;  // pool-state words per half (the PRE page, Pool state)

int n_ecc_done = 0;
bit inj_hold = 1'b0;  // the request is held over several write cycles (no ONCE)
int inj_cyc = -1;
logic [C-1:0] inj_slices = '0;
int t_cr0 = -1;  // the pass's first credit_ret (column 0)
longint ce_q[$], ue_q[$];
int ce_t[$], ue_t[$];

always @(posedge clk) begin
  if (rst_n) begin
    if (inj_ecc_done) begin
      if (inj_ecc == 2'b00) err("inj_ecc_done with inj_ecc zero");
      n_ecc_done++;
      inj_cyc = cyc;
      inj_slices = hand_valid & cur_act;
      if (!inj_hold) inj_ecc <= 2'b00;  // ONCE: the request is dropped after its first write
    end
    if (ecc_ce_ev) begin
      ce_q.push_back(longint'(ecc_ce_addr));
      ce_t.push_back(cyc);
    end
    if (ecc_ue_ev) begin
      ue_q.push_back(longint'(ecc_ue_addr));
      ue_t.push_back(cyc);
    end
    if (credit_ret != '0 && t_cr0 < 0) t_cr0 = cyc;
  end
end

function automatic bit scn_cb();
  return ecc_scn == "cb_ce" || ecc_scn == "cb_ue" || ecc_scn == "cb_two";
endfunction

function automatic bit scn_ck();
  return ecc_scn == "ck_ce" || ecc_scn == "ck_ue";
endfunction

function automatic bit scn_ue();
  return ecc_scn == "cb_ue" || ecc_scn == "ck_ue";
endfunction

function automatic logic [1:0] ue_req();
  return ($urandom % 2) ? 2'b10 : 2'b11;
endfunction

int n_done0 = 0;

task automatic ecc_before_hand(input int p);
  hand_limit = 1 << 30;
  for (int s = 0; s < C; s++) hand_lim_s[s] = 1 << 30;
  skip_words = 1'b0;
  t_cr0 = -1;
  ce_q.delete();
  ce_t.delete();
  ue_q.delete();
  ue_t.delete();
  n_done0 = n_ecc_done;
  inj_slices = '0;
  pool_before_hand(p);
  fwd_before_hand();
  ord_before_hand(p);
  if (p != ecc_pass) return;
  if (scn_cb()) begin
    inj_ecc = (ecc_scn == "cb_ue") ? ue_req() : 2'b01;
    // cb_two: every active slice hands column 0 in the first cycle, so the one
    // write cycle of the request holds the hand-offs of all of them
    if (ecc_scn == "cb_two") cur_hand_pct = 100;
    skip_words = scn_ue();
    $display("%s: pass %0d: inj_ecc %b before the first hand-off", name, p, inj_ecc);
  end
  if (scn_ck()) begin
    hand_limit = 1;
    skip_words = scn_ue();
  end
  if (ecc_scn == "cb_set1") for (int s = 0; s < C; s++) hand_lim_s[s] = (s == 0) ? 1 : 0;
endtask

// cb_set1: a single-bit error in a set-1 column-buffer word, written by MBIST
// between the hand-off of column 0 by slice 0 and the read of that column
task automatic ecc_set1_flip(input int p);
  int n;
  logic [143:0] v;
  n = 0;
  while (col_idx[0] < 1) begin
    @(negedge clk);
    if (++n > 20000) begin
      err("cb_set1: slice 0 did not hand column 0");
      return;
    end
  end
  repeat (3) @(negedge clk);
  if (credit_ret != '0 || t_cr0 >= 0) err("cb_set1: column 0 read before the other slices");
  mb_read(MB_PRE + 0, 16'h100, v);
  mb_write(MB_PRE + 0, 16'h100, v ^ 144'h20);
  $display("%s: pass %0d: set-1 word of slice 0, RAM (1,0,0), buffer 0: %h, data bit 5 flipped",
           name, p, v);
  for (int s = 0; s < C; s++) hand_lim_s[s] = 1 << 30;
endtask

task automatic ecc_during_pass(input int p);
  int n;
  pool_during_pass(p);
  ord_during_pass(p);
  if (p == ecc_pass && ecc_scn == "cb_set1") ecc_set1_flip(p);
  if (p != ecc_pass || !scn_ck()) return;
  n = 0;
  while (t_cr0 < 0) begin
    @(negedge clk);
    if (++n > 20000) begin
      err("no credit_ret for column 0");
      return;
    end
  end
  inj_ecc = (ecc_scn == "ck_ce") ? 2'b01 : ue_req();
  $display("%s: pass %0d: column 0 freed at %0d, inj_ecc %b with no hand-off pending", name, p,
           t_cr0, inj_ecc);
  n = 0;
  while (n_ecc_done == n_done0) begin
    @(negedge clk);
    if (++n > 2000) begin
      err("no inj_ecc_done after the column's units (no chunk write)");
      inj_ecc = 2'b00;
      break;
    end
  end
  if (inj_slices != '0)
    err($sformatf("chunk injection: a hand-off (%b) in the write cycle", inj_slices));
  hand_limit = 1 << 30;
endtask

// got and exp as multisets
task automatic cmp_events(input string cls, input longint got[$], input longint exp[$]);
  longint g[$], e[$];
  g = got;
  e = exp;
  g.sort();
  e.sort();
  if (g.size() != e.size()) begin
    err($sformatf("%0d %s events, expected %0d", g.size(), cls, e.size()));
  end
  for (int i = 0; i < g.size() && i < e.size(); i++)
    if (g[i] != e[i])
      err($sformatf("%s event address %03h, expected %03h (sorted, entry %0d)", cls, g[i], e[i], i
          ));
endtask

task automatic ecc_after_pass(input int p);
  longint exp[$];
  int tq[$];
  int k, q_n, r_n, i8;
  fwd_after_pass(p);
  if (ord_applies(p)) begin
    ord_after_pass(p);
    return;
  end
  if (ps_applies(p)) begin
    pool_after_pass(p);
    return;
  end
  if (p == ecc_pass && ecc_scn == "cb_set1") begin
    exp.push_back(40'h010);
    cmp_events("PRE_CE", ce_q, exp);
    if (ue_q.size() != 0) err($sformatf("%0d PRE_UE events for a single-bit error", ue_q.size()));
    $display("%s: pass %0d: %0d PRE_CE, %0d PRE_UE events checked", name, p, ce_q.size(),
             ue_q.size());
    return;
  end
  if (p != ecc_pass || !(scn_cb() || scn_ck()) || scn_pool()) begin
    if (ce_q.size() != 0 || ue_q.size() != 0)
      err($sformatf(
          "%0d PRE_CE and %0d PRE_UE events in a pass without injection", ce_q.size(), ue_q.size()
          ));
    if ((ecc_scn == "mbist" || ecc_scn == "mbist_inj") && p == 0) mbist_after_pass();
    return;
  end
  hand_limit = 1 << 30;
  if (n_ecc_done != n_done0 + 1)
    err($sformatf("%0d inj_ecc_done in the pass, expected one (ONCE)", n_ecc_done - n_done0));
  k   = 1 << pv[p][0];
  q_n = (pv[p][1] + 15) / 16;  // units per conv row: Q (INT16) or G (INT8)
  i8  = pv[p][23];
  r_n = (pv[p][4] != 0 && pv[p][6] >= 2) ? 2 : 1;
  tq  = scn_ue() ? ue_t : ce_t;
  if (scn_cb()) begin
    if (inj_slices == '0) err("cb injection: inj_ecc_done in a cycle without hand-off");
    if (ecc_scn == "cb_two" && inj_slices != cur_act)
      err($sformatf("cb_two: slices %b handed in the write cycle, expected all active (%b)",
                    inj_slices, cur_act));
    for (int q = 0; q < q_n; q++)
    for (int r = 0; r < r_n; r++) begin
      int sf = -1;
      int sg = i8 != 0 ? q >> 1 : q;  // slice group of the unit
      int ram = i8 != 0 ? 4 * r + 2 * (q & 1) : 4 * r;
      for (int j = 0; j < k && sf < 0; j++) if (inj_slices[sg*k+j]) sf = sg * k + j;
      if (sf >= 0) exp.push_back((longint'(sf) << 9) | (longint'(ram) << 5));
    end
    $display("%s: corrupted slices %b, K=%0d, Q=%0d, R=%0d: %0d events expected", name, inj_slices,
             k, q_n, r_n, exp.size());
    foreach (tq[i]) begin
      int t = tq[i];
      if (t < t_cr0 - q_n * r_n + 5 || t > t_cr0 + 4)
        err($sformatf(
            "event in cycle %0d, column 0 freed in %0d (%0d units): window %0d..%0d",
            t,
            t_cr0,
            q_n * r_n,
            t_cr0 - q_n * r_n + 5,
            t_cr0 + 4
            ));
    end
  end else begin
    exp.push_back(40'h100);
    foreach (tq[i]) begin
      int t = tq[i];
      if (t < inj_cyc + 5 || t > inj_cyc + 2000)
        err($sformatf("chunk event in cycle %0d, chunk written in %0d", t, inj_cyc));
    end
  end
  if (scn_ue()) begin
    cmp_events("PRE_UE", ue_q, exp);
    if (ce_q.size() != 0) err($sformatf("%0d PRE_CE events for a double injection", ce_q.size()));
  end else begin
    cmp_events("PRE_CE", ce_q, exp);
    if (ue_q.size() != 0) err($sformatf("%0d PRE_UE events for a single injection", ue_q.size()));
  end
  $display("%s: pass %0d: %0d PRE_CE, %0d PRE_UE events checked", name, p, ce_q.size(),
           ue_q.size());
  skip_words = 1'b0;
endtask

task automatic ecc_final();
  fwd_final();
  if (ecc_scn != "" && ecc_scn != "mbist" && ecc_scn != "mbist_inj" && ecc_scn != "cb_set1" &&
      ecc_scn != "fwd_cover" && ecc_scn != "ord_cb_ps" && !scn_cb() && !scn_ck() && !scn_pool())
    err($sformatf("unknown +ecc=%s", ecc_scn));
  if (inj_ecc != 2'b00) err("inj_ecc still set at the end");
endtask

// ------------------------------------------------------------------ MBIST
task automatic mb_write(input int id, input int a, input logic [143:0] w);
  @(negedge clk);
  mbist_en = 1'b1;
  mbist_id = 8'(id);
  mbist_addr = 16'(a);
  mbist_we = 1'b1;
  mbist_wdata = w;
  @(negedge clk);
  mbist_en = 1'b0;
  mbist_we = 1'b0;
  mbist_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
  if (mbist_rdata !== '0) err("mbist_rdata not zero after a raw write");
endtask

// the word read one cycle after the read; zero in the cycle after that
task automatic mb_read(input int id, input int a, output logic [143:0] v);
  @(negedge clk);
  mbist_en   = 1'b1;
  mbist_id   = 8'(id);
  mbist_addr = 16'(a);
  mbist_we   = 1'b0;
  @(negedge clk);
  mbist_en = 1'b0;
  mbist_id = '0;
  v = mbist_rdata;
  @(negedge clk);
  if (mbist_rdata !== '0) err("mbist_rdata not zero in the cycle after the read data");
endtask

typedef struct {
  int id;
  int a;
  int w;
  logic [143:0] d;
} mb_t;

task automatic mbist_idle_rw();
  mb_t q[$];
  logic [143:0] v;
  int n0;
  for (int s = 0; s < C; s++)
    for (int t = 0; t < 2; t++)
      for (int r = 0; r < 2; r++)
        for (int k = 0; k < 4; k++)
          q.push_back('{MB_PRE + s, (t << 8) | (r << 7) | (k << 5) | $urandom_range(0, 31), CBW, '0});
  for (int h = 0; h < 2; h++)
    q.push_back('{MB_PRE + 8, (h << 5) | $urandom_range(0, 31), h ? CK1W : CBW, '0});
  for (int b = 0; b < 16; b++) q.push_back('{MB_PRE + 9, (b << 7) | $urandom_range(0, 127), BIW, '0});
  for (int h = 0; h < 2; h++)
    q.push_back('{MB_PRE + 10, (h << 5) | $urandom_range(0, POOL_DEPTH - 1), CBW, '0});
  // mbist_inj: an injection request stands during the MBIST writes, which are
  // never corrupted and are no write cycle of inj_ecc_done
  if (ecc_scn == "mbist_inj") inj_ecc = 2'($urandom_range(1, 3));
  n0 = n_ecc_done;
  foreach (q[i]) begin
    logic [143:0] d = {$urandom, $urandom, $urandom, $urandom, $urandom};
    q[i].d = d & ((144'h1 << q[i].w) - 1);
    mb_write(q[i].id, q[i].a, q[i].d);
  end
  if (n_ecc_done != n0)
    err($sformatf("%0d inj_ecc_done during MBIST writes with inj_ecc %b", n_ecc_done - n0,
                  inj_ecc));
  inj_ecc = 2'b00;
  foreach (q[i]) begin
    mb_read(q[i].id, q[i].a, v);
    if (v !== q[i].d)
      err($sformatf("MBIST id %02h addr %04h: read %h, wrote %h", q[i].id, q[i].a, v, q[i].d));
    // an address bit above the fields is ignored
    mb_read(q[i].id, q[i].a | 16'h8000 | ((q[i].id >= MB_PRE + 8 && q[i].id != MB_PRE + 9) ?
                                          16'h0040 : 16'h0000), v);
    if (v !== q[i].d)
      err($sformatf(
          "MBIST id %02h addr %04h with bit 15 set: read %h, wrote %h", q[i].id, q[i].a, v, q[i].d
          ));
  end
  // identifiers without a PRE RAM
  for (int id = MB_PRE + C; id < MB_PRE + 8; id++) begin
    mb_read(id, $urandom_range(0, 255), v);
    if (v !== '0) err($sformatf("MBIST id %02h (no RAM) read %h", id, v));
  end
  mb_read(MB_PRE + 11, 0, v);
  if (v !== '0) err($sformatf("MBIST id %02h (not PRE's) read %h", MB_PRE + 11, v));
  $display("%s: MBIST: %0d RAMs written and read back, unused identifiers read zero", name,
           q.size());
endtask

task automatic mbist_after_pass();
  logic [143:0] v;
  logic [255:0] cw;
  logic [127:0] d;
  logic [ 32:0] bexp[int];
  int n0, nchk = 0;
  // column buffers: the last four columns of the pass, buffer n mod 4
  n0 = (cur_ncols > 4) ? cur_ncols - 4 : 0;
  for (int n = n0; n < cur_ncols; n++)
    for (int s = 0; s < C; s++) begin
      logic [HW-1:0] hd;
      if (!cur_act[s]) continue;
      hd = hand_mem[cur_hoff+n*cur_nact+rank[s]];
      // set 1 only after an INT8 pass (INT16 passes do not write the set-1 RAMs)
      for (int st = 0; st < (pv[0][23] != 0 ? 2 : 1); st++)
      for (int r = 0; r < 2; r++)
      for (int k = 0; k < 4; k++) begin
        for (int u = 0; u < 4; u++) d[32*u+:32] = hd[LSN_HAND_W*(4*k+u)+32*(2*st+r)+:32];
        cw = secded_ref_encode({128'b0, d}, 128);
        mb_read(MB_PRE + s, (st << 8) | (r << 7) | (k << 5) | (n % 4), v);
        nchk++;
        if (v !== {7'b0, cw[CBW-1:0]})
          err($sformatf(
              "column buffer slice %0d set %0d row %0d quarter %0d buffer %0d (column %0d): %h, %s %h",
              s,
              st,
              r,
              k,
              n % 4,
              n,
              v,
              "exp.",
              cw[CBW-1:0]
              ));
      end
    end
  // bias banks: the entries written in the pass, last write wins
  for (int b = 0; b < pv[0][14]; b++)
    for (int j = 0; j < 4; j++) begin
      int e = int'(b_base[b]) + j;
      if (b_be[b][j] && e < M && !b_bank[b])
        bexp[e] = {^b_data[b][32*j+:32] ^ b_inj[b], b_data[b][32*j+:32]};
    end
  foreach (bexp[e]) begin
    mb_read(MB_PRE + 9, ((e % 16) << 7) | (e / 16), v);
    nchk++;
    if (v !== {111'b0, bexp[e]})
      err($sformatf(
          "bias entry %0d (bank %0d word %0d): %h, expected %h", e, e % 16, e / 16, v, bexp[e]));
  end
  $display("%s: MBIST after pass 0: %0d words of the column buffers and the bias file checked",
           name, nchk);
endtask

`include "tb_pre_pool.svh"
