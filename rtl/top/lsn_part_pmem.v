// ----------------------------------------------------------------------------
// lsn_part_pmem: the input side's pixel-memory partition (partitions page,
// Input side, IDP-control partition).
// The unpacker's write queue and writer position (lsn_unpack_wq, fed by
// lsn_part_unpack) -> pixel memory (lsn_pixmem) <- the read ports of the
// eight row FSMs (lsn_part_rowfsm); the pixel memory's injection filter
// (lsn_bnd_inj); MBIST bus copies per bank; the input side's MBIST read-data
// register (the tracker's raw read data comes from lsn_part_idp).
// Latency: every output to another partition leaves a flop: the queue's
// credit flop, its writer-position and pass-done flops (to lsn_part_idp),
// the queue's busy flop, registered grants and answers to the row FSMs, one
// output register for the pixel memory's events and the MBIST read data,
// and the injection filter's done flop.
// Handshakes: queue entries on credits; row-FSM reads req/gnt, the grant seen
// one cycle late (the request is masked in the cycle after its grant);
// events one-cycle pulses.
// Control: layer_cfg / pass_cfg stable through the layer / pass; pass_start
// and flush are the input side's copies, LSN_BND_CTL_LAT after seq's, seen
// in the same cycle as lsn_part_idp.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_pmem #(
    parameter integer LCW     = 409,                   // LC_W of lsn_defs.vh
    parameter integer PCW     = 140,                   // PC_W of lsn_defs.vh
    parameter integer NFSM    = 8,                     // LSN_NFSM of lsn_defs.vh
    // event address bits that cross the boundary (the rest are zero)
    parameter integer PM_EA_W = $clog2(`LSN_PM_LINES)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // control (the input side's copies)
    input  wire [         LCW-1:0] layer_cfg,
    input  wire [         PCW-1:0] pass_cfg,
    input  wire                    pass_start,
    input  wire                    flush,
    // unpacker (lsn_part_unpack): write-queue link, tracker-write count
    input  wire                    wq_valid,
    input  wire [   PM_EA_W+141:0] wq_data,          // {last, row, grp, addr, line}
    output wire                    wq_credit,        // flop: a line of the queue is written
    input  wire                    wq_err,           // the queue is dropped (format error)
    input  wire                    trk_wr_valid,     // the queue counts the tracker writes
    // IDP-control partition (lsn_part_idp): writer position, queue status
    output wire [             9:0] wr_row,           // lsn_unpack_wq flops
    output wire [             2:0] wr_grp,
    output wire [     PM_EA_W-1:0] wr_line,
    output wire                    unp_pass_done,    // lsn_unpack_wq flop
    output wire                    wq_busy,          // flop: the queue holds or takes a line
    input  wire [           143:0] trk_mbist_rdata,  // the tracker RAM's raw read data
    // row FSMs (lsn_part_rowfsm): pixel-memory read ports
    input  wire [        NFSM-1:0] f_pm_rd_req,
    input  wire [NFSM*PM_EA_W-1:0] f_pm_rd_addr,
    output wire [        NFSM-1:0] f_pm_rd_gnt,      // flops: the grant of the last cycle
    output wire [        NFSM-1:0] f_pm_rd_valid,    // flops
    output wire [    NFSM*128-1:0] f_pm_rd_data,     // flops
    output wire [        NFSM-1:0] f_pm_rd_ue,       // flops
    // error events to safety
    output wire                    pm_ce_ev,
    output wire                    pm_ue_ev,
    output wire [     PM_EA_W-1:0] pm_err_addr,
    // error injection from safety
    input  wire [             1:0] inj_ecc_pm,
    output wire                    inj_done_pm,
    input  wire                    inj_once,
    // test: the block's MBIST port {wdata, we, addr, id, en} and PORT_ENABLE
    input  wire                    scan_en,
    input  wire [           169:0] mb_port,          // LSN_HB_MB_W
    input  wire                    mb_port_enable,
    output wire [           143:0] mbist_rdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer LA_W = LSN_PM_LA_W;
  localparam integer AW = 40;  // event address width
  localparam integer TRK_ENTRY_W = $clog2(LSN_TRK_ROWS * LSN_MAX_GROUPS);  // tracker entry
  localparam integer NB = LSN_PM_BANKS;
  // MBIST copy widths: the wider of a bank's and the tracker's address, as
  // the tracker's copy in lsn_part_idp (one width for the input side's copies)
  localparam integer MB_AW = (LSN_PM_BA_W > TRK_ENTRY_W) ? LSN_PM_BA_W : TRK_ENTRY_W;

  generate
    if (LCW != LC_W || PCW != PC_W || NFSM != LSN_NFSM) begin : g_bad_param
      $error("lsn_part_pmem: parameters differ from lsn_defs.vh");
    end
    if (PM_EA_W != LSN_PM_LA_W) begin : g_bad_ea
      $error("lsn_part_pmem: event address width differs from the unit's");
    end
  endgenerate

  // ------------------------------------------------------------------ injection filter
  wire [1:0] pm_inj;
  wire       pm_inj_done;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj_pm (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_pm),
      .once     (inj_once),
      .done_out (inj_done_pm),
      .req_unit (pm_inj),
      .done_unit(pm_inj_done)
  );

  // ------------------------------------------------------------------ write queue
  wire                pm_wr_req;
  wire                pm_wr_gnt;
  wire [    LA_W-1:0] pm_wr_addr;
  wire [       127:0] pm_wr_data;
  wire [    NFSM-1:0] pm_rd_req;
  wire [    NFSM-1:0] pm_rd_gnt;
  wire [    NFSM-1:0] pm_rd_valid;
  wire [NFSM*128-1:0] pm_rd_data;
  wire [    NFSM-1:0] pm_rd_ue;
  wire                pm_ce;
  wire                pm_ue;
  wire [      AW-1:0] pm_addr;
  wire [       143:0] pm_mbist_rdata;

  // write queue and writer position of the unpacker (its parser and line
  // assembly are in lsn_part_unpack); a line written returns its credit. The
  // writer position and pass done leave the queue's own flops to lsn_part_idp.
  wire                unp_restart = flush | (pass_start & ~pass_cfg[PC_RESID]);
  wire                wq_pop;
  wire                wq_busy_u;
  wire                unused_wq_ready;  // the credits keep the queue from overflowing
  reg                 wq_credit_q;
  reg                 wq_busy_q;

  lsn_unpack_wq #(
      .LINES(LSN_PM_LINES),
      .DEPTH(LSN_BND_WQ_DEPTH),
      .LCW  (LCW)
  ) u_unpack_wq (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (unp_restart | wq_err),
      .restart     (unp_restart),
      .layer_cfg   (layer_cfg),
      .push        (wq_valid),
      .push_ready  (unused_wq_ready),
      .push_data   (wq_data),
      .trk_wr_valid(trk_wr_valid),
      .pm_wr_req   (pm_wr_req),
      .pm_wr_gnt   (pm_wr_gnt),
      .pm_wr_addr  (pm_wr_addr),
      .pm_wr_data  (pm_wr_data),
      .pop         (wq_pop),
      .wr_row      (wr_row),
      .wr_grp      (wr_grp),
      .wr_line     (wr_line),
      .pass_done   (unp_pass_done),
      .busy        (wq_busy_u)
  );

  // The busy flop takes the queue's not-empty level or a push of this
  // cycle: a line in the queue in cycle t was there in t-1 or pushed in t-1,
  // so wq_busy is high in every cycle in which the queue holds a line
  // (lsn_part_idp's idle AND; partitions page, IDP-control partition).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_credit_q <= 1'b0;
      wq_busy_q   <= 1'b0;
    end else begin
      wq_credit_q <= wq_pop;
      wq_busy_q   <= wq_busy_u | wq_valid;
    end
  end

  assign wq_credit = wq_credit_q;
  assign wq_busy   = wq_busy_q;

  // ------------------------------------------------------------------ pixel memory
  // MBIST bus copies (partitions page, MBIST bus copies): copy b for
  // pixel-memory bank b; each registers MB_AW address bits and the bank's
  // 137-bit codeword
  wire [    NB-1:0] mb_en;
  wire [  NB*8-1:0] mb_id;
  wire [ NB*16-1:0] mb_addr;
  wire [    NB-1:0] mb_we;
  wire [NB*144-1:0] mb_wdata;

  lsn_bnd_mbcp #(
      .NCP(NB),
      .AW (MB_AW),
      .DW (LSN_LINE_W + 9)
  ) u_mbcp (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_enable(mb_port_enable),
      .mb_port    (mb_port),
      .cp_en      (mb_en),
      .cp_id      (mb_id),
      .cp_addr    (mb_addr),
      .cp_we      (mb_we),
      .cp_wdata   (mb_wdata)
  );

  lsn_pixmem #(
      .BANKS (LSN_PM_BANKS),
      .LINES (LSN_PM_LINES),
      .NFSM  (NFSM),
      .MB_NCP(NB)
  ) u_pixmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .pm_wr_req  (pm_wr_req),
      .pm_wr_gnt  (pm_wr_gnt),
      .pm_wr_addr (pm_wr_addr),
      .pm_wr_data (pm_wr_data),
      .rd_req     (pm_rd_req),
      .rd_gnt     (pm_rd_gnt),
      .rd_addr    (f_pm_rd_addr),
      .rd_valid   (pm_rd_valid),
      .rd_data    (pm_rd_data),
      .rd_ue      (pm_rd_ue),
      .ce_ev      (pm_ce),
      .ue_ev      (pm_ue),
      .err_addr   (pm_addr),
      .inj_ecc    (pm_inj),
      .inj_done   (pm_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mb_en),
      .mbist_id   (mb_id),
      .mbist_addr (mb_addr),
      .mbist_we   (mb_we),
      .mbist_wdata(mb_wdata),
      .mbist_rdata(pm_mbist_rdata)
  );

  // ------------------------------------------------------------------ row-FSM read ports
  // A row FSM sees its grant one cycle after the arbiter gave it, so in that
  // cycle its request register still shows the granted request: the
  // registered grant masks it. The answer is registered once after the
  // decode, so it comes LSN_PM_RD_LAT cycles after the grant the FSM sees.
  reg [    NFSM-1:0] gnt_q;
  reg [    NFSM-1:0] rvalid_q;
  reg [    NFSM-1:0] rue_q;
  reg [NFSM*128-1:0] rdata_q;

  assign pm_rd_req = f_pm_rd_req & ~gnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_q    <= {NFSM{1'b0}};
      rvalid_q <= {NFSM{1'b0}};
      rue_q    <= {NFSM{1'b0}};
    end else begin
      gnt_q    <= pm_rd_gnt;
      rvalid_q <= pm_rd_valid;
      rue_q    <= pm_rd_ue;
    end
  end

  always @(posedge clk) begin : p_rdata
    integer f;
    for (f = 0; f < NFSM; f = f + 1) begin
      if (pm_rd_valid[f]) rdata_q[f*128+:128] <= pm_rd_data[f*128+:128];
    end
  end

  assign f_pm_rd_gnt   = gnt_q;
  assign f_pm_rd_valid = rvalid_q;
  assign f_pm_rd_data  = rdata_q;
  assign f_pm_rd_ue    = rue_q;

  // ------------------------------------------------------------------ output register
  // One flop per event and for the MBIST read data, so that nothing but a
  // flop drives a port (partitions page). The MBIST read data ORs the banks'
  // and the tracker's raw read data (lsn_part_idp) in the stage it had with
  // the tracker in this partition, so LSN_MBIST_RD_LAT is unchanged.
  reg               pm_ce_q;
  reg               pm_ue_q;
  reg [PM_EA_W-1:0] pm_addr_q;
  reg [      143:0] mbist_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_ce_q       <= 1'b0;
      pm_ue_q       <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      pm_ce_q       <= pm_ce;
      pm_ue_q       <= pm_ue;
      mbist_rdata_q <= pm_mbist_rdata | trk_mbist_rdata;
    end
  end

  // The event address is a RAM word address: only its low bits cross (the
  // host side zero-extends it), so that no port bit is a constant.
  wire unused_ea_bits = ^pm_addr[AW-1:PM_EA_W];

  always @(posedge clk) begin
    if (pm_ce || pm_ue) pm_addr_q <= pm_addr[PM_EA_W-1:0];
  end

  assign pm_ce_ev    = pm_ce_q;
  assign pm_ue_ev    = pm_ue_q;
  assign pm_err_addr = pm_addr_q;
  assign mbist_rdata = mbist_rdata_q;

endmodule
