// ----------------------------------------------------------------------------
// lsn_part_slice: the slice (partitions page), parameter SLICE_IDX; no layout
// of its own and no logic: one slice-controller partition (lsn_part_sctl:
// controller, lane receiver, credit input, combining of the groups) and
// LSN_MG_NUM MAC-group partitions (lsn_part_macgrp: LSN_MG_BLKS MAC blocks
// with their kernel banks each), connected by wires. The slice controllers
// and the MAC groups are one module each: slice and group index are inputs
// tied here.
// Latency: the broadcast reaches each group's copy register from the
// controller's flops (as the slice's copy registers before); the kernel-write
// bus copy of the slice (with kwr_half) reaches every group; the column
// hand-off (HW bits per block, block i from HW*i) leaves the MAC blocks'
// flops; events, status, performance and MBIST read data leave the
// slice-controller partition's output flops.
// Handshakes: the lane link runs on credits; the column hand-off on PRE's
// credits (credit_ret); events are one-cycle pulses with their address.
// Control: layer_cfg / pass_cfg stable through the layer / pass;
// layer_start, pass_start and flush are this slice's copies.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_slice #(
    parameter integer LCW       = 409,                        // LC_W of lsn_defs.vh
    parameter integer PCW       = 140,                        // PC_W of lsn_defs.vh
    parameter integer EW        = 42,                         // PXE_W of lsn_defs.vh
    parameter integer C         = `LSN_NUM_SLICES,
    parameter integer KB_AW     = $clog2(`LSN_KB_WORDS),
    parameter integer C_W       = (C > 1) ? $clog2(C) : 1,
    parameter integer SLICE_IDX = 0,
    // kernel-bank event address bits that cross: {block, word}
    parameter integer KM_EA_W   = 4 + $clog2(`LSN_KB_WORDS),
    parameter integer HW        = 128                         // LSN_HAND_W of lsn_defs.vh
) (
    input  wire               clk,
    input  wire               rst_n,
    // control (this slice's copies)
    input  wire [    LCW-1:0] layer_cfg,
    input  wire [    PCW-1:0] pass_cfg,
    input  wire               layer_start,
    input  wire               pass_start,
    input  wire               flush,
    // lane link from the input side
    input  wire               lx_valid,
    input  wire [     EW-1:0] lx_entry,
    output wire               lx_credit,
    // kernel-write bus copy and kernel state from the PRE partition
    input  wire               kw_valid,
    input  wire [    C_W-1:0] kw_slice,
    input  wire [       15:0] kw_be,
    input  wire [  KB_AW-1:0] kw_addr,
    input  wire [      255:0] kw_data,
    input  wire               kwr_half,       // bank half of the beat
    input  wire               kl_pass_done,
    // column hand-off to PRE
    input  wire               credit_ret,
    output wire               hand_valid,
    output wire [  16*HW-1:0] hand_data,
    // clock gating
    input  wire               cg_disable,
    input  wire               scan_mode,
    // error events to safety
    output wire               km_ce_ev,
    output wire               km_ue_ev,
    output wire [KM_EA_W-1:0] km_err_addr,
    output wire               par_ev,
    // error injection from safety
    input  wire [        1:0] inj_ecc,
    output wire               inj_done,
    input  wire               inj_par,
    output wire               inj_par_done,
    input  wire               inj_once,
    input  wire               par_once,
    // test: this partition's copy of the gated MBIST bus
    input  wire               scan_en,
    input  wire               mbist_en,
    input  wire [        7:0] mbist_id,
    input  wire [       15:0] mbist_addr,
    input  wire               mbist_we,
    input  wire [      143:0] mbist_wdata,
    output wire [      143:0] mbist_rdata,
    // status and performance
    output wire               mac_active,
    output wire               stall_barrier,
    output wire               slice_idle
);
  `include "lsn_defs.vh"

  localparam integer NG = LSN_MG_NUM;  // MAC groups
  localparam integer NB = LSN_MG_BLKS;  // MAC blocks per group
  localparam integer MG_EA_W = $clog2(NB) + KB_AW;  // group event address: {block, word}

  generate
    if (LCW != LC_W || PCW != PC_W || EW != PXE_W || C != LSN_C || KB_AW != LSN_KB_AW)
    begin : g_bad_param
      $error("lsn_part_slice: parameters differ from lsn_defs.vh");
    end
    if (KM_EA_W != 4 + LSN_KB_AW || LSN_MPS != 16 || NG * NB != LSN_MPS) begin : g_bad_ea
      $error("lsn_part_slice: the kernel-bank event address is {block[3:0], word}");
    end
    if (SLICE_IDX < 0 || SLICE_IDX >= C) begin : g_bad_idx
      $error("lsn_part_slice: SLICE_IDX out of range");
    end
    if (HW != LSN_HAND_W) begin : g_bad_hw
      $error("lsn_part_slice: HW differs from LSN_HAND_W");
    end
  endgenerate

  localparam [C_W-1:0] SIDX = SLICE_IDX[C_W-1:0];

  // broadcast, controller to groups
  wire                  bc_mac;
  wire [     KB_AW-1:0] bc_kaddr;
  wire [          15:0] bc_value;
  wire                  bc_orow;
  wire [           2:0] bc_slot;
  wire                  bc_hand;
  wire [           2:0] bc_hand_slot;
  // groups to controller
  wire [        NG-1:0] grp_km_ce_ev;
  wire [        NG-1:0] grp_km_ue_ev;
  wire [NG*MG_EA_W-1:0] grp_km_err_addr;
  wire [        NG-1:0] grp_inj_done;
  wire [    NG*144-1:0] grp_mbist_rdata;
  wire [        NG-1:0] grp_idle;
  // every block hands off in the same cycle: group 0 drives hand_valid
  // verilator lint_off UNUSEDSIGNAL
  wire [        NG-1:0] grp_hand_valid;
  // verilator lint_on UNUSEDSIGNAL

  // ------------------------------------------------------------------ slice controller
  lsn_part_sctl #(
      .LCW    (LCW),
      .PCW    (PCW),
      .EW     (EW),
      .KB_AW  (KB_AW),
      .NG     (NG),
      .C_W    (C_W),
      .KM_EA_W(KM_EA_W),
      .MG_EA_W(MG_EA_W)
  ) u_sctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_idx      (SIDX),
      .layer_cfg      (layer_cfg),
      .pass_cfg       (pass_cfg),
      .layer_start    (layer_start),
      .pass_start     (pass_start),
      .flush          (flush),
      .lx_valid       (lx_valid),
      .lx_entry       (lx_entry),
      .lx_credit      (lx_credit),
      .kl_pass_done   (kl_pass_done),
      .credit_ret     (credit_ret),
      .bc_mac         (bc_mac),
      .bc_kaddr       (bc_kaddr),
      .bc_value       (bc_value),
      .bc_orow        (bc_orow),
      .bc_slot        (bc_slot),
      .bc_hand        (bc_hand),
      .bc_hand_slot   (bc_hand_slot),
      .cg_disable     (cg_disable),
      .scan_mode      (scan_mode),
      .grp_km_ce_ev   (grp_km_ce_ev),
      .grp_km_ue_ev   (grp_km_ue_ev),
      .grp_km_err_addr(grp_km_err_addr),
      .grp_inj_done   (grp_inj_done),
      .grp_mbist_rdata(grp_mbist_rdata),
      .grp_idle       (grp_idle),
      .km_ce_ev       (km_ce_ev),
      .km_ue_ev       (km_ue_ev),
      .km_err_addr    (km_err_addr),
      .par_ev         (par_ev),
      .inj_done       (inj_done),
      .inj_par        (inj_par),
      .inj_par_done   (inj_par_done),
      .par_once       (par_once),
      .mbist_rdata    (mbist_rdata),
      .mac_active     (mac_active),
      .stall_barrier  (stall_barrier),
      .slice_idle     (slice_idle)
  );

  // ------------------------------------------------------------------ MAC groups
  genvar g;
  generate
    for (g = 0; g < NG; g = g + 1) begin : g_grp
      localparam [LSN_MG_W-1:0] GIDX = g;

      lsn_part_macgrp #(
          .NB     (NB),
          .C      (C),
          .KB_AW  (KB_AW),
          .C_W    (C_W),
          .G_W    (LSN_MG_W),
          .NPM_W  (PC_NP_M1_W),
          .MG_EA_W(MG_EA_W),
          .HW     (HW)
      ) u_grp (
          .clk         (clk),
          .rst_n       (rst_n),
          .slice_idx   (SIDX),
          .grp_idx     (GIDX),
          .cluster_log2(layer_cfg[LC_CLOG2+:LC_CLOG2_W]),
          .np_m1       (pass_cfg[PC_NP_M1+:PC_NP_M1_W]),
          .int8        (layer_cfg[LC_INT8]),
          .khalf       (pass_cfg[PC_KHALF]),
          .layer_start (layer_start),
          .pass_start  (pass_start),
          .flush       (flush),
          .bc_mac      (bc_mac),
          .bc_kaddr    (bc_kaddr),
          .bc_value    (bc_value),
          .bc_orow     (bc_orow),
          .bc_slot     (bc_slot),
          .bc_hand     (bc_hand),
          .bc_hand_slot(bc_hand_slot),
          .kw_valid    (kw_valid),
          .kw_slice    (kw_slice),
          .kw_be       (kw_be[NB*g+:NB]),
          .kw_addr     (kw_addr),
          .kw_data     (kw_data[NB*16*g+:NB*16]),
          .kwr_half    (kwr_half),
          .hand_valid  (grp_hand_valid[g]),
          .hand_data   (hand_data[NB*HW*g+:NB*HW]),
          .cg_disable  (cg_disable),
          .scan_mode   (scan_mode),
          .km_ce_ev    (grp_km_ce_ev[g]),
          .km_ue_ev    (grp_km_ue_ev[g]),
          .km_err_addr (grp_km_err_addr[MG_EA_W*g+:MG_EA_W]),
          .inj_ecc     (inj_ecc),
          .inj_once    (inj_once),
          .inj_done    (grp_inj_done[g]),
          .scan_en     (scan_en),
          .mbist_en    (mbist_en),
          .mbist_id    (mbist_id),
          .mbist_addr  (mbist_addr),
          .mbist_we    (mbist_we),
          .mbist_wdata (mbist_wdata),
          .mbist_rdata (grp_mbist_rdata[144*g+:144]),
          .grp_idle    (grp_idle[g])
      );
    end
  endgenerate

  assign hand_valid = grp_hand_valid[0];

endmodule
