// ----------------------------------------------------------------------------
// lsn_rdma_rsp: response side of the read DMA (one layout partition).
//
// Function: the slot table with the R write stage and the timeout scan
//   (lsn_rdma_slots), the ROB with its in-order read scheduler and the
//   descriptor and kernel output FIFOs (lsn_rdma_rob), the kernel output
//   register, the descriptor and kernel ports; group beats leave on the
//   staging register (sw_*) to the staging side. Merges the ECC events,
//   the injection done and the MBIST read data of the ROB and the HBR.
// Latency: allocation (al_*, from the request side's allocation register)
//   opens its slot at the end of the cycle it is shown; R handshake ->
//   descriptor beat valid after 5 cycles, kernel beat after 6.
// Handshakes: valid/ready on R (r_ready always high) and on the descriptor
//   and kernel ports; sw_* is a push without back-pressure. Every output
//   toward the other two sides is a flop: free_mask, fr_*, de_*, rsp_idle,
//   sw_*. An HBR injection takes the request of the cycle before its write.
// ----------------------------------------------------------------------------
module lsn_rdma_rsp #(
    parameter integer DW  = `LSN_AXI_DW,             // AXI data width
    parameter integer IDW = `LSN_AXI_IDW,            // AXI ID width
    parameter integer BL  = $clog2(`LSN_AXI_DW / 8)  // beat-address bits
) (
    input  wire           clk,
    input  wire           rst_n,
    // sequencer and kernel loader
    input  wire           flush,
    input  wire           kp_start,         // kernel stream: one kernel pass
    input  wire           kd_stop,          // pulse: drop the rest of the kernel region
    input  wire [   31:0] axi_timeout,      // cycles; 0 disables
    // AXI R (core side of the crossing)
    input  wire           r_valid,
    output wire           r_ready,
    input  wire [IDW-1:0] r_id,
    input  wire [ DW-1:0] r_data,
    input  wire [    1:0] r_resp,
    input  wire           r_last,           // checked against the burst length (rerr_ev)
    // descriptor client
    output wire           dsc_valid,
    input  wire           dsc_ready,
    output wire [ DW-1:0] dsc_data,
    output wire           dsc_last,
    output wire           dsc_err,          // the fetch got SLVERR/DECERR
    // kernel stream
    output wire           kd_valid,
    input  wire           kd_ready,
    output wire [ DW-1:0] kd_data,
    output wire           kd_last,
    output wire           kd_gen,           // region generation of the beat
    // from the request side (its flops)
    input  wire           al_valid,
    input  wire [    3:0] al_id,
    input  wire [    3:0] al_cli,
    input  wire [    3:0] al_len,
    input  wire [  39:BL] al_addr,          // burst address, beat aligned
    input  wire           al_rlast,
    input  wire [    9:0] clr_cli,          // client cleared this cycle
    input  wire           kst_s1,           // kernel start stage
    input  wire           kgen,             // kernel region generation
    // to the request side (flops)
    output wire [   15:0] free_mask,        // slot s free
    output wire           fr_valid,         // read-out free
    output wire [    3:0] fr_cli,
    output wire           de_valid,         // drop engine's pick
    output wire [    3:0] de_cli,
    output wire           rsp_idle,         // registered
    // to the staging side (staging register, flops)
    output wire           sw_valid,
    output wire [    2:0] sw_grp,
    output wire [ DW+1:0] sw_data,          // {err, end, data}
    output wire [    1:0] sw_inj,           // injection kind of this beat's HBR write
    // from the staging side (its flops; raw MBIST read data)
    input  wire           hbr_ce,
    input  wire           hbr_ue,
    input  wire [   10:0] hbr_row,          // HBR row of the event
    input  wire [  143:0] hbr_mbist_rdata,
    // status and errors
    output wire           rd_beat,          // R handshake (performance counter)
    output wire           rerr_ev,
    output wire [   39:0] rerr_addr,
    output wire           tmo_ev,
    output wire [   39:0] tmo_addr,
    output wire           rob_ce_ev,
    output wire           rob_ue_ev,
    output wire [   39:0] rob_err_addr,
    input  wire [    1:0] inj_ecc,
    output wire           inj_done,
    // MBIST and scan
    input  wire           scan_en,
    input  wire           mbist_en,
    input  wire [    7:0] mbist_id,
    input  wire [   15:0] mbist_addr,
    input  wire           mbist_we,
    input  wire [  143:0] mbist_wdata,
    output wire [  143:0] mbist_rdata
);

  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer NGRP = LSN_MAX_GROUPS;
  localparam integer NCLI = 2 + NGRP;
  localparam integer CLI_W = 4;
  localparam integer CLI_DSC = 0;
  localparam integer CLI_KER = 1;
  localparam integer CLI_GRP = 2;  // group g is client CLI_GRP + g
  localparam integer NDIR = 2;  // descriptor and kernel: output FIFOs fed from the ROB

  generate
    if ((DW != 64 && DW != 128) || IDW != 4 || NGRP != 8 || BL != $clog2(
            DW / 8
        )) begin : g_bad_param
      $error("lsn_rdma_rsp: DW must be 64 or 128, IDW 4, 8 groups, BL log2 of the beat bytes");
    end
    if (LSN_RD_HBR_ROW_W != 11) begin : g_bad_row
      $error("lsn_rdma_rsp: hbr_row is 11 bits (lsn_bnd_defs.vh)");
    end
  endgenerate

  // ---------------------------------------------------------------- slots
  wire             fr_valid_w;
  wire [      3:0] fr_id;
  wire [CLI_W-1:0] fr_cli_w;
  wire             fe_valid;
  wire [      3:0] fe_id;
  wire [CLI_W-1:0] fe_cli;
  wire             rob_wr_en;
  wire [      7:0] rob_wr_addr;
  wire [   DW-1:0] rob_wr_data;
  wire [     79:0] slot_rcv;
  wire [     63:0] slot_len;
  wire [     15:0] slot_rlast;
  wire [     15:0] slot_err;

  lsn_rdma_slots #(
      .DW   (DW),
      .NCLI (NCLI),
      .CLI_W(CLI_W)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .al_valid   (al_valid),
      .al_id      (al_id),
      .al_cli     (al_cli),
      .al_addr    ({al_addr, {BL{1'b0}}}),
      .al_len     (al_len),
      .al_rlast   (al_rlast),
      .free_mask  (free_mask),
      .drop_cli   (clr_cli),
      .fr_valid   (fr_valid_w),
      .fr_id      (fr_id),
      .fr_cli     (fr_cli_w),
      .fe_valid   (fe_valid),
      .fe_id      (fe_id),
      .fe_cli     (fe_cli),
      .de_valid   (de_valid),
      .de_cli     (de_cli),
      .r_valid    (r_valid),
      .r_ready    (r_ready),
      .r_id       (r_id),
      .r_data     (r_data),
      .r_resp     (r_resp),
      .r_last     (r_last),
      .rob_wr_en  (rob_wr_en),
      .rob_wr_addr(rob_wr_addr),
      .rob_wr_data(rob_wr_data),
      .slot_rcv   (slot_rcv),
      .slot_len   (slot_len),
      .slot_rlast (slot_rlast),
      .slot_err   (slot_err),
      .axi_timeout(axi_timeout),
      .rerr_ev    (rerr_ev),
      .rerr_addr  (rerr_addr),
      .tmo_ev     (tmo_ev),
      .tmo_addr   (tmo_addr)
  );

  assign fr_valid = fr_valid_w;
  assign fr_cli   = fr_cli_w;

  // ---------------------------------------------------------------- ROB
  wire [   NDIR-1:0] hb_valid;
  wire [   NDIR-1:0] hb_ready;
  wire [NDIR*DW-1:0] hb_data;
  wire [   NDIR-1:0] hb_end;
  wire [   NDIR-1:0] hb_err;
  wire               dlv_idle;
  wire               rob_ce;
  wire               rob_ue;
  wire [       39:0] rob_addr;
  wire               rob_inj_done;
  wire [      143:0] rob_mbist_rdata;

  lsn_rdma_rob #(
      .DW      (DW),
      .NCLI    (NCLI),
      .CLI_W   (CLI_W),
      .NDIR    (NDIR),
      .HB_DEPTH(4),
      .OF_DEPTH(16)
  ) u_rob (
      .clk        (clk),
      .rst_n      (rst_n),
      .al_valid   (al_valid),
      .al_id      (al_id),
      .al_cli     (al_cli),
      .clr_cli    (clr_cli),
      .slot_rcv   (slot_rcv),
      .slot_len   (slot_len),
      .slot_rlast (slot_rlast),
      .slot_err   (slot_err),
      .fr_valid   (fr_valid_w),
      .fr_id      (fr_id),
      .fr_cli     (fr_cli_w),
      .rob_wr_en  (rob_wr_en),
      .rob_wr_addr(rob_wr_addr),
      .rob_wr_data(rob_wr_data),
      .hb_valid   (hb_valid),
      .hb_ready   (hb_ready),
      .hb_data    (hb_data),
      .hb_end     (hb_end),
      .hb_err     (hb_err),
      .sw_valid   (sw_valid),
      .sw_grp     (sw_grp),
      .sw_data    (sw_data),
      .dlv_idle   (dlv_idle),
      .ce_ev      (rob_ce),
      .ue_ev      (rob_ue),
      .err_addr   (rob_addr),
      .inj_ecc    (inj_ecc),
      .inj_done   (rob_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(rob_mbist_rdata)
  );

  // ---------------------------------------------------------------- HBR injection
  // The HBR's write is one cycle after the group beat enters the staging
  // register, in the staging side. sw_inj carries the request of the cycle
  // before that write when that cycle has no R beat (so the write's cycle
  // has no ROB write), no ROB write and no HBR injection: one request
  // cycle corrupts one word, and a ONCE request, masked by the filter from
  // the cycle after its done, is taken once. hbr_take is the HBR wrapper's
  // injection done, from the same flops and inputs as its functional write.
  reg  [1:0] sw_inj_q;
  wire [7:0] grp_clr = clr_cli[CLI_GRP+:NGRP];
  wire       hbr_mb = mbist_en & (mbist_id == LSN_MB_ID_RHB[7:0]);
  wire       hbr_wr = sw_valid & ~grp_clr[sw_grp] & ~scan_en & ~hbr_mb;
  wire       hbr_take = hbr_wr & (|sw_inj_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_inj_q <= 2'b00;
    end else if (r_valid || rob_wr_en || hbr_take) begin
      sw_inj_q <= 2'b00;
    end else begin
      sw_inj_q <= inj_ecc;
    end
  end

  assign sw_inj   = sw_inj_q;
  assign inj_done = rob_inj_done | hbr_take;

  // both buffers report through the ROB sources; the ROB row wins when both
  // decode an error in one cycle (HBR rows from 0x800)
  wire [39:0] hbr_addr = {{(39 - LSN_RD_HBR_ROW_W) {1'b0}}, 1'b1, hbr_row};

  assign rob_ce_ev    = rob_ce | hbr_ce;
  assign rob_ue_ev    = rob_ue | hbr_ue;
  assign rob_err_addr = (rob_ce | rob_ue) ? rob_addr : hbr_addr;
  assign mbist_rdata  = rob_mbist_rdata | hbr_mbist_rdata;

  // ---------------------------------------------------------------- kernel output register
  // The beat offered on kd_* is held here with its region generation: a
  // dropped region's beat already offered stays offered until taken
  // (valid/ready), and the consumer drops it by its generation.
  reg           kh_v_q;
  reg           kh_last_q;
  reg           kh_gen_q;
  reg  [DW-1:0] kh_data_q;
  wire          kh_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kh_v_q <= 1'b0;
    end else if (flush) begin
      kh_v_q <= 1'b0;
    end else if (kh_load) begin
      kh_v_q <= 1'b1;
    end else if (kd_ready) begin
      kh_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (kh_load) begin
      kh_data_q <= hb_data[CLI_KER*DW+:DW];
      kh_last_q <= hb_end[CLI_KER];
      kh_gen_q  <= kgen;
    end
  end

  // ---------------------------------------------------------------- client ports
  // A client being cleared shows no beat in the clear cycle. The kernel
  // client's FIFO shows none from kp_start or kd_stop until its clear either,
  // so no beat of a dropped region enters the kernel output register then.
  wire [NDIR-1:0] kmask = {kp_start | kst_s1 | kd_stop, 1'b0};
  wire [NDIR-1:0] hb_show = hb_valid & ~clr_cli[NDIR-1:0] & ~kmask;

  assign kh_load = hb_show[CLI_KER] & (~kh_v_q | kd_ready) & ~flush;

  assign dsc_valid = hb_show[CLI_DSC];
  assign dsc_data  = hb_data[CLI_DSC*DW+:DW];
  assign dsc_last  = hb_end[CLI_DSC];
  assign dsc_err   = hb_err[CLI_DSC];
  assign kd_valid  = kh_v_q;
  assign kd_data   = kh_data_q;
  assign kd_last   = kh_last_q;
  assign kd_gen    = kh_gen_q;

  assign hb_ready[CLI_DSC] = dsc_ready & hb_show[CLI_DSC];
  assign hb_ready[CLI_KER] = kh_load;

  // ---------------------------------------------------------------- status
  reg rsp_idle_q;
  reg rd_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_idle_q <= 1'b0;
      rd_beat_q  <= 1'b0;
    end else begin
      rsp_idle_q <= (&free_mask) & dlv_idle & ~kh_v_q;
      rd_beat_q  <= r_valid & r_ready;
    end
  end

  assign rsp_idle = rsp_idle_q;
  assign rd_beat  = rd_beat_q;

  // fe_* and fe_id are used inside the slot table (the request side forms
  // its own free event from fr_* and de_*); the kernel's error bit is not
  // delivered (kernel beats carry no error).
  wire unused_ok = ^{fe_valid, fe_id, fe_cli, hb_err[CLI_KER]};

endmodule
