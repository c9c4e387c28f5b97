// ----------------------------------------------------------------------------
// lsn_npu_chk: bound assertions for the top level (lsn_npu).
//
// Fault latency across the partition boundaries: an enabled error event of a
// datapath unit leaves its partition through one output flop, so the event at
// the partition port is one cycle after the unit's detection. From there
// fault_ce (fault_ue) must be high within 15 cycles (16 from the detection,
// the requirement's limit) unless software cleared a status bit of the class
// meanwhile. The checker also reports the longest latency it saw, from the
// unit's detection to the fault port, at the end of the simulation.
//
// ONCE injection into the slices (kernel banks, controller parity): from a
// rise of the request at the host side's port while ONCE is set, as long as
// ONCE stays set, at most one slice answers, and only slice 0, once.
// ----------------------------------------------------------------------------
module lsn_npu_chk #(
    parameter integer C      = 8,
    parameter integer ES_NUM = 24
) (
    input logic              clk,
    input logic              rst_n,
    // safety state: ERR_ENABLE and this cycle's W1C clear of ERR_STATUS
    input logic [ES_NUM-1:0] err_en,
    input logic [ES_NUM-1:0] status_clr,
    // datapath events at the partition ports
    input logic              pm_ce,
    input logic              pm_ue,
    input logic              trk_ce,
    input logic              trk_ue,
    input logic [     C-1:0] km_ce,
    input logic [     C-1:0] km_ue,
    input logic [     C-1:0] ctrl_par,
    input logic              bias_par,
    // injection into the slices: requests and ONCE levels at the host side's
    // ports, the slices' done pulses at theirs
    input logic [       1:0] inj_ecc_km,
    input logic              inj_par_ctrl,
    input logic              inj_once,
    input logic              par_once,
    input logic [     C-1:0] slc_inj_done,
    input logic [     C-1:0] slc_inj_par_done,
    // fault ports
    input logic              fault_ce,
    input logic              fault_ue
);
  `include "lsn_defs.vh"

  localparam logic [5:0] BND_MAX = 6'd15;  // partition port to fault, 16 from detection
  localparam logic [ES_NUM-1:0] CE_MASK = LSN_ES_CE_MASK;
  localparam logic [ES_NUM-1:0] UE_MASK = LSN_ES_UE_MASK;

  wire ce_ev = (pm_ce && err_en[LSN_ES_PM_CE]) || (trk_ce && err_en[LSN_ES_TRK_CE]) ||
      ((|km_ce) && err_en[LSN_ES_KM_CE]);
  wire ue_ev = (pm_ue && err_en[LSN_ES_PM_UE]) || (trk_ue && err_en[LSN_ES_TRK_UE]) ||
      ((|km_ue) && err_en[LSN_ES_KM_UE]) || ((|ctrl_par) && err_en[LSN_ES_CTRL_PAR]) ||
      (bias_par && err_en[LSN_ES_BIAS_PAR]);
  wire ce_clr = |(status_clr & CE_MASK);
  wire ue_clr = |(status_clr & UE_MASK);

  // Cycles since the oldest enabled event still waiting for its fault level.
  logic [5:0] ce_wait;
  logic [5:0] ue_wait;
  int         seen;
  int         worst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_wait <= '0;
      ue_wait <= '0;
    end else begin
      if (fault_ce || ce_clr) ce_wait <= '0;
      else if (ce_wait != 0) ce_wait <= ce_wait + 6'd1;
      else if (ce_ev) ce_wait <= 6'd1;
      if (fault_ue || ue_clr) ue_wait <= '0;
      else if (ue_wait != 0) ue_wait <= ue_wait + 6'd1;
      else if (ue_ev) ue_wait <= 6'd1;
    end
  end

  // latency measured from the unit's detection: one cycle before the port
  always_ff @(posedge clk) begin
    if (rst_n && fault_ce && ce_wait != 0) begin
      seen  <= seen + 1;
      worst <= (int'(ce_wait) + 1 > worst) ? int'(ce_wait) + 1 : worst;
    end
    if (rst_n && fault_ue && ue_wait != 0) begin
      seen  <= seen + 1;
      worst <= (int'(ue_wait) + 1 > worst) ? int'(ue_wait) + 1 : worst;
    end
  end

  initial begin
    seen  = 0;
    worst = 0;
  end

  final begin
    if (seen != 0) begin
      $display("[lsn_npu_chk] datapath fault latency: %0d event(s), %s %0d cycles",
               seen, "longest from detection", worst);
    end
  end

  // ONCE episodes: from a rise of the request while ONCE is set, ended by the
  // next rise or by ONCE falling (software then asked for continuous mode)
  logic       km_req_q;
  logic       par_req_q;
  logic       km_ep;
  logic       par_ep;
  logic [7:0] km_dones;
  logic [7:0] par_dones;
  wire        km_rise = (inj_ecc_km != 2'b00) && !km_req_q;
  wire        par_rise = inj_par_ctrl && !par_req_q;
  wire  [7:0] km_now = 8'($countones(slc_inj_done));
  wire  [7:0] par_now = 8'($countones(slc_inj_par_done));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      km_req_q  <= 1'b0;
      par_req_q <= 1'b0;
      km_ep     <= 1'b0;
      par_ep    <= 1'b0;
      km_dones  <= '0;
      par_dones <= '0;
    end else begin
      km_req_q  <= (inj_ecc_km != 2'b00);
      par_req_q <= inj_par_ctrl;
      if (km_rise) begin
        km_ep    <= inj_once;
        km_dones <= '0;
      end else begin
        km_ep <= km_ep && inj_once;
        if (km_ep && inj_once) begin
          a_km_once_one :
          assert (km_dones + km_now <= 8'd1 && slc_inj_done[C-1:1] == '0)
          else $error("lsn_npu_chk: a ONCE kernel-bank request injected %0d time(s), slices %b",
                      km_dones + km_now, slc_inj_done);
        end
        if (km_ep) km_dones <= km_dones + km_now;
      end
      if (par_rise) begin
        par_ep    <= par_once;
        par_dones <= '0;
      end else begin
        par_ep <= par_ep && par_once;
        if (par_ep && par_once) begin
          a_par_once_one :
          assert (par_dones + par_now <= 8'd1 && slc_inj_par_done[C-1:1] == '0)
          else $error("lsn_npu_chk: a ONCE controller-parity request injected %0d time(s), %s %b",
                      par_dones + par_now, "slices", slc_inj_par_done);
        end
        if (par_ep) par_dones <= par_dones + par_now;
      end
    end
  end

  a_fault_ce_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (ce_wait < BND_MAX) || fault_ce)
  else $error("lsn_npu_chk: fault_ce not within 16 cycles of a datapath event");

  a_fault_ue_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (ue_wait < BND_MAX) || fault_ue)
  else $error("lsn_npu_chk: fault_ue not within 16 cycles of a datapath event");

endmodule

bind lsn_npu lsn_npu_chk #(
    .C     (LSN_C),
    .ES_NUM(LSN_ES_NUM)
) u_lsn_npu_chk (
    .clk             (clk_core),
    .rst_n           (rst_core_sync_n),
    .err_en          (u_part_host.u_part_bus.u_safety.u_safety.err_en_q),
    .status_clr      (u_part_host.u_part_bus.u_safety.u_safety.status_clr),
    .pm_ce           (pm_ce_ev),
    .pm_ue           (pm_ue_ev),
    .trk_ce          (trk_ce_ev),
    .trk_ue          (trk_ue_ev),
    .km_ce           (slc_km_ce_ev),
    .km_ue           (slc_km_ue_ev),
    .ctrl_par        (slc_par_ev),
    .bias_par        (bias_par_ev),
    .inj_ecc_km      (inj_ecc_km),
    .inj_par_ctrl    (inj_par_ctrl),
    .inj_once        (inj_once),
    .par_once        (par_once),
    .slc_inj_done    (slc_inj_done),
    .slc_inj_par_done(slc_inj_par_done),
    .fault_ce        (fault_ce),
    .fault_ue        (fault_ue)
);
