// ----------------------------------------------------------------------------
// lsn_ctrl_props: formal property wrapper of the PRE credit counter of
// lsn_ctrl (SymbiYosys, read_slang). The whole controller is the design under
// proof; the counter has no module of its own.
//
// Inputs are free (lane head, configuration, flush, layer_start, kernel
// state, parity injection) except for the two rules of PRE and seq below;
// reset is asserted in the first cycle only. pre_held_q counts the column
// buffers PRE holds for this slice: +1 per bc_hand, -1 per credit_ret, 0
// after flush and pass_start (PRE clears with the controller).
// Assumptions (ctrl page, section "lsn_ctrl"; interfaces page, lsn_pre):
//   m_credit_ret   PRE returns a credit only for a column buffer it holds
//   m_pass_start   pass_start comes only with the controller idle and every
//                  credit returned (the pass ended: PRE consumed every column)
// Properties:
//   a_cred_range   the credit counter stays in 0..4
//   a_hand_credit  no hand-off is issued without a credit
//   a_barrier      with a hand-off pending and no credit, nothing is
//                  broadcast (no product, no hand-off)
//   a_held_range   PRE never holds more than its four column buffers
//   a_cred_sum     credits + PRE's buffers + the hand-off on bc_hand = 4
// ----------------------------------------------------------------------------
module lsn_ctrl_props #(
    parameter int SLICE_IDX = 0,
    parameter int LCW       = 409,  // LC_W of lsn_defs.vh (lsn_ctrl checks it)
    parameter int PCW       = 140,  // PC_W
    parameter int EW        = 42    // PXE_W
) (
    input logic           clk,
    input logic           flush,
    input logic [LCW-1:0] layer_cfg,
    input logic [PCW-1:0] pass_cfg,
    input logic           layer_start,
    input logic           pass_start,
    input logic           sl_valid,
    input logic [ EW-1:0] sl_entry,
    input logic           credit_ret,
    input logic           kl_pass_done,
    input logic           inj_par
);

  `include "lsn_defs.vh"

  // reset in the first cycle only (formal initial state)
  logic init_q = 1'b1;
  logic rst_n;
  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = ~init_q;

  // the slice index is the controller's tied input
  localparam logic [LSN_C_W-1:0] SIDX = SLICE_IDX[LSN_C_W-1:0];

  logic                 sl_pop;
  logic                 bc_mac;
  logic [LSN_KB_AW-1:0] bc_kaddr;
  logic [         15:0] bc_value;
  logic                 bc_orow;
  logic [          2:0] bc_slot;
  logic                 bc_hand;
  logic [          2:0] bc_hand_slot;
  logic                 ctrl_idle;
  logic                 slice_active;
  logic                 stall_barrier;
  logic                 par_ev;
  logic [         39:0] par_addr;
  logic                 inj_par_done;

  lsn_ctrl #(
      .LCW      (LCW),
      .PCW      (PCW),
      .EW       (EW),
      .KB_AW    (LSN_KB_AW),
      .C_W      (LSN_C_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_idx    (SIDX),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .layer_start  (layer_start),
      .pass_start   (pass_start),
      .sl_valid     (sl_valid),
      .sl_pop       (sl_pop),
      .sl_entry     (sl_entry),
      .bc_mac       (bc_mac),
      .bc_kaddr     (bc_kaddr),
      .bc_value     (bc_value),
      .bc_orow      (bc_orow),
      .bc_slot      (bc_slot),
      .bc_hand      (bc_hand),
      .bc_hand_slot (bc_hand_slot),
      .credit_ret   (credit_ret),
      .kl_pass_done (kl_pass_done),
      .ctrl_idle    (ctrl_idle),
      .slice_active (slice_active),
      .stall_barrier(stall_barrier),
      .par_ev       (par_ev),
      .par_addr     (par_addr),
      .inj_par      (inj_par),
      .inj_par_done (inj_par_done)
  );

  // column buffers PRE holds for this slice
  logic [2:0] pre_held_q;

  always @(posedge clk) begin
    if (!rst_n || flush || pass_start) begin
      pre_held_q <= 3'd0;
    end else begin
      pre_held_q <= pre_held_q + 3'(bc_hand) - 3'(credit_ret);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      m_credit_ret : assume (!credit_ret || (pre_held_q != 3'd0));
      m_pass_start : assume (!pass_start || (ctrl_idle && (pre_held_q == 3'd0)));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_cred_range : assert (u_dut.cred_q <= 3'd4);
      a_hand_credit : assert (!u_dut.hand_issue || (u_dut.cred_q != 3'd0));
      a_barrier :
      assert (!(u_dut.hp_q && (u_dut.cred_q == 3'd0)) || (!u_dut.issue && !u_dut.hand_issue));
      a_held_range : assert (pre_held_q <= 3'd4);
      a_cred_sum : assert (4'(u_dut.cred_q) + 4'(pre_held_q) + 4'(bc_hand) == 4'd4);
    end
  end

endmodule
