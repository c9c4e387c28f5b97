// ----------------------------------------------------------------------------
// lsn_rdma: read DMA. AXI4 read manager for the descriptor fetch (client 0),
//   the kernel stream (client 1) and the input group streams (clients 2..9).
//
// Function: the request side (lsn_rdma_req: burst generators, slot policy
//   with a 256-beat lease per group and a slot kept for rsv_grp, AR buffer),
//   the response side (lsn_rdma_rsp: 16 slots, slot index = AXI ID, reorder
//   buffer, descriptor and kernel ports, timeout and error events) and the
//   staging side (lsn_rdma_stg: head-buffer RAM, group ports), connected by
//   wires; each side is one layout partition (partitions page). flush stops
//   issuing, drops all data and drains every outstanding R (r_ready high).
// Kernel: one region per kp_start (kp_koff, kp_kbytes, stable until the next
//   kp_start); kd_stop drops the rest of it; kd_gen flips with each start.
// Latency: kp_start -> first kernel AR after 7 cycles at the earliest;
//   R handshake -> descriptor/kernel beat valid after 5 cycles, group beat
//   after 9 cycles at the earliest; rd_idle shows the state of two cycles
//   before.
// Handshakes: valid/ready on AR, R and every client port; in_valid/in_data
//   follow in_sel in the same cycle. At most one AR grant every third cycle.
// ----------------------------------------------------------------------------
module lsn_rdma #(
    parameter integer LCW = 409,          // LC_W of lsn_defs.vh
    parameter integer PCW = 140,          // PC_W of lsn_defs.vh
    parameter integer DW  = `LSN_AXI_DW,  // AXI data width
    parameter integer IDW = `LSN_AXI_IDW  // AXI ID width
) (
    input  wire           clk,
    input  wire           rst_n,
    // sequencer
    input  wire           flush,
    input  wire [LCW-1:0] layer_cfg,
    input  wire [PCW-1:0] pass_cfg,
    input  wire           pass_start,     // inputs unless PC_RESID
    input  wire           kp_start,       // kernel stream: one kernel pass
    input  wire [   31:0] kp_koff,        // its blob offset
    input  wire [   31:0] kp_kbytes,      // its bytes
    input  wire [   31:0] axi_timeout,    // cycles; 0 disables
    // AXI read channels (core side of the crossing)
    output wire           ar_valid,
    input  wire           ar_ready,
    output wire [IDW-1:0] ar_id,
    output wire [   39:0] ar_addr,
    output wire [    7:0] ar_len,
    input  wire           r_valid,
    output wire           r_ready,
    input  wire [IDW-1:0] r_id,
    input  wire [ DW-1:0] r_data,
    input  wire [    1:0] r_resp,
    input  wire           r_last,         // checked against ar_len (rerr_ev)
    // descriptor client
    input  wire           dsc_req_valid,
    output wire           dsc_req_ready,
    input  wire [   39:0] dsc_req_addr,   // 128-byte aligned, 128 bytes
    output wire           dsc_valid,
    input  wire           dsc_ready,
    output wire [ DW-1:0] dsc_data,
    output wire           dsc_last,
    output wire           dsc_err,        // the fetch got SLVERR/DECERR
    // kernel stream
    output wire           kd_valid,
    input  wire           kd_ready,
    output wire [ DW-1:0] kd_data,
    output wire           kd_last,
    output wire           kd_gen,         // region generation of the beat
    input  wire           kd_stop,        // pulse: drop the rest of the kernel region
    // input group streams
    input  wire [    2:0] in_sel,         // group delivered on in_valid/in_data
    output wire [    7:0] in_avail,       // group g has a head beat
    input  wire [    2:0] rsv_grp,        // group kept a slot (the one the unpacker parses)
    output wire           in_valid,
    input  wire           in_ready,
    output wire [ DW-1:0] in_data,
    output wire           in_end,         // last beat of the group's stride region
    input  wire [    7:0] in_grp_done,    // pulse: group parsed, drop the rest
    // status and errors
    output wire           rd_idle,
    output wire           rd_beat,        // R handshake (performance counter)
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

  localparam integer BL = $clog2(DW / 8);  // beat-address bits

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_rdma: LCW/PCW differ from LC_W/PC_W");
    end
    if ((DW != 64 && DW != 128) || IDW != 4 || LSN_MAX_GROUPS != 8) begin : g_bad_param
      $error("lsn_rdma: DW must be 64 or 128, IDW 4 and 8 groups");
    end
  endgenerate

  // ---------------------------------------------------------------- between the sides
  wire          al_valid;  // allocation register (request side)
  wire [   3:0] al_id;
  wire [   3:0] al_cli;
  wire [   3:0] al_len;
  wire [ 39:BL] al_addr;
  wire          al_rlast;
  wire [   9:0] clr_cli;  // client clear register (request side)
  wire          kst_s1;
  wire          kgen;
  wire [  15:0] free_mask;  // slot table (response side)
  wire          fr_valid;
  wire [   3:0] fr_cli;
  wire          de_valid;
  wire [   3:0] de_cli;
  wire          rsp_idle;
  wire          sw_valid;  // staging register (response side)
  wire [   2:0] sw_grp;
  wire [DW+1:0] sw_data;
  wire [   1:0] sw_inj;
  wire [   7:0] lse_ret;  // staging side
  wire          stg_idle;
  wire          hbr_ce;
  wire          hbr_ue;
  wire [  10:0] hbr_row;
  wire [ 143:0] hbr_mbist_rdata;

  // ---------------------------------------------------------------- request side
  lsn_rdma_req #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW),
      .BL (BL)
  ) u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (pass_start),
      .kp_start     (kp_start),
      .kp_koff      (kp_koff),
      .kp_kbytes    (kp_kbytes),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .dsc_req_valid(dsc_req_valid),
      .dsc_req_ready(dsc_req_ready),
      .dsc_req_addr (dsc_req_addr),
      .kd_stop      (kd_stop),
      .in_grp_done  (in_grp_done),
      .rsv_grp      (rsv_grp),
      .al_valid     (al_valid),
      .al_id        (al_id),
      .al_cli       (al_cli),
      .al_len       (al_len),
      .al_addr      (al_addr),
      .al_rlast     (al_rlast),
      .clr_cli      (clr_cli),
      .kst_s1       (kst_s1),
      .kgen         (kgen),
      .free_mask    (free_mask),
      .fr_valid     (fr_valid),
      .fr_cli       (fr_cli),
      .de_valid     (de_valid),
      .de_cli       (de_cli),
      .rsp_idle     (rsp_idle),
      .lse_ret      (lse_ret),
      .stg_idle     (stg_idle),
      .rd_idle      (rd_idle)
  );

  // ---------------------------------------------------------------- response side
  lsn_rdma_rsp #(
      .DW (DW),
      .IDW(IDW),
      .BL (BL)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .kp_start       (kp_start),
      .kd_stop        (kd_stop),
      .axi_timeout    (axi_timeout),
      .r_valid        (r_valid),
      .r_ready        (r_ready),
      .r_id           (r_id),
      .r_data         (r_data),
      .r_resp         (r_resp),
      .r_last         (r_last),
      .dsc_valid      (dsc_valid),
      .dsc_ready      (dsc_ready),
      .dsc_data       (dsc_data),
      .dsc_last       (dsc_last),
      .dsc_err        (dsc_err),
      .kd_valid       (kd_valid),
      .kd_ready       (kd_ready),
      .kd_data        (kd_data),
      .kd_last        (kd_last),
      .kd_gen         (kd_gen),
      .al_valid       (al_valid),
      .al_id          (al_id),
      .al_cli         (al_cli),
      .al_len         (al_len),
      .al_addr        (al_addr),
      .al_rlast       (al_rlast),
      .clr_cli        (clr_cli),
      .kst_s1         (kst_s1),
      .kgen           (kgen),
      .free_mask      (free_mask),
      .fr_valid       (fr_valid),
      .fr_cli         (fr_cli),
      .de_valid       (de_valid),
      .de_cli         (de_cli),
      .rsp_idle       (rsp_idle),
      .sw_valid       (sw_valid),
      .sw_grp         (sw_grp),
      .sw_data        (sw_data),
      .sw_inj         (sw_inj),
      .hbr_ce         (hbr_ce),
      .hbr_ue         (hbr_ue),
      .hbr_row        (hbr_row),
      .hbr_mbist_rdata(hbr_mbist_rdata),
      .rd_beat        (rd_beat),
      .rerr_ev        (rerr_ev),
      .rerr_addr      (rerr_addr),
      .tmo_ev         (tmo_ev),
      .tmo_addr       (tmo_addr),
      .rob_ce_ev      (rob_ce_ev),
      .rob_ue_ev      (rob_ue_ev),
      .rob_err_addr   (rob_err_addr),
      .inj_ecc        (inj_ecc),
      .inj_done       (inj_done),
      .scan_en        (scan_en),
      .mbist_en       (mbist_en),
      .mbist_id       (mbist_id),
      .mbist_addr     (mbist_addr),
      .mbist_we       (mbist_we),
      .mbist_wdata    (mbist_wdata),
      .mbist_rdata    (mbist_rdata)
  );

  // ---------------------------------------------------------------- staging side
  lsn_rdma_stg #(
      .DW(DW)
  ) u_stg (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_valid       (sw_valid),
      .sw_grp         (sw_grp),
      .sw_data        (sw_data),
      .sw_inj         (sw_inj),
      .clr_grp        (clr_cli[9:2]),
      .lse_ret        (lse_ret),
      .stg_idle       (stg_idle),
      .in_sel         (in_sel),
      .in_avail       (in_avail),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_data        (in_data),
      .in_end         (in_end),
      .hbr_ce         (hbr_ce),
      .hbr_ue         (hbr_ue),
      .hbr_row        (hbr_row),
      .scan_en        (scan_en),
      .mbist_en       (mbist_en),
      .mbist_id       (mbist_id),
      .mbist_addr     (mbist_addr),
      .mbist_we       (mbist_we),
      .mbist_wdata    (mbist_wdata),
      .hbr_mbist_rdata(hbr_mbist_rdata)
  );

endmodule
