// ----------------------------------------------------------------------------
// lsn_part_pact_chk: bound checker of the cut between PRE's reduction
// partition (lsn_part_pred) and its activation partition (lsn_part_pact),
// bound to lsn_part_preside (partitions page, PRE side: the unit link, the
// chunk-slot return, the activation events, pact's idle, wr_cycle, the chunk
// link, injection with ONCE, clear windows, status). Written from that
// section and the PRE page (Rescale arithmetic, Pool state, Injection), not
// from the RTL.
//
// Checks: the unit link's tag (cnt = min(16, Np' - 16g), g below the pass's
// unit groups, pass end only with last, one pass end per pass); every unit
// that pact keeps writes its chunk FIFO or pool state three cycles after it
// crossed (receiving register, rounding, shift, pool stage: wr_cycle), and
// wr_cycle only so; the chunks leave on the chunk link in the order of their
// units, each equal to an independent model of pact (rounding, shift,
// saturation, ReLU, 2x2 max-pool with the pool state of its group; pixels
// below cnt, cnt, row end, pass end) until an uncorrectable word of pact's
// RAMs may be in the pass; the chunk-slot returns: never more than the
// chunks that crossed as units, at most the sender's two entries ahead of
// the chunk link, a return only with a chunk in the sender; pred's slot
// counter equals 32 minus the chunks it issued and has not counted back and
// is full two cycles after a flush; the activation events reach the PRE
// side's event outputs one cycle later with their address (a chunk or
// pool-state address carries bit 8), also across a flush; inj_done_pre is
// exactly the registered PRE write-cycle term of pact's filter with the
// ONCE mask (a done in a cycle with once high masks the request, while once
// is high, until it is seen low; a done with once low sets no mask), and
// every column partition's filter passes the request that model passes in
// every cycle (lsn_part_pcol_inj_chk below); flush: no unit on
// the link, no chunk offered, no slot return, no wr_cycle and no activation
// event in the next cycle, pact idle two
// cycles after it; pre_idle low in the cycle after a unit on the link and
// in the two cycles after a slot return. Cover points: the corner cases the
// section names (flush with a unit on the link, in the sender, with a slot
// return; a slot return while the chunk link is refused; an injection write
// cycle with a hand-off and a chunk write; adjacent write cycles under
// ONCE; a column-buffer and an activation event in one cycle; back-to-back
// units of one group; the slot counter below 24).
// ----------------------------------------------------------------------------
module lsn_part_pact_chk #(
    parameter int C   = 8,
    parameter int GW  = $clog2(C) + 1,  // unit-group index width
    parameter int EAW = $clog2(C) + 9,  // PRE SEC-DED event address bits
    parameter int LCW = 409,
    parameter int PCW = 140
) (
    input logic             clk,
    input logic             rst_n,
    input logic [  LCW-1:0] layer_cfg,
    input logic [  PCW-1:0] pass_cfg,
    input logic             pass_start,
    input logic             flush,
    input logic [    C-1:0] hand_valid,
    // unit link (pred -> pact)
    input logic             ux_valid,
    input logic [16*32-1:0] ux_acc,
    input logic [   GW+8:0] ux_tag,        // {pass_end, row_end, cnt, last, first, g}
    // pact -> pred, pcol
    input logic             ck_slot_ret,
    input logic             act_ce_ev,
    input logic [  EAW-1:0] act_ce_addr,
    input logic             act_ue_ev,
    input logic [  EAW-1:0] act_ue_addr,
    input logic             pact_idle,
    input logic             wr_cycle,
    // chunk link (pact -> penc)
    input logic             cx_valid,
    input logic             cx_ready,
    input logic [    262:0] cx_data,
    // PRE-side outputs
    input logic             pre_idle,
    input logic             pre_ce_ev,
    input logic [  EAW-1:0] pre_ce_addr,
    input logic             pre_ue_ev,
    input logic [  EAW-1:0] pre_ue_addr,
    input logic [      1:0] inj_ecc_pre,
    input logic             inj_once,
    input logic             inj_done_pre,
    input logic             scan_en,
    // inside: pred's slot counter and its issue of a unit that ends a window
    input logic [      5:0] slot_cnt,
    input logic             slot_iss
);
  `include "lsn_defs.vh"

  localparam int NG = 1 << GW;
  localparam int CHUNK_DEPTH = 32;

  // ---------------------------------------------------------------- configuration
  wire [   4:0] cfg_shift = layer_cfg[LC_SHIFT+:LC_SHIFT_W];
  wire          cfg_relu = layer_cfg[LC_RELU];
  wire          cfg_int8 = layer_cfg[LC_INT8];
  wire [   8:0] cfg_np = 9'(pass_cfg[PC_NP_M1+:PC_NP_M1_W]) + 9'd1;
  wire [   8:0] cfg_ngrp = (cfg_np + 9'd15) >> 4;

  // ---------------------------------------------------------------- unit link tag
  wire [GW-1:0] ux_g = ux_tag[GW-1:0];
  wire          ux_first = ux_tag[GW];
  wire          ux_last = ux_tag[GW+1];
  wire [   4:0] ux_cnt = ux_tag[GW+6:GW+2];
  wire          ux_row_end = ux_tag[GW+7];
  wire          ux_pass_end = ux_tag[GW+8];
  wire          ux_take = ux_valid && !flush;  // a unit in pred's register at a flush is dropped

  function automatic int exp_cnt(input int g, input int np);
    int n;
    n = np - 16 * g;
    return n > 16 ? 16 : n;
  endfunction

  // PRE page, Rescale arithmetic (after the bias add, which pred did)
  function automatic logic [15:0] rescale(input logic [31:0] a, input int sh, input bit relu,
                                          input bit i8);
    longint t;
    longint lo, hi;
    t = longint'($signed(a));
    if (sh > 0) t = t + (longint'(1) << (sh - 1));
    t  = t >>> sh;
    lo = i8 ? -128 : -32768;
    hi = i8 ? 127 : 32767;
    if (t < lo) t = lo;
    if (t > hi) t = hi;
    if (relu && t < 0) t = 0;
    return t[15:0];
  endfunction

  // ---------------------------------------------------------------- model of pact
  logic [255:0] pool_m                                                               [NG];
  logic [262:0] exp_q                                                                [ $];
  logic         taint_q;  // an uncorrectable word of pact's RAMs may be in this pass
  logic         pend_q;  // the pass's pass-end unit has crossed
  int n_last, n_ret, n_cx;  // units with last, slot returns, chunks out
  wire taint = taint_q || act_ue_ev || inj_ecc_pre[1];
  wire cx_take = cx_valid && cx_ready && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_q.delete();
      taint_q <= 1'b0;
      pend_q  <= 1'b0;
      n_last  <= 0;
      n_ret   <= 0;
      n_cx    <= 0;
    end else if (flush) begin
      exp_q.delete();
      taint_q <= 1'b0;
      pend_q  <= 1'b0;
      n_last  <= 0;
      n_ret   <= 0;
      n_cx    <= 0;
    end else begin
      logic [255:0] v;
      logic [262:0] got, want;
      if (pass_start) begin
        taint_q <= inj_ecc_pre[1];
        pend_q  <= 1'b0;
        a_q_empty_pass :
        assert (exp_q.size() == 0)
        else
          $error("lsn_part_pact_chk: pass_start with %0d chunks of the pass before", exp_q.size());
      end else begin
        taint_q <= taint;
      end
      if (ux_valid) begin
        for (int i = 0; i < 16; i++)
        v[16*i+:16] = rescale(ux_acc[32*i+:32], int'(cfg_shift), cfg_relu, cfg_int8);
        if (!ux_first)
          for (int i = 0; i < 16; i++)
          if ($signed(pool_m[ux_g][16*i+:16]) > $signed(v[16*i+:16]))
            v[16*i+:16] = pool_m[ux_g][16*i+:16];
        if (ux_last) begin
          exp_q.push_back({ux_pass_end, ux_row_end, ux_cnt, v});
          n_last <= n_last + 1;
        end else begin
          pool_m[ux_g] <= v;
        end
        if (ux_pass_end) pend_q <= 1'b1;
      end
      if (ck_slot_ret) n_ret <= n_ret + 1;
      if (cx_take) begin
        n_cx <= n_cx + 1;
        if (exp_q.size() == 0) begin
          a_cx_expected :
          assert (0)
          else $error("lsn_part_pact_chk: a chunk on the chunk link with no unit for it");
        end else begin
          want = exp_q.pop_front();
          got  = cx_data;
          a_cx_tag :
          assert (got[262:256] == want[262:256])
          else
            $error(
                "lsn_part_pact_chk: chunk {pass_end, row_end, cnt} %b, expected %b (unit order)",
                got[262:256],
                want[262:256]
            );
          if (!taint)
            for (int i = 0; i < 16; i++)
            if (i < int'(want[260:256])) begin
              a_cx_pixel :
              assert (got[16*i+:16] == want[16*i+:16])
              else
                $error(
                    "lsn_part_pact_chk: chunk pixel %0d is %h, the model gives %h",
                    i,
                    got[16*i+:16],
                    want[16*i+:16]
                );
            end
        end
      end
    end
  end

  // ---------------------------------------------------------------- unit link
  a_ux_cnt :
  assert property (@(posedge clk) disable iff (!rst_n) ux_valid |-> int'(ux_cnt) == exp_cnt(
      int'(ux_g), int'(cfg_np)
  ))
  else $error("lsn_part_pact_chk: unit of group %0d with cnt %0d, Np' %0d", ux_g, ux_cnt, cfg_np);

  a_ux_g :
  assert property (@(posedge clk) disable iff (!rst_n) ux_valid |-> 9'(ux_g) < cfg_ngrp)
  else $error("lsn_part_pact_chk: unit of group %0d, the pass has %0d", ux_g, cfg_ngrp);

  a_ux_pass_end_last :
  assert property (@(posedge clk) disable iff (!rst_n) (ux_valid && ux_pass_end) |-> ux_last)
  else $error("lsn_part_pact_chk: pass end on a unit that does not end a window");

  a_ux_after_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (ux_valid && pend_q) |-> pass_start)
  else $error("lsn_part_pact_chk: a unit after the pass's pass-end unit");

  // receiving register (u+1), rounding (u+2), shift (u+3 ... the pool stage writes at the
  // end of u+3): wr_cycle, loaded in the cycle before the write, is high in u+3
  a_ux_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ux_valid && !flush) ##1 !flush [* 2] |=> wr_cycle)
  else $error("lsn_part_pact_chk: no pact write three cycles after a unit crossed");

  a_wr_ux :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cycle |-> $past(ux_valid, 3))
  else $error("lsn_part_pact_chk: wr_cycle without a unit three cycles before");

  // ---------------------------------------------------------------- chunk slots
  a_ret_le_units :
  assert property (@(posedge clk) disable iff (!rst_n || flush) n_ret <= n_last)
  else $error("lsn_part_pact_chk: %0d slot returns for %0d chunks that crossed", n_ret, n_last);

  a_sender_depth :
  assert property (@(posedge clk) disable iff (!rst_n || flush) n_cx <= n_ret && n_ret - n_cx <= 2)
  else $error("lsn_part_pact_chk: %0d slot returns against %0d chunks out", n_ret, n_cx);

  a_ret_sender :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ck_slot_ret |-> cx_valid)
  else $error("lsn_part_pact_chk: a slot return with no chunk in the sender");

  // pred's slot counter: 32 minus the window-ending units issued and not yet counted back;
  // a slot returned by ck_slot_ret in cycle n can be used again in n+1 (the counter seen in
  // n+1 has it), an issue in t is out of the counter seen in t+1
  int n_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) n_out <= 0;
    else if (flush) n_out <= 0;
    else n_out <= n_out + int'(slot_iss) - int'(ck_slot_ret);
  end

  a_slot_cnt :
  assert property (@(posedge clk) disable iff (!rst_n || flush || $past(
      flush
  )) int'(slot_cnt) == CHUNK_DEPTH - n_out)
  else $error("lsn_part_pact_chk: slot counter %0d, %0d chunks out", slot_cnt, n_out);

  a_slot_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slot_cnt) <= CHUNK_DEPTH)
  else $error("lsn_part_pact_chk: slot counter %0d above %0d", slot_cnt, CHUNK_DEPTH);

  a_slot_full_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> ##1 int'(slot_cnt) == CHUNK_DEPTH)
  else $error("lsn_part_pact_chk: slot counter %0d two cycles after a flush", slot_cnt);

  // ---------------------------------------------------------------- events
  a_ce_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) act_ce_ev |=> pre_ce_ev)
  else $error("lsn_part_pact_chk: a corrected activation event not reported");

  a_ue_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) act_ue_ev |=> pre_ue_ev)
  else $error("lsn_part_pact_chk: an uncorrectable activation event not reported");

  a_act_ce_addr :
  assert property (@(posedge clk) disable iff (!rst_n) act_ce_ev |-> act_ce_addr[8])
  else $error("lsn_part_pact_chk: activation event address %h without bit 8", act_ce_addr);

  a_act_ue_addr :
  assert property (@(posedge clk) disable iff (!rst_n) act_ue_ev |-> act_ue_addr[8])
  else $error("lsn_part_pact_chk: activation event address %h without bit 8", act_ue_addr);

  // a chunk or pool-state address at the output is pact's of the cycle before
  a_ce_addr_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_ce_ev && pre_ce_addr[8]) |-> $past(
      act_ce_ev
  ) && pre_ce_addr == $past(
      act_ce_addr
  ))
  else $error("lsn_part_pact_chk: PRE_CE address %h is not pact's", pre_ce_addr);

  a_ue_addr_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_ue_ev && pre_ue_addr[8]) |-> $past(
      act_ue_ev
  ) && pre_ue_addr == $past(
      act_ue_addr
  ))
  else $error("lsn_part_pact_chk: PRE_UE address %h is not pact's", pre_ue_addr);

  // ---------------------------------------------------------------- injection
  // pact's filter: done_unit = write cycle AND the request it passes AND not scan; its
  // done is the registered done_unit. A done in a cycle with once high sets the mask (it
  // wins in its own cycle), an all-zero request in a later cycle clears it, and the mask
  // holds the request back only while once is high. A done with once low sets no mask:
  // with ONCE clear every write cycle injects, and ONCE set later over the held request
  // lets the next write cycle inject once (safety page, Injection routing).
  logic       mask_q;
  // a flush cycle writes nothing of pact's (its stages and wr_cycle are cleared)
  wire        wcyc = (|hand_valid) || (wr_cycle && !flush);
  wire  [1:0] req_pass = (inj_once && mask_q) ? 2'b00 : inj_ecc_pre;
  wire        done_now = wcyc && (req_pass != 2'b00) && !scan_en;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= 1'b0;
    else if (done_now && inj_once) mask_q <= 1'b1;
    else if (inj_ecc_pre == 2'b00) mask_q <= 1'b0;
  end

  a_inj_done :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done_pre == $past(done_now))
  else
    $error(
        "lsn_part_pact_chk: inj_done_pre %b, the write-cycle term gives %b",
        inj_done_pre,
        $past(
            done_now
        )
    );


  // ---------------------------------------------------------------- flush
  a_flush_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> !ux_valid && !cx_valid && !ck_slot_ret && !wr_cycle && !act_ce_ev && !act_ue_ev)
  else $error("lsn_part_pact_chk: unit, chunk, slot return, write or event after a flush");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> ##1 pact_idle)
  else $error("lsn_part_pact_chk: pact not idle two cycles after a flush");

  // ---------------------------------------------------------------- status
  a_idle_ux :
  assert property (@(posedge clk) disable iff (!rst_n) ux_valid |=> !pre_idle && !pact_idle)
  else $error("lsn_part_pact_chk: pre_idle or pact_idle high after a unit on the unit link");

  a_idle_ret :
  assert property (@(posedge clk) disable iff (!rst_n) ck_slot_ret |=> !pre_idle [* 2])
  else $error("lsn_part_pact_chk: pre_idle high with a slot return in flight");

  // ---------------------------------------------------------------- cover points
  c_flush_ux :
  cover property (@(posedge clk) disable iff (!rst_n) flush && ux_valid);
  c_flush_recv :
  cover property (@(posedge clk) disable iff (!rst_n) flush && $past(ux_valid));
  c_flush_cx :
  cover property (@(posedge clk) disable iff (!rst_n) flush && cx_valid && !cx_ready);
  c_flush_ret :
  cover property (@(posedge clk) disable iff (!rst_n) flush && ck_slot_ret);
  c_ret_refused :
  cover property (@(posedge clk) disable iff (!rst_n) ck_slot_ret && cx_valid && !cx_ready);
  c_inj_hand_wr :
  cover property (@(posedge clk) disable iff (!rst_n) done_now && (|hand_valid) && wr_cycle);
  c_inj_once_adjacent :
  cover property (@(posedge clk) disable iff (!rst_n)
      inj_once && done_now ##1 wcyc && inj_ecc_pre != 2'b00);
  c_ev_cb_act :
  cover property (@(posedge clk) disable iff (!rst_n) pre_ce_ev && !pre_ce_addr[8] && $past(
      act_ce_ev
  ));
  c_ux_same_g :
  cover property (@(posedge clk) disable iff (!rst_n) ux_valid && !ux_first && $past(
      ux_valid
  ) && $past(
      ux_g
  ) == ux_g);
  c_slots_low :
  cover property (@(posedge clk) disable iff (!rst_n) int'(slot_cnt) < 24);

endmodule

// ----------------------------------------------------------------------------
// lsn_part_pcol_inj_chk: bound to each lsn_part_pcol: its injection filter
// passes, in every cycle, the request of the PRE write-cycle model that
// lsn_part_pact_chk checks against pact's inj_done_pre (partitions page, PRE
// side, Injection with ONCE: every filter masks from the same cycle; the mask
// is set only by a done with once high, as in lsn_part_pact_chk).
// ----------------------------------------------------------------------------
module lsn_part_pcol_inj_chk #(
    parameter int C = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic [C-1:0] hand_valid,
    input logic         wr_cycle,
    input logic [  1:0] inj_ecc_pre,
    input logic         inj_once,
    input logic         scan_en,
    input logic [  1:0] req_unit
);
  logic       mask_q;
  wire        wcyc = (|hand_valid) || (wr_cycle && !flush);
  wire  [1:0] req_pass = (inj_once && mask_q) ? 2'b00 : inj_ecc_pre;
  wire        done_now = wcyc && (req_pass != 2'b00) && !scan_en;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= 1'b0;
    else if (done_now && inj_once) mask_q <= 1'b1;
    else if (inj_ecc_pre == 2'b00) mask_q <= 1'b0;
  end

  a_pcol_req :
  assert property (@(posedge clk) disable iff (!rst_n) req_unit == req_pass)
  else
    $error(
        "lsn_part_pcol_inj_chk: the filter passes %b, the write-cycle model %b", req_unit, req_pass
    );
endmodule

bind lsn_part_preside lsn_part_pact_chk #(
    .C  (C),
    .GW (C_W + 1),
    .EAW(PRE_EA_W),
    .LCW(LCW),
    .PCW(PCW)
) u_lsn_part_pact_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .layer_cfg   (layer_cfg),
    .pass_cfg    (pass_cfg),
    .pass_start  (pass_start),
    .flush       (flush),
    .hand_valid  (slc_hand_valid),
    .ux_valid    (u_part_pact.ux_valid),
    .ux_acc      (u_part_pact.ux_acc),
    .ux_tag      (u_part_pact.ux_tag),
    .ck_slot_ret (u_part_pact.ck_slot_ret),
    .act_ce_ev   (u_part_pact.act_ce_ev),
    .act_ce_addr (u_part_pact.act_ce_addr),
    .act_ue_ev   (u_part_pact.act_ue_ev),
    .act_ue_addr (u_part_pact.act_ue_addr),
    .pact_idle   (u_part_pact.pact_idle),
    .wr_cycle    (u_part_pact.wr_cycle),
    .cx_valid    (u_part_pact.cx_valid),
    .cx_ready    (u_part_pact.cx_ready),
    .cx_data     (u_part_pact.cx_data),
    .pre_idle    (pre_idle),
    .pre_ce_ev   (pre_ce_ev),
    .pre_ce_addr (pre_ce_addr),
    .pre_ue_ev   (pre_ue_ev),
    .pre_ue_addr (pre_ue_addr),
    .inj_ecc_pre (inj_ecc_pre),
    .inj_once    (inj_once),
    .inj_done_pre(inj_done_pre),
    .scan_en     (scan_en),
    .slot_cnt    (6'(u_part_pred.u_red.u_sched.slots_q)),
    .slot_iss    (u_part_pred.u_red.u_sched.iss_valid && u_part_pred.u_red.u_sched.iss_last)
);

bind lsn_part_pcol lsn_part_pcol_inj_chk #(
    .C(C)
) u_lsn_part_pcol_inj_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .hand_valid (slc_hand_valid),
    .wr_cycle   (wr_cycle),
    .inj_ecc_pre(inj_ecc_pre),
    .inj_once   (inj_once),
    .scan_en    (scan_en),
    .req_unit   (u_inj.req_unit)
);
