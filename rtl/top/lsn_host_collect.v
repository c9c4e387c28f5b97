// ----------------------------------------------------------------------------
// lsn_host_collect: collection of the datapath partitions' error events and
// performance bits on the host side (partitions page).
//
// Function: the slice events are combined (any slice raises the event; the
//           lowest-numbered reporting slice supplies the address, completed
//           with its slice index: {slice, block, word} for the kernel banks,
//           the slice index for the controller-state parity), the MAC-active
//           bits are counted and the barrier stalls ORed. The RAM word
//           addresses, which cross the boundaries without their zero high
//           bits, are zero-extended to 40 bits. ev_pend, toward lsn_qch, is
//           the OR of the enabled CE and UE events at the inputs.
// Latency:  one register stage for every _s1 output: an event at a
//           partition port in cycle E reaches safety in E+1.
// Handshakes: none; events are one-cycle pulses with their address.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_host_collect #(
    parameter integer C = `LSN_NUM_SLICES,
    parameter integer C1_W = $clog2(`LSN_NUM_SLICES + 1),
    parameter integer PM_EA_W = $clog2(`LSN_PM_LINES),
    parameter integer TRK_EA_W = $clog2(`LSN_TRK_ROWS * `LSN_MAX_GROUPS),
    parameter integer KM_EA_W = 4 + $clog2(`LSN_KB_WORDS),
    parameter integer BIAS_EA_W = $clog2(`LSN_NUM_SLICES) + 5,
    parameter integer PRE_EA_W = $clog2(`LSN_NUM_SLICES) + 9,
    parameter integer ES_NUM = 24  // LSN_ES_NUM of lsn_defs.vh
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // input side
    input  wire                 pm_ce_ev,
    input  wire                 pm_ue_ev,
    input  wire [  PM_EA_W-1:0] pm_err_addr,
    input  wire                 trk_ce_ev,
    input  wire                 trk_ue_ev,
    input  wire [ TRK_EA_W-1:0] trk_err_addr,
    input  wire                 fmt_ev,
    input  wire [         39:0] fmt_addr,
    input  wire                 ovf_ev,
    input  wire [         39:0] ovf_addr,
    // PRE: the kernel loader's blob format event
    input  wire                 kf_ev,
    input  wire [         39:0] kf_addr,
    // PRE
    input  wire                 bias_par_ev,
    input  wire [BIAS_EA_W-1:0] bias_par_addr,
    // slices, one bit or field per slice
    input  wire [        C-1:0] slc_km_ce_ev,
    input  wire [        C-1:0] slc_km_ue_ev,
    input  wire [C*KM_EA_W-1:0] slc_km_err_addr,
    input  wire [        C-1:0] slc_par_ev,
    input  wire [        C-1:0] slc_mac_active,
    input  wire [        C-1:0] slc_stall_barrier,
    // to safety and seq, one cycle later
    output wire                 pm_ce_ev_s1,
    output wire                 pm_ue_ev_s1,
    output wire [         39:0] pm_err_addr_s1,
    output wire                 trk_ce_ev_s1,
    output wire                 trk_ue_ev_s1,
    output wire [         39:0] trk_err_addr_s1,
    output wire                 fmt_ev_s1,
    output wire [         39:0] fmt_addr_s1,
    output wire                 ovf_ev_s1,
    output wire [         39:0] ovf_addr_s1,
    output wire                 kf_ev_s1,
    output wire [         39:0] kf_addr_s1,
    output wire                 bias_par_ev_s1,
    output wire [         39:0] bias_par_addr_s1,
    output wire                 km_ce_ev_s1,
    output wire                 km_ue_ev_s1,
    output wire [         39:0] km_err_addr_s1,
    output wire                 ctrl_par_ev_s1,
    output wire [         39:0] ctrl_par_addr_s1,
    output wire [     C1_W-1:0] mac_slices_s1,
    output wire                 stall_barrier_s1,
    // PRE RAMs (column buffers, chunk FIFO): SEC-DED events, and one cycle later
    input  wire                 pre_ce_ev,
    input  wire [ PRE_EA_W-1:0] pre_ce_addr,
    input  wire                 pre_ue_ev,
    input  wire [ PRE_EA_W-1:0] pre_ue_addr,
    output wire                 pre_ce_ev_s1,
    output wire [         39:0] pre_ce_addr_s1,
    output wire                 pre_ue_ev_s1,
    output wire [         39:0] pre_ue_addr_s1,
    // to lsn_qch: an enabled CE or UE event at the inputs, not yet registered
    input  wire [   ES_NUM-1:0] pend_en,            // ERR_ENABLE's CE and UE bits (lsn_safety)
    output wire                 ev_pend
);
  `include "lsn_defs.vh"

  localparam integer AW = 40;  // event address width
  localparam integer SIDX_W = 3;  // slice index field of the kernel-bank address
  localparam integer TRK_ENTRY_W = $clog2(LSN_TRK_ROWS * LSN_MAX_GROUPS);  // tracker entry
  localparam integer BIAS_ENTRY_W = $clog2(LSN_C) + 5;  // bias-file entry (up to 2M per bank)

  generate
    if (C != LSN_C || C1_W != $clog2(
            LSN_C + 1
        ) || C > (1 << SIDX_W) || ES_NUM != LSN_ES_NUM) begin : g_bad_param
      $error("lsn_host_collect: C, C1_W or ES_NUM differs from lsn_defs.vh");
    end
    if (PM_EA_W != LSN_PM_LA_W || TRK_EA_W != TRK_ENTRY_W || KM_EA_W != 4 + LSN_KB_AW ||
        BIAS_EA_W != BIAS_ENTRY_W) begin : g_bad_ea
      $error("lsn_host_collect: event address widths differ from the partitions'");
    end
    if (PRE_EA_W != LSN_C_W + 9) begin : g_bad_pre_ea
      $error("lsn_host_collect: the PRE SEC-DED event address differs from PRE's");
    end
  endgenerate

  // ------------------------------------------------------------------ slice combining
  reg     [  AW-1:0] km_addr_q;
  reg     [  AW-1:0] par_addr_q;
  reg     [  AW-1:0] km_addr_sel;
  reg     [  AW-1:0] par_addr_sel;
  reg     [C1_W-1:0] mac_cnt;
  integer            i;

  always @(*) begin
    km_addr_sel = km_addr_q;
    for (i = C - 1; i >= 0; i = i - 1) begin
      if (slc_km_ce_ev[i] || slc_km_ue_ev[i]) begin
        km_addr_sel = {
          {(AW - SIDX_W - KM_EA_W) {1'b0}}, i[SIDX_W-1:0], slc_km_err_addr[i*KM_EA_W+:KM_EA_W]
        };
      end
    end
  end

  always @(*) begin
    par_addr_sel = par_addr_q;
    for (i = C - 1; i >= 0; i = i - 1) begin
      if (slc_par_ev[i]) par_addr_sel = {{(AW - SIDX_W) {1'b0}}, i[SIDX_W-1:0]};
    end
  end

  always @(*) begin
    mac_cnt = {C1_W{1'b0}};
    for (i = 0; i < C; i = i + 1) begin
      mac_cnt = mac_cnt + {{(C1_W - 1) {1'b0}}, slc_mac_active[i]};
    end
  end

  // ------------------------------------------------------------------ register stage
  reg            pm_ce_q;
  reg            pm_ue_q;
  reg [  AW-1:0] pm_addr_q;
  reg            trk_ce_q;
  reg            trk_ue_q;
  reg [  AW-1:0] trk_addr_q;
  reg            fmt_q;
  reg [  AW-1:0] fmt_addr_q;
  reg            ovf_q;
  reg [  AW-1:0] ovf_addr_q;
  reg            kf_q;
  reg [  AW-1:0] kf_addr_q;
  reg            bias_par_q;
  reg [  AW-1:0] bias_addr_q;
  reg            km_ce_q;
  reg            km_ue_q;
  reg            par_q;
  reg [C1_W-1:0] mac_slices_q;
  reg            stall_barrier_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_ce_q         <= 1'b0;
      pm_ue_q         <= 1'b0;
      trk_ce_q        <= 1'b0;
      trk_ue_q        <= 1'b0;
      fmt_q           <= 1'b0;
      ovf_q           <= 1'b0;
      kf_q            <= 1'b0;
      bias_par_q      <= 1'b0;
      km_ce_q         <= 1'b0;
      km_ue_q         <= 1'b0;
      par_q           <= 1'b0;
      mac_slices_q    <= {C1_W{1'b0}};
      stall_barrier_q <= 1'b0;
    end else begin
      pm_ce_q         <= pm_ce_ev;
      pm_ue_q         <= pm_ue_ev;
      trk_ce_q        <= trk_ce_ev;
      trk_ue_q        <= trk_ue_ev;
      fmt_q           <= fmt_ev;
      ovf_q           <= ovf_ev;
      kf_q            <= kf_ev;
      bias_par_q      <= bias_par_ev;
      km_ce_q         <= |slc_km_ce_ev;
      km_ue_q         <= |slc_km_ue_ev;
      par_q           <= |slc_par_ev;
      mac_slices_q    <= mac_cnt;
      stall_barrier_q <= |slc_stall_barrier;
    end
  end

  // event addresses: valid with their event
  always @(posedge clk) begin
    if (pm_ce_ev || pm_ue_ev) pm_addr_q <= {{(AW - PM_EA_W) {1'b0}}, pm_err_addr};
    if (trk_ce_ev || trk_ue_ev) trk_addr_q <= {{(AW - TRK_EA_W) {1'b0}}, trk_err_addr};
    if (fmt_ev) fmt_addr_q <= fmt_addr;
    if (ovf_ev) ovf_addr_q <= ovf_addr;
    if (kf_ev) kf_addr_q <= kf_addr;
    if (bias_par_ev) bias_addr_q <= {{(AW - BIAS_EA_W) {1'b0}}, bias_par_addr};
    if ((|slc_km_ce_ev) || (|slc_km_ue_ev)) km_addr_q <= km_addr_sel;
    if (|slc_par_ev) par_addr_q <= par_addr_sel;
  end

  assign pm_ce_ev_s1      = pm_ce_q;
  assign pm_ue_ev_s1      = pm_ue_q;
  assign pm_err_addr_s1   = pm_addr_q;
  assign trk_ce_ev_s1     = trk_ce_q;
  assign trk_ue_ev_s1     = trk_ue_q;
  assign trk_err_addr_s1  = trk_addr_q;
  assign fmt_ev_s1        = fmt_q;
  assign fmt_addr_s1      = fmt_addr_q;
  assign ovf_ev_s1        = ovf_q;
  assign ovf_addr_s1      = ovf_addr_q;
  assign kf_ev_s1         = kf_q;
  assign kf_addr_s1       = kf_addr_q;
  assign bias_par_ev_s1   = bias_par_q;
  assign bias_par_addr_s1 = bias_addr_q;
  assign km_ce_ev_s1      = km_ce_q;
  assign km_ue_ev_s1      = km_ue_q;
  assign km_err_addr_s1   = km_addr_q;
  assign ctrl_par_ev_s1   = par_q;
  assign ctrl_par_addr_s1 = par_addr_q;
  assign mac_slices_s1    = mac_slices_q;
  assign stall_barrier_s1 = stall_barrier_q;

  // ------------------------------------------------------------------ PRE SEC-DED events
  reg          pre_ce_q;
  reg          pre_ue_q;
  reg [AW-1:0] pre_ce_addr_q;
  reg [AW-1:0] pre_ue_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ce_q <= 1'b0;
      pre_ue_q <= 1'b0;
    end else begin
      pre_ce_q <= pre_ce_ev;
      pre_ue_q <= pre_ue_ev;
    end
  end

  always @(posedge clk) begin
    if (pre_ce_ev) pre_ce_addr_q <= {{(AW - PRE_EA_W) {1'b0}}, pre_ce_addr};
    if (pre_ue_ev) pre_ue_addr_q <= {{(AW - PRE_EA_W) {1'b0}}, pre_ue_addr};
  end

  assign pre_ce_ev_s1 = pre_ce_q;
  assign pre_ce_addr_s1 = pre_ce_addr_q;
  assign pre_ue_ev_s1 = pre_ue_q;
  assign pre_ue_addr_s1 = pre_ue_addr_q;

  // Enabled CE and UE events only: the layer errors (format, overflow, kernel
  // format) reach no pin from safety; lsn_seq ends the layer and reports them.
  assign ev_pend = (pm_ce_ev && pend_en[LSN_ES_PM_CE]) || (pm_ue_ev && pend_en[LSN_ES_PM_UE]) ||
                   (trk_ce_ev && pend_en[LSN_ES_TRK_CE]) || (trk_ue_ev && pend_en[LSN_ES_TRK_UE]) ||
                   (bias_par_ev && pend_en[LSN_ES_BIAS_PAR]) ||
                   ((|slc_km_ce_ev) && pend_en[LSN_ES_KM_CE]) ||
                   ((|slc_km_ue_ev) && pend_en[LSN_ES_KM_UE]) ||
                   ((|slc_par_ev) && pend_en[LSN_ES_CTRL_PAR]) ||
                   (pre_ce_ev && pend_en[LSN_ES_PRE_CE]) || (pre_ue_ev && pend_en[LSN_ES_PRE_UE]);

endmodule
