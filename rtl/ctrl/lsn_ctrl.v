// ----------------------------------------------------------------------------
// lsn_ctrl: slice controller. Takes the head entry of its lane, iterates the
// entry's valid kernel taps one per cycle and broadcasts (kernel address,
// value, output row, slot) to the 16 MAC blocks; hands off each finished
// output column with a PRE credit.
//
// Pipeline: pop -> S1 (chan >> L times kh*kw, x + PAD_LEFT, ky*kw) -> S2
//       (row bases, kx range, slot from the ring pointer, hand-off check) ->
//       IT (tap iterator) -> broadcast registers. Stalls run from IT back to
//       sl_pop; no bubble between entries. Pop in cycle n -> first broadcast
//       of the entry in n+4 (no stall).
// Hand-off: after an entry with eoc whose output column is in 0..WCV-1, the
//       next broadcast cycle carries bc_hand (with a product or alone) and
//       takes one of CRED_MAX (4) credits; no credit -> nothing is broadcast.
// Broadcast: from flops, no back-pressure. No product before kl_pass_done.
// Unassigned (no map of the pass): sl_pop = sl_valid outside flush, one
//       entry per cycle, dropped without a register change (no clock needed).
// Parity: one bit over the control registers, checked every clocked cycle.
// ----------------------------------------------------------------------------
module lsn_ctrl #(
    parameter integer LCW = 409,  // LC_W of lsn_defs.vh
    parameter integer PCW = 140,  // PC_W of lsn_defs.vh
    parameter integer EW = 42,  // PXE_W of lsn_defs.vh
    parameter integer KB_AW = $clog2(`LSN_KB_WORDS),
    parameter integer C_W = (`LSN_NUM_SLICES > 1) ? $clog2(`LSN_NUM_SLICES) : 1
) (
    input  wire             clk,
    input  wire             rst_n,
    // instance tie: this controller's slice index (constant, 0..LSN_C-1)
    input  wire [  C_W-1:0] slice_idx,
    // sequencer
    input  wire             flush,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  LCW-1:0] layer_cfg,      // kernel, pads, WCV, HCV, POOL, L, kh*kw
    input  wire [  PCW-1:0] pass_cfg,       // NP_M1
    // verilator lint_on UNUSEDSIGNAL
    input  wire             layer_start,
    input  wire             pass_start,
    // lane head
    input  wire             sl_valid,
    output wire             sl_pop,
    input  wire [   EW-1:0] sl_entry,
    // broadcast to the slice (registered)
    output wire             bc_mac,
    output wire [KB_AW-1:0] bc_kaddr,
    output wire [     15:0] bc_value,
    output wire             bc_orow,
    output wire [      2:0] bc_slot,
    output wire             bc_hand,
    output wire [      2:0] bc_hand_slot,
    // hand-off credits and kernel state
    input  wire             credit_ret,
    input  wire             kl_pass_done,
    // status
    output wire             ctrl_idle,
    output wire             slice_active,   // clock-gate enable of the slice
    output wire             stall_barrier,  // a hand-off waits for a credit
    // controller-state parity
    output wire             par_ev,
    output wire [     39:0] par_addr,
    input  wire             inj_par,
    output wire             inj_par_done
);

  `include "lsn_defs.vh"

  localparam integer AW16 = 16;  // internal kernel-address width
  localparam integer XP_W = 11;  // x + PAD_LEFT
  localparam integer R1_W = 11;  // 2s + 1
  // PRE column buffers per slice (lsn_pre CREDITS): four cover the hand-off
  // to credit_ret loop of about 10 cycles at one column per 2.5 cycles
  localparam integer CRED_W = 3;
  localparam [CRED_W-1:0] CRED_MAX = LSN_PRE_CREDITS[CRED_W-1:0];
  localparam [CRED_W-1:0] CRED_ONE = 3'd1;
  localparam [R1_W-1:0] R1_FIRST = 11'd1;

  generate
    if (LCW != LC_W || PCW != PC_W || EW != PXE_W) begin : g_bad_w
      $error("lsn_ctrl: LCW/PCW/EW differ from lsn_defs.vh");
    end
    if (KB_AW != LSN_KB_AW || KB_AW > AW16) begin : g_bad_aw
      $error("lsn_ctrl: KB_AW differs from the configuration");
    end
    if (C_W != LSN_C_W || C_W > 3) begin : g_bad_cw
      $error("lsn_ctrl: C_W differs from the configuration");
    end
  endgenerate

  // ------------------------------------------------------------ configuration
  wire [            2:0] kh_m1 = layer_cfg[LC_KH_M1+:LC_KH_M1_W];
  wire [            2:0] kw_m1 = layer_cfg[LC_KW_M1+:LC_KW_M1_W];
  wire [            2:0] padl = layer_cfg[LC_PADL+:LC_PADL_W];
  wire [LC_WCV_M1_W-1:0] wcv_m1 = layer_cfg[LC_WCV_M1+:LC_WCV_M1_W];
  wire [LC_HCV_M1_W-1:0] hcv_m1 = layer_cfg[LC_HCV_M1+:LC_HCV_M1_W];
  wire                   pool = layer_cfg[LC_POOL];
  wire [            1:0] clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire [  LC_KHKW_W-1:0] khkw = layer_cfg[LC_KHKW+:LC_KHKW_W];
  wire [            3:0] kw = {1'b0, kw_m1} + 4'd1;
  wire                   q_over;  // no map of the pass in this slice

  // slice q of a lane (q = slice_idx >> CLUSTER_LOG2) holds maps 16q..16q+15
  // of the pass; slice 0 (q = 0) holds map 0 of every pass
  wire [            2:0] sidx3 = {{(3 - C_W) {1'b0}}, slice_idx};
  wire [            2:0] q_idx = sidx3 >> clog2;  // slice number within its lane
  wire [            2:0] np_grp = pass_cfg[PC_NP_M1+4+:3];  // (Np' - 1) >> 4

  assign q_over = (q_idx > np_grp);

  // ------------------------------------------------------------ registers
  reg               assigned_q;  // slice has maps in this pass
  reg               s1_v_q;
  reg  [    EW-1:0] s1_ent_q;
  reg               s2_v_q;
  reg               s2_ispix_q;
  reg               s2_eoc_q;
  reg               s2_eos_q;
  reg  [      15:0] s2_value_q;
  reg  [  AW16-1:0] s2_cbase_q;  // (c >> L) * kh*kw
  reg  [  XP_W-1:0] s2_xp_q;  // x + PAD_LEFT
  reg  [       5:0] s2_kyw0_q;  // r * kw
  reg  [       5:0] s2_kyw1_q;  // (r - 1) * kw
  reg               s2_v0_q;  // output row 0 has taps
  reg               s2_v1r_q;  // output row 1 may have taps (r >= 1, pool)
  reg  [       2:0] bs_q;  // ring pointer: slot of column x + PAD_LEFT
  reg  [  R1_W-1:0] r1_q;  // 2s + 1 of the stripe in S2
  reg               it_v_q;
  reg  [      15:0] it_value_q;
  reg  [  AW16-1:0] it_rb0_q;  // kernel row base of output row 0
  reg  [  AW16-1:0] it_rb1_q;
  reg               it_eoc_q;
  reg               it_eos_q;
  reg               it_taps_q;  // the entry has at least one tap
  reg               it_v1_q;  // row-1 taps follow the row-0 taps
  reg  [       2:0] it_kx_lo_q;
  reg  [       2:0] it_kx_hi_q;
  reg  [       2:0] it_slot_lo_q;
  reg               it_hand_q;  // eoc completes an output column
  reg  [       2:0] it_hslot_q;
  reg               it_row_q;  // iterator: output row
  reg  [       2:0] it_kx_q;  // iterator: kx
  reg  [       2:0] it_slot_q;  // iterator: slot of the tap
  reg               hp_q;  // hand-off pending
  reg  [       2:0] hp_slot_q;
  reg  [CRED_W-1:0] cred_q;
  reg               bc_mac_q;
  reg               bc_hand_q;
  reg  [ KB_AW-1:0] bc_kaddr_q;
  reg  [      15:0] bc_value_q;
  reg               bc_orow_q;
  reg  [       2:0] bc_slot_q;
  reg  [       2:0] bc_hand_slot_q;
  reg               par_q;
  reg               par_ev_q;
  reg               inj_busy_q;
  reg               inj_done_q;

  // ------------------------------------------------------------ flow control
  wire              can_go;  // the iterator may broadcast this cycle
  wire              last_tap;
  wire              issue;  // a product this cycle
  wire              hand_issue;  // the pending hand-off goes out this cycle
  wire              it_done;  // the IT entry finishes this cycle
  wire              it_free;
  wire              s2_free;
  wire              s1_free;
  wire              s2_go;
  wire              pop;  // an assigned controller takes the head into S1
  wire              discard;  // an unassigned controller drops the head

  assign can_go     = kl_pass_done & (~hp_q | (cred_q != {CRED_W{1'b0}}));
  assign last_tap   = (it_kx_q == it_kx_hi_q) & (it_row_q | ~it_v1_q);
  assign issue      = it_v_q & can_go & it_taps_q & ~flush;
  assign hand_issue = hp_q & can_go & ~flush;
  assign it_done    = it_v_q & can_go & (~it_taps_q | last_tap);
  assign it_free    = ~it_v_q | it_done;
  assign s2_free    = ~s2_v_q | it_free;
  assign s1_free    = ~s1_v_q | s2_free;
  assign s2_go      = s2_v_q & it_free;
  assign pop        = assigned_q & sl_valid & s1_free & ~flush;
  assign discard    = ~assigned_q & sl_valid & ~flush;

  // ------------------------------------------------------------ S1
  wire            e_ispix = s1_ent_q[PXE_ISPIX];
  wire            e_eoc = s1_ent_q[PXE_EOC];
  wire            e_eos = s1_ent_q[PXE_EOS];
  wire [     9:0] e_col = s1_ent_q[PXE_COL+:10];
  wire [     2:0] e_row = s1_ent_q[PXE_ROW+:3];
  wire [     9:0] e_chan = s1_ent_q[PXE_CHAN+:10];
  wire [    15:0] e_value = s1_ent_q[PXE_VALUE+:16];
  wire [     9:0] cq = e_chan >> clog2;
  wire [AW16-1:0] cbase_d = cq * khkw;  // 10 x 6 multiply
  wire [XP_W-1:0] xp_d = {1'b0, e_col} + {8'd0, padl};
  wire [     2:0] row_m1 = e_row - 3'd1;
  wire [     5:0] kyw0_d = e_row * kw;
  wire [     5:0] kyw1_d = row_m1 * kw;
  wire            v0_d = ~pool | (e_row <= kh_m1);
  wire            v1r_d = pool & (e_row != 3'd0);

  // ------------------------------------------------------------ S2
  wire [AW16-1:0] rb0_d = s2_cbase_q + {10'd0, s2_kyw0_q};
  wire [AW16-1:0] rb1_d = s2_cbase_q + {10'd0, s2_kyw1_q};
  wire            xp_ge_kw = (s2_xp_q >= {8'd0, kw_m1});
  wire [     2:0] kx_hi_d = xp_ge_kw ? kw_m1 : s2_xp_q[2:0];
  wire [    11:0] d_lo = {1'b0, s2_xp_q} - {2'b00, wcv_m1};  // x+PL-(WCV-1)
  wire            d_pos = ~d_lo[11];
  wire [     2:0] kx_lo_d = d_pos ? d_lo[2:0] : 3'd0;
  wire            range_ok = ~d_pos | (d_lo <= {9'd0, kx_hi_d});
  wire [     3:0] slot_t = {1'b0, bs_q} - {1'b0, kx_lo_d};
  wire [     2:0] slot_w = slot_t[2:0] + kw[2:0];  // modulo 8, kw <= 7
  wire [     2:0] slot_lo_d = slot_t[3] ? slot_w : slot_t[2:0];
  wire [XP_W-1:0] xo_last = s2_xp_q - {8'd0, kw_m1};  // column completed at eoc
  wire            hand_d = s2_eoc_q & xp_ge_kw & (xo_last <= {1'b0, wcv_m1});
  wire [     2:0] bs_next = (bs_q == kw_m1) ? 3'd0 : bs_q + 3'd1;
  wire            row1_ok = (r1_q <= {1'b0, hcv_m1});
  wire            v1_d = s2_v1r_q & row1_ok;
  wire            taps_d = s2_ispix_q & (s2_v0_q | v1_d) & range_ok;

  // ------------------------------------------------------------ IT next state
  reg             it_row_d;
  reg  [     2:0] it_kx_d;
  reg  [     2:0] it_slot_d;
  wire [     2:0] slot_dec = (it_slot_q == 3'd0) ? kw_m1 : it_slot_q - 3'd1;
  // the descriptor check keeps every address below KB_WORDS: high bits are zero
  // verilator lint_off UNUSEDSIGNAL
  wire [AW16-1:0] kaddr_d = (it_row_q ? it_rb1_q : it_rb0_q) + {13'd0, it_kx_q};
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    it_row_d  = it_row_q;
    it_kx_d   = it_kx_q;
    it_slot_d = it_slot_q;
    if (it_free) begin
      it_row_d  = ~s2_v0_q;
      it_kx_d   = kx_lo_d;
      it_slot_d = slot_lo_d;
    end else if (issue) begin
      if (it_kx_q != it_kx_hi_q) begin
        it_kx_d   = it_kx_q + 3'd1;
        it_slot_d = slot_dec;
      end else if (!it_row_q && it_v1_q) begin
        it_row_d  = 1'b1;
        it_kx_d   = it_kx_lo_q;
        it_slot_d = it_slot_lo_q;
      end
    end
  end

  // hand-off pending and credits
  wire              hand_new = it_done & it_eoc_q & it_hand_q & ~flush;
  reg               hp_d;
  reg  [       2:0] hp_slot_d;
  reg  [CRED_W-1:0] cred_d;

  always @(*) begin
    hp_d      = (hp_q & ~hand_issue) | hand_new;
    hp_slot_d = hand_new ? it_hslot_q : hp_slot_q;
    if (flush) begin
      hp_d = 1'b0;
    end
  end

  always @(*) begin
    cred_d = cred_q;
    if (flush || pass_start) begin
      cred_d = CRED_MAX;
    end else if (hand_issue && !credit_ret) begin
      cred_d = cred_q - CRED_ONE;
    end else if (credit_ret && !hand_issue) begin
      cred_d = cred_q + CRED_ONE;
    end
  end

  // ring pointer and stripe counter follow the entry leaving S2
  reg [     2:0] bs_d;
  reg [R1_W-1:0] r1_d;
  reg            assigned_d;

  always @(*) begin
    bs_d = bs_q;
    r1_d = r1_q;
    if (flush || layer_start || pass_start) begin
      bs_d = padl;
      r1_d = R1_FIRST;
    end else if (s2_go && s2_eoc_q) begin
      bs_d = s2_eos_q ? padl : bs_next;
      if (s2_eos_q) begin
        r1_d = r1_q + 11'd2;
      end
    end
  end

  always @(*) begin
    assigned_d = assigned_q;
    if (flush || layer_start) begin
      assigned_d = 1'b0;
    end else if (pass_start) begin
      assigned_d = ~q_over;
    end
  end

  wire s1_v_d = flush ? 1'b0 : (s1_free ? pop : s1_v_q);
  wire s2_v_d = flush ? 1'b0 : (s2_free ? s1_v_q : s2_v_q);
  wire it_v_d = flush ? 1'b0 : (it_free ? s2_v_q : it_v_q);

  // ------------------------------------------------------------ parity
  // control registers covered by the stored parity bit (datapath excluded)
  localparam integer PS_W = 3 + 4 + 3 * 3 + 1 + 1 + 3 + 1 + 3 + 3 + 3 + CRED_W + 3 + R1_W + 1 + 2;
  wire [PS_W-1:0] ps_q = {
    s1_v_q,
    s2_v_q,
    it_v_q,
    it_eoc_q,
    it_eos_q,
    it_taps_q,
    it_v1_q,
    it_kx_lo_q,
    it_kx_hi_q,
    it_slot_lo_q,
    it_hand_q,
    it_row_q,
    it_hslot_q,
    hp_q,
    it_kx_q,
    it_slot_q,
    hp_slot_q,
    cred_q,
    bs_q,
    r1_q,
    assigned_q,
    bc_mac_q,
    bc_hand_q
  };
  // next-state image of the same registers, in the same order
  reg [PS_W-1:0] ps_d;
  wire inj_take = inj_par & ~inj_busy_q;
  wire par_err = (^ps_q) ^ par_q;

  always @(*) begin
    ps_d = {
      s1_v_d,
      s2_v_d,
      it_v_d,
      it_free ? {s2_eoc_q, s2_eos_q, taps_d, v1_d, kx_lo_d, kx_hi_d, slot_lo_d, hand_d} :
          {it_eoc_q, it_eos_q, it_taps_q, it_v1_q, it_kx_lo_q, it_kx_hi_q, it_slot_lo_q,
           it_hand_q},
      it_row_d,
      it_free ? bs_next : it_hslot_q,
      hp_d,
      it_kx_d,
      it_slot_d,
      hp_slot_d,
      cred_d,
      bs_d,
      r1_d,
      assigned_d,
      issue,
      hand_issue
    };
  end

  // ------------------------------------------------------------ registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned_q <= 1'b0;
      s1_v_q     <= 1'b0;
      s2_v_q     <= 1'b0;
      it_v_q     <= 1'b0;
      hp_q       <= 1'b0;
      hp_slot_q  <= 3'd0;
      cred_q     <= CRED_MAX;
      bs_q       <= 3'd0;
      r1_q       <= R1_FIRST;
      bc_mac_q   <= 1'b0;
      bc_hand_q  <= 1'b0;
      par_ev_q   <= 1'b0;
      inj_busy_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      assigned_q <= assigned_d;
      s1_v_q     <= s1_v_d;
      s2_v_q     <= s2_v_d;
      it_v_q     <= it_v_d;
      hp_q       <= hp_d;
      hp_slot_q  <= hp_slot_d;
      cred_q     <= cred_d;
      bs_q       <= bs_d;
      r1_q       <= r1_d;
      bc_mac_q   <= issue;
      bc_hand_q  <= hand_issue;
      par_ev_q   <= par_err;
      inj_busy_q <= inj_par;
      inj_done_q <= inj_take;
    end
  end

  // stored parity: reset value is the parity of the reset state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_q <= ^{CRED_MAX, R1_FIRST};
    end else begin
      par_q <= (^ps_d) ^ inj_take;
    end
  end

  // IT control fields and iterator (control state, reset)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      it_eoc_q     <= 1'b0;
      it_eos_q     <= 1'b0;
      it_taps_q    <= 1'b0;
      it_v1_q      <= 1'b0;
      it_kx_lo_q   <= 3'd0;
      it_kx_hi_q   <= 3'd0;
      it_slot_lo_q <= 3'd0;
      it_hand_q    <= 1'b0;
      it_hslot_q   <= 3'd0;
      it_row_q     <= 1'b0;
      it_kx_q      <= 3'd0;
      it_slot_q    <= 3'd0;
    end else begin
      if (it_free) begin
        it_eoc_q     <= s2_eoc_q;
        it_eos_q     <= s2_eos_q;
        it_taps_q    <= taps_d;
        it_v1_q      <= v1_d;
        it_kx_lo_q   <= kx_lo_d;
        it_kx_hi_q   <= kx_hi_d;
        it_slot_lo_q <= slot_lo_d;
        it_hand_q    <= hand_d;
        it_hslot_q   <= bs_next;
      end
      it_row_q  <= it_row_d;
      it_kx_q   <= it_kx_d;
      it_slot_q <= it_slot_d;
    end
  end

  // datapath registers (enables, no reset)
  always @(posedge clk) begin
    if (pop) begin
      s1_ent_q <= sl_entry;
    end
    if (s1_v_q && s2_free) begin
      s2_ispix_q <= e_ispix;
      s2_eoc_q   <= e_eoc;
      s2_eos_q   <= e_eos;
      s2_value_q <= e_value;
      s2_cbase_q <= cbase_d;
      s2_xp_q    <= xp_d;
      s2_kyw0_q  <= kyw0_d;
      s2_kyw1_q  <= kyw1_d;
      s2_v0_q    <= v0_d;
      s2_v1r_q   <= v1r_d;
    end
    if (s2_go) begin
      it_value_q <= s2_value_q;
      it_rb0_q   <= rb0_d;
      it_rb1_q   <= rb1_d;
    end
    if (issue) begin
      bc_kaddr_q <= kaddr_d[KB_AW-1:0];
      bc_value_q <= it_value_q;
      bc_orow_q  <= it_row_q;
      bc_slot_q  <= it_slot_q;
    end
    if (hand_issue) begin
      bc_hand_slot_q <= hp_slot_q;
    end
  end

  // ------------------------------------------------------------ outputs
  // A discard changes no register: the lane receiver runs on the free clock,
  // so an unassigned slice drops its entries with its clock gated.
  assign sl_pop = pop | discard;
  assign bc_mac = bc_mac_q;
  assign bc_kaddr = bc_kaddr_q;
  assign bc_value = bc_value_q;
  assign bc_orow = bc_orow_q;
  assign bc_slot = bc_slot_q;
  assign bc_hand = bc_hand_q;
  assign bc_hand_slot = bc_hand_slot_q;
  assign ctrl_idle = ~s1_v_q & ~s2_v_q & ~it_v_q & ~hp_q & ~bc_mac_q & ~bc_hand_q;
  assign stall_barrier = hp_q & (cred_q == {CRED_W{1'b0}}) & kl_pass_done;
  assign par_ev = par_ev_q;
  assign par_addr = {37'd0, sidx3};
  assign inj_par_done = inj_done_q;
  assign slice_active  = flush | layer_start | pass_start | credit_ret |
      (assigned_q & sl_valid) | s1_v_q | s2_v_q | it_v_q | hp_q | bc_mac_q | bc_hand_q |
      par_ev_q | inj_done_q | (inj_par ^ inj_busy_q);

endmodule
