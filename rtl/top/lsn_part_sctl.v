// ----------------------------------------------------------------------------
// lsn_part_sctl: the slice-controller partition (partitions page), one module
// for every slice (slice_idx is an input tied at the instance): lsn_ctrl on
// its own clock gate, the lane receiver, the controller-parity injection
// filter, the column hand-off credit input and the combining of the slice's
// MAC groups (events, inj_done, MBIST read data, idle).
// Latency: the broadcast (bc_*) and the lane credit leave the controller's
//       and the receiver's flops; credit_ret reaches the controller with no
//       stage; group events, inj_done and idle are combined and registered
//       once (OR, lowest group's address; AND of the idle levels); the
//       groups' raw MBIST read data is ORed into this partition's read-data
//       flop, in the cycle of the slice's former read-data flop.
// Handshakes: the lane link runs on credits; the broadcast is a pipelined
//       valid with no back-pressure; events are one-cycle pulses with their
//       address.
// Gate: en = the controller's slice_active | reset | cg_disable; scan_mode
//       forces the clock on.
// Control: layer_cfg / pass_cfg stable through the layer / pass;
//       layer_start, pass_start and flush are this slice's copies.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_sctl #(
    parameter integer LCW = 409,  // LC_W of lsn_defs.vh
    parameter integer PCW = 140,  // PC_W of lsn_defs.vh
    parameter integer EW = 42,  // PXE_W of lsn_defs.vh
    parameter integer KB_AW = $clog2(`LSN_KB_WORDS),
    parameter integer NG = 8,  // LSN_MG_NUM of lsn_defs.vh
    parameter integer C_W = (`LSN_NUM_SLICES > 1) ? $clog2(`LSN_NUM_SLICES) : 1,
    // event address bits: {group, block in group, word} and {block in group, word}
    parameter integer KM_EA_W = 4 + $clog2(`LSN_KB_WORDS),
    parameter integer MG_EA_W = 1 + $clog2(`LSN_KB_WORDS)
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // instance tie: the slice index (constant, 0..LSN_C-1)
    input  wire [       C_W-1:0] slice_idx,
    // control (this slice's copies)
    input  wire [       LCW-1:0] layer_cfg,
    input  wire [       PCW-1:0] pass_cfg,
    input  wire                  layer_start,
    input  wire                  pass_start,
    input  wire                  flush,
    // lane link from the input side
    input  wire                  lx_valid,
    input  wire [        EW-1:0] lx_entry,
    output wire                  lx_credit,
    // kernel state from the PRE partition, hand-off credits from PRE
    input  wire                  kl_pass_done,
    input  wire                  credit_ret,
    // broadcast to the MAC groups (controller flops)
    output wire                  bc_mac,
    output wire [     KB_AW-1:0] bc_kaddr,
    output wire [          15:0] bc_value,
    output wire                  bc_orow,
    output wire [           2:0] bc_slot,
    output wire                  bc_hand,
    output wire [           2:0] bc_hand_slot,
    // clock gating
    input  wire                  cg_disable,
    input  wire                  scan_mode,
    // from the MAC groups
    input  wire [        NG-1:0] grp_km_ce_ev,
    input  wire [        NG-1:0] grp_km_ue_ev,
    input  wire [NG*MG_EA_W-1:0] grp_km_err_addr,
    input  wire [        NG-1:0] grp_inj_done,
    input  wire [    NG*144-1:0] grp_mbist_rdata,
    input  wire [        NG-1:0] grp_idle,
    // error events to safety
    output wire                  km_ce_ev,
    output wire                  km_ue_ev,
    output wire [   KM_EA_W-1:0] km_err_addr,
    output wire                  par_ev,
    // error injection: kernel-bank done (combined), controller parity
    output wire                  inj_done,
    input  wire                  inj_par,
    output wire                  inj_par_done,
    input  wire                  par_once,
    // test: MBIST read data of the slice
    output wire [         143:0] mbist_rdata,
    // status and performance
    output wire                  mac_active,
    output wire                  stall_barrier,
    output wire                  slice_idle
);
  `include "lsn_defs.vh"

  localparam integer GI_W = $clog2(NG);  // group index width in the event address

  generate
    if (LCW != LC_W || PCW != PC_W || EW != PXE_W || KB_AW != LSN_KB_AW) begin : g_bad_param
      $error("lsn_part_sctl: parameters differ from lsn_defs.vh");
    end
    if (NG != LSN_MG_NUM || NG < 2 || KM_EA_W != GI_W + MG_EA_W || MG_EA_W != $clog2(
            LSN_MG_BLKS
        ) + LSN_KB_AW) begin : g_bad_ea
      $error("lsn_part_sctl: the event address is {group, block in group, word}");
    end
    if (C_W != LSN_C_W) begin : g_bad_cw
      $error("lsn_part_sctl: C_W differs from lsn_defs.vh");
    end
  endgenerate

  wire          gclk;
  wire          gate_en;

  // ------------------------------------------------------------------ lane receiver
  // The controller pops every entry of its lane: an assigned slice to
  // compute it, an unassigned one (no map of the pass) to drop it in the
  // cycle it reaches the head, so the lane credits of every slice come back.
  wire          sl_valid;
  wire [EW-1:0] sl_entry;
  wire          sl_pop;
  wire          lane_rx_idle;

  lsn_bnd_lane_rx #(
      .EW   (EW),
      .DEPTH(LSN_BND_LANE_DEPTH)
  ) u_lane_rx (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (flush),
      .lx_valid (lx_valid),
      .lx_entry (lx_entry),
      .lx_credit(lx_credit),
      .sl_valid (sl_valid),
      .sl_entry (sl_entry),
      .sl_pop   (sl_pop),
      .rx_idle  (lane_rx_idle)
  );

  // ------------------------------------------------------------------ parity injection filter
  // The controller has a copy in every slice; with ONCE set only slice 0
  // takes a request: the request of every other slice is zero while ONCE is
  // high, so its filter never consumes one.
  wire once_take = (slice_idx == {C_W{1'b0}});
  wire par_in = inj_par & (once_take | ~par_once);
  wire par_inj;
  wire par_inj_done;

  lsn_bnd_inj #(
      .W        (1),
      .ONCE_TAKE(1)
  ) u_inj_par (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (par_in),
      .once     (par_once),
      .done_out (inj_par_done),
      .req_unit (par_inj),
      .done_unit(par_inj_done)
  );

  // ------------------------------------------------------------------ controller
  wire        ctrl_idle;
  wire        slice_active;
  wire        ctrl_par;
  wire        ctrl_stall_barrier;
  // the parity address is the slice index alone, which the host side adds
  // verilator lint_off UNUSEDSIGNAL
  wire [39:0] ctrl_par_addr;
  // verilator lint_on UNUSEDSIGNAL

  lsn_ctrl #(
      .LCW  (LCW),
      .PCW  (PCW),
      .EW   (EW),
      .KB_AW(KB_AW),
      .C_W  (C_W)
  ) u_ctrl (
      .clk          (gclk),
      .rst_n        (rst_n),
      .slice_idx    (slice_idx),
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
      .stall_barrier(ctrl_stall_barrier),
      .par_ev       (ctrl_par),
      .par_addr     (ctrl_par_addr),
      .inj_par      (par_inj),
      .inj_par_done (par_inj_done)
  );

  // ------------------------------------------------------------------ clock gate
  // The gated clock runs while reset is asserted and in the first cycle
  // after its release (rst_run_q, a flop on the free clock).
  reg rst_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_run_q <= 1'b1;
    else rst_run_q <= 1'b0;
  end

  assign gate_en = slice_active | cg_disable | rst_run_q;

  lsn_clk_gate u_cg (
      .clk    (clk),
      .en     (gate_en),
      .test_en(scan_mode),
      .gclk   (gclk)
  );

  // ------------------------------------------------------------------ group combining
  // lowest-numbered reporting group
  reg     [KM_EA_W-1:0] km_addr_q;
  reg     [KM_EA_W-1:0] km_addr_d;
  reg     [      143:0] mb_or;
  integer               gi;

  always @(*) begin
    km_addr_d = km_addr_q;
    for (gi = NG - 1; gi >= 0; gi = gi - 1) begin
      if (grp_km_ce_ev[gi] || grp_km_ue_ev[gi]) begin
        km_addr_d = {gi[GI_W-1:0], grp_km_err_addr[MG_EA_W*gi+:MG_EA_W]};
      end
    end
  end

  always @(*) begin
    mb_or = 144'd0;
    for (gi = 0; gi < NG; gi = gi + 1) begin
      mb_or = mb_or | grp_mbist_rdata[144*gi+:144];
    end
  end

  // ------------------------------------------------------------------ output register
  // One flop per event, status and performance bit and the MBIST read data,
  // on the free-running clock (partitions page: nothing but a flop drives a
  // port). The broadcast comes straight from the controller's flops.
  reg         km_ce_q;
  reg         km_ue_q;
  reg         inj_done_q;
  reg         par_q;
  reg         mac_active_q;
  reg         stall_barrier_q;
  reg         idle_q;
  reg [143:0] mbist_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      km_ce_q         <= 1'b0;
      km_ue_q         <= 1'b0;
      inj_done_q      <= 1'b0;
      par_q           <= 1'b0;
      mac_active_q    <= 1'b0;
      stall_barrier_q <= 1'b0;
      idle_q          <= 1'b1;
      mbist_rdata_q   <= 144'd0;
    end else begin
      km_ce_q         <= |grp_km_ce_ev;
      km_ue_q         <= |grp_km_ue_ev;
      inj_done_q      <= |grp_inj_done;
      par_q           <= ctrl_par;
      mac_active_q    <= bc_mac;
      stall_barrier_q <= ctrl_stall_barrier;
      idle_q          <= ctrl_idle && lane_rx_idle && (&grp_idle);
      mbist_rdata_q   <= mb_or;
    end
  end

  always @(posedge clk) begin
    if ((|grp_km_ce_ev) || (|grp_km_ue_ev)) km_addr_q <= km_addr_d;
  end

  assign km_ce_ev      = km_ce_q;
  assign km_ue_ev      = km_ue_q;
  assign km_err_addr   = km_addr_q;
  assign par_ev        = par_q;
  assign inj_done      = inj_done_q;
  assign mac_active    = mac_active_q;
  assign stall_barrier = stall_barrier_q;
  assign slice_idle    = idle_q;
  assign mbist_rdata   = mbist_rdata_q;

endmodule
