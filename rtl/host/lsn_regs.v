// ----------------------------------------------------------------------------
// lsn_regs: APB register block of Lesath-NPU (core clock domain).
//
// Decodes the register map of the registers page for offsets outside
// 0x080..0x1FF and forwards that range to lsn_safety over the sreg_* port.
// Holds CTRL, the job head, the limits, IRQ status and enable, the LAST_*
// results and MBIST_CTRL; drives the doorbell push and abort pulses to
// lsn_seq and the interrupt.
// Handshake: one transfer at a time from lsn_apb_cdc. req_ev in cycle T is
// registered (stage 1); T+1 decodes, writes and strobes sreg_*; T+2 takes the
// local or the safety read data; rsp_ev is high in T+3 (fixed latency 3).
// job_push and sw_abort are one-cycle pulses in T+2. irq is a flop of
// |(IRQ_STATUS & IRQ_ENABLE): an event in cycle E raises it in E+2. irq_pend
// is high while an event is at the inputs or irq is not yet the OR (E, E+1).
// ----------------------------------------------------------------------------
module lsn_regs (
    input  wire        clk,
    input  wire        rst_n,
    // APB crossing, core side (lsn_apb_cdc)
    input  wire        req_ev,
    input  wire        req_write,
    input  wire [11:0] req_addr,
    input  wire [31:0] req_wdata,
    input  wire [ 3:0] req_strb,
    output wire        rsp_ev,
    output wire [31:0] rsp_rdata,
    output wire        rsp_slverr,
    output wire        apb_busy,
    // lsn_seq register group
    output wire        job_push,
    output wire [39:0] job_head,
    input  wire        job_full,
    input  wire [ 2:0] job_count,
    output wire        sw_abort,
    output wire [31:0] drain_limit,
    input  wire        seq_busy,
    input  wire        seq_drain_tmo,
    input  wire        irq_layer_ev,
    input  wire        irq_chain_ev,
    input  wire        irq_abort_ev,
    input  wire        irq_error_ev,
    input  wire        last_ev,
    input  wire [31:0] last_status,
    input  wire [39:0] last_desc,
    input  wire [31:0] last_out_bytes,
    input  wire [31:0] last_out_crc,
    input  wire [31:0] last_kernel_crc,
    // block status
    input  wire        units_idle,
    input  wire [ 1:0] qch_state,
    input  wire        mbist_en,
    input  wire        irq_fault_ev,
    // control fields to other units
    output wire        cg_disable,
    output wire        qch_accept_after_chain,
    output wire [31:0] watchdog_limit,
    output wire [31:0] axi_timeout,
    output wire        mbist_port_enable,
    // register port of lsn_safety (0x080..0x1FF)
    output wire        sreg_wr,
    output wire        sreg_rd,
    output wire [11:0] sreg_addr,
    output wire [31:0] sreg_wdata,
    output wire [ 3:0] sreg_strb,
    input  wire [31:0] sreg_rdata,
    input  wire        sreg_slverr,
    // interrupt
    output wire        irq,
    // to lsn_qch: an interrupt event or an irq change is in flight
    output wire        irq_pend
);
  `include "lsn_defs.vh"
  `include "lsn_regmap.vh"

  localparam integer IRQ_NUM = 5;
  localparam integer HEAD_LO_LSB = LSN_F_JOB_HEAD_LO_ADDR;
  localparam integer HEAD_HI_W = LSN_F_JOB_HEAD_HI_ADDR_W;
  localparam integer LDESC_HI_W = LSN_F_LAST_DESC_HI_ADDR_W;

  // Constant identification words.
  localparam [3:0] CFG_ID_V = LSN_CFG_ID[3:0];
  localparam [7:0] CFG_SLICES_V = LSN_C[7:0];
  localparam [11:0] CFG_MACS_V = LSN_M[11:0];
  localparam [7:0] CFG_BANKS_V = LSN_PM_BANKS[7:0];
  localparam [15:0] CFG_KBW_V = LSN_KB_WORDS[15:0];
  localparam [7:0] CFG_AXIB_V = LSN_AXI_SW[7:0];
  localparam [7:0] CFG_PML_V = LSN_PM_LA_W[7:0];
  localparam [15:0] CFG_TRK_V = LSN_TRK_ROWS[15:0];
  localparam [3:0] CFG_GRP_V = LSN_MAX_GROUPS[3:0];
  localparam [11:0] CFG_MAXK_V = LSN_MAX_K[11:0];
  localparam [31:0] CONFIG0_V = {CFG_BANKS_V, CFG_MACS_V, CFG_SLICES_V, CFG_ID_V};
  localparam [31:0] CONFIG1_V = {CFG_PML_V, CFG_AXIB_V, CFG_KBW_V};
  localparam [31:0] CONFIG2_V = {CFG_MAXK_V, CFG_GRP_V, CFG_TRK_V};

  generate
    if (LSN_F_CONFIG0_SLICES != 4 || LSN_F_CONFIG0_MACS != 12 || LSN_F_CONFIG0_PM_BANKS != 24 ||
        LSN_F_CONFIG1_AXI_BYTES != 16 || LSN_F_CONFIG1_PM_LINES_LOG2 != 24 ||
        LSN_F_CONFIG2_MAX_GROUPS != 16 || LSN_F_CONFIG2_MAX_KERNEL != 20) begin : g_cfg_layout
      $error("lsn_regs: CONFIG field layout differs from the packing in this module");
    end
    if (LSN_C > 255 || LSN_M > 4095 || LSN_PM_BANKS > 255 || LSN_KB_WORDS > 65535 ||
        LSN_MAX_GROUPS > 15 || LSN_TRK_ROWS > 65535) begin : g_cfg_range
      $error("lsn_regs: a configuration figure does not fit its CONFIG field");
    end
  endgenerate

  // --------------------------------------------------------------- stage 1: request
  reg        acc_s1;
  reg        wr_s1;
  reg [11:0] addr_s1;
  reg [31:0] wdata_s1;
  reg [ 3:0] strb_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_s1 <= 1'b0;
    end else begin
      acc_s1 <= req_ev;
    end
  end

  always @(posedge clk) begin
    if (req_ev) begin
      wr_s1    <= req_write;
      addr_s1  <= req_addr;
      wdata_s1 <= req_wdata;
      strb_s1  <= req_strb;
    end
  end

  wire sf_sel_s1 = (addr_s1 >= LSN_R_SAFETY_FIRST) && (addr_s1 <= LSN_R_SAFETY_LAST);
  wire lwr_s1 = acc_s1 && wr_s1 && !sf_sel_s1;
  wire [31:0] bmask_s1 = {{8{strb_s1[3]}}, {8{strb_s1[2]}}, {8{strb_s1[1]}}, {8{strb_s1[0]}}};

  // One-hot write selects of the local registers.
  wire we_ctrl = lwr_s1 && (addr_s1 == LSN_R_CTRL);
  wire we_head_lo = lwr_s1 && (addr_s1 == LSN_R_JOB_HEAD_LO);
  wire we_head_hi = lwr_s1 && (addr_s1 == LSN_R_JOB_HEAD_HI);
  wire we_doorbell = lwr_s1 && (addr_s1 == LSN_R_DOORBELL);
  wire we_drain = lwr_s1 && (addr_s1 == LSN_R_DRAIN_LIMIT);
  wire we_wdog = lwr_s1 && (addr_s1 == LSN_R_WATCHDOG_LIMIT);
  wire we_axitmo = lwr_s1 && (addr_s1 == LSN_R_AXI_TIMEOUT);
  wire we_irq_st = lwr_s1 && (addr_s1 == LSN_R_IRQ_STATUS);
  wire we_irq_en = lwr_s1 && (addr_s1 == LSN_R_IRQ_ENABLE);
  wire we_mbist = lwr_s1 && (addr_s1 == LSN_R_MBIST_CTRL);

  // Field write enables: a one-bit field is written when its byte lane is.
  wire we_abort = we_ctrl && strb_s1[LSN_F_CTRL_ABORT/8];
  wire we_qaac = we_ctrl && strb_s1[LSN_F_CTRL_QCH_ACCEPT_AFTER_CHAIN/8];
  wire we_cgd = we_ctrl && strb_s1[LSN_F_CTRL_CG_DISABLE/8];
  wire we_mbpe = we_mbist && strb_s1[LSN_F_MBIST_CTRL_PORT_ENABLE/8];

  // --------------------------------------------------------------- control registers
  reg qaac_q;
  reg cgd_q;
  reg [31:HEAD_LO_LSB] head_lo_q;
  reg [HEAD_HI_W-1:0] head_hi_q;
  reg [31:0] drain_q;
  reg [31:0] wdog_q;
  reg [31:0] axitmo_q;
  reg [IRQ_NUM-1:0] irq_en_q;
  reg mbpe_q;
  reg push_q;
  reg abort_q;

  wire [31:0] head_lo_full = {head_lo_q, {HEAD_LO_LSB{1'b0}}};
  wire [31:HEAD_LO_LSB] head_lo_d = (head_lo_q & ~bmask_s1[31:HEAD_LO_LSB]) |
      (wdata_s1[31:HEAD_LO_LSB] & bmask_s1[31:HEAD_LO_LSB]);
  wire [HEAD_HI_W-1:0] head_hi_d = (head_hi_q & ~bmask_s1[HEAD_HI_W-1:0]) |
      (wdata_s1[HEAD_HI_W-1:0] & bmask_s1[HEAD_HI_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qaac_q    <= LSN_R_CTRL_RST[LSN_F_CTRL_QCH_ACCEPT_AFTER_CHAIN];
      cgd_q     <= LSN_R_CTRL_RST[LSN_F_CTRL_CG_DISABLE];
      head_lo_q <= LSN_R_JOB_HEAD_LO_RST[31:HEAD_LO_LSB];
      head_hi_q <= LSN_R_JOB_HEAD_HI_RST[HEAD_HI_W-1:0];
      drain_q   <= LSN_R_DRAIN_LIMIT_RST;
      wdog_q    <= LSN_R_WATCHDOG_LIMIT_RST;
      axitmo_q  <= LSN_R_AXI_TIMEOUT_RST;
      irq_en_q  <= LSN_R_IRQ_ENABLE_RST[IRQ_NUM-1:0];
      mbpe_q    <= LSN_R_MBIST_CTRL_RST[LSN_F_MBIST_CTRL_PORT_ENABLE];
    end else begin
      if (we_qaac) qaac_q <= wdata_s1[LSN_F_CTRL_QCH_ACCEPT_AFTER_CHAIN];
      if (we_cgd) cgd_q <= wdata_s1[LSN_F_CTRL_CG_DISABLE];
      if (we_head_lo) head_lo_q <= head_lo_d;
      if (we_head_hi) head_hi_q <= head_hi_d;
      if (we_drain) drain_q <= (drain_q & ~bmask_s1) | (wdata_s1 & bmask_s1);
      if (we_wdog) wdog_q <= (wdog_q & ~bmask_s1) | (wdata_s1 & bmask_s1);
      if (we_axitmo) axitmo_q <= (axitmo_q & ~bmask_s1) | (wdata_s1 & bmask_s1);
      if (we_irq_en && strb_s1[0]) irq_en_q <= wdata_s1[IRQ_NUM-1:0];
      if (we_mbpe) mbpe_q <= wdata_s1[LSN_F_MBIST_CTRL_PORT_ENABLE];
    end
  end

  // Doorbell and abort pulses. Only this block pushes, so job_full sampled in
  // the decode cycle cannot rise before the push in the next cycle.
  wire push_d = we_doorbell && !job_full;
  wire db_err_s1 = we_doorbell && job_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q  <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      push_q  <= push_d;
      abort_q <= we_abort && wdata_s1[LSN_F_CTRL_ABORT];
    end
  end

  // --------------------------------------------------------------- interrupt
  reg  [IRQ_NUM-1:0] irq_st_q;
  reg                irq_q;
  wire [IRQ_NUM-1:0] irq_set;
  wire [IRQ_NUM-1:0] irq_clr;

  assign irq_set[LSN_F_IRQ_STATUS_LAYER_DONE] = irq_layer_ev;
  assign irq_set[LSN_F_IRQ_STATUS_CHAIN_DONE] = irq_chain_ev;
  assign irq_set[LSN_F_IRQ_STATUS_ABORT_DONE] = irq_abort_ev;
  assign irq_set[LSN_F_IRQ_STATUS_ERROR] = irq_error_ev;
  assign irq_set[LSN_F_IRQ_STATUS_FAULT] = irq_fault_ev;
  assign irq_clr = (we_irq_st && strb_s1[0]) ? wdata_s1[IRQ_NUM-1:0] : {IRQ_NUM{1'b0}};
  wire irq_d = |(irq_st_q & irq_en_q);

  // A set event wins over a clearing write in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_st_q <= LSN_R_IRQ_STATUS_RST[IRQ_NUM-1:0];
      irq_q    <= 1'b0;
    end else begin
      irq_st_q <= (irq_st_q & ~irq_clr) | irq_set;
      irq_q    <= irq_d;
    end
  end

  // --------------------------------------------------------------- last-layer results
  reg [          31:0] last_status_q;
  reg [          31:0] last_desc_lo_q;
  reg [LDESC_HI_W-1:0] last_desc_hi_q;
  reg [          31:0] last_bytes_q;
  reg [          31:0] last_ocrc_q;
  reg [          31:0] last_kcrc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_status_q  <= 32'd0;
      last_desc_lo_q <= 32'd0;
      last_desc_hi_q <= {LDESC_HI_W{1'b0}};
      last_bytes_q   <= 32'd0;
      last_ocrc_q    <= 32'd0;
      last_kcrc_q    <= 32'd0;
    end else if (last_ev) begin
      last_status_q  <= last_status;
      last_desc_lo_q <= last_desc[31:0];
      last_desc_hi_q <= last_desc[32+:LDESC_HI_W];
      last_bytes_q   <= last_out_bytes;
      last_ocrc_q    <= last_out_crc;
      last_kcrc_q    <= last_kernel_crc;
    end
  end

  // --------------------------------------------------------------- read multiplexer
  reg [31:0] lrd;
  reg        lhit;

  always @(*) begin
    lrd  = 32'd0;
    lhit = 1'b1;
    case (addr_s1)
      LSN_R_ID:              lrd = LSN_R_ID_RST;
      LSN_R_CONFIG0:         lrd = CONFIG0_V;
      LSN_R_CONFIG1:         lrd = CONFIG1_V;
      LSN_R_CONFIG2:         lrd = CONFIG2_V;
      LSN_R_CTRL: begin
        lrd[LSN_F_CTRL_QCH_ACCEPT_AFTER_CHAIN] = qaac_q;
        lrd[LSN_F_CTRL_CG_DISABLE]             = cgd_q;
      end
      LSN_R_STATUS: begin
        lrd[LSN_F_STATUS_BUSY]                                = seq_busy;
        lrd[LSN_F_STATUS_IDLE]                                = !seq_busy && units_idle;
        lrd[LSN_F_STATUS_DRAIN_TIMEOUT]                       = seq_drain_tmo;
        lrd[LSN_F_STATUS_JOB_COUNT+:LSN_F_STATUS_JOB_COUNT_W] = job_count;
        lrd[LSN_F_STATUS_JOB_FULL]                            = job_full;
        lrd[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W] = qch_state;
      end
      LSN_R_JOB_HEAD_LO:     lrd = head_lo_full;
      LSN_R_JOB_HEAD_HI:     lrd[HEAD_HI_W-1:0] = head_hi_q;
      LSN_R_DOORBELL:        lrd = 32'd0;
      LSN_R_DRAIN_LIMIT:     lrd = drain_q;
      LSN_R_WATCHDOG_LIMIT:  lrd = wdog_q;
      LSN_R_AXI_TIMEOUT:     lrd = axitmo_q;
      LSN_R_IRQ_STATUS:      lrd[IRQ_NUM-1:0] = irq_st_q;
      LSN_R_IRQ_ENABLE:      lrd[IRQ_NUM-1:0] = irq_en_q;
      LSN_R_LAST_STATUS:     lrd = last_status_q;
      LSN_R_LAST_DESC_LO:    lrd = last_desc_lo_q;
      LSN_R_LAST_DESC_HI:    lrd[LDESC_HI_W-1:0] = last_desc_hi_q;
      LSN_R_LAST_OUT_BYTES:  lrd = last_bytes_q;
      LSN_R_LAST_OUT_CRC:    lrd = last_ocrc_q;
      LSN_R_LAST_KERNEL_CRC: lrd = last_kcrc_q;
      LSN_R_MBIST_CTRL: begin
        lrd[LSN_F_MBIST_CTRL_PORT_ENABLE] = mbpe_q;
        lrd[LSN_F_MBIST_CTRL_ACTIVE]      = mbpe_q && mbist_en;
      end
      default:               lhit = 1'b0;
    endcase
  end

  // --------------------------------------------------------------- stage 2 and response
  reg         acc_s2;
  reg         sf_sel_s2;
  reg  [31:0] lrd_s2;
  reg         lerr_s2;
  reg         rsp_ev_q;
  reg  [31:0] rsp_rdata_q;
  reg         rsp_slverr_q;

  // Local error: unmapped address (bits 1:0 set never match) or doorbell while full.
  wire        lerr_s1 = !lhit || db_err_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_s2       <= 1'b0;
      rsp_ev_q     <= 1'b0;
      rsp_rdata_q  <= 32'd0;
      rsp_slverr_q <= 1'b0;
    end else begin
      acc_s2   <= acc_s1;
      rsp_ev_q <= acc_s2;
      if (acc_s2) begin
        rsp_rdata_q  <= sf_sel_s2 ? sreg_rdata : lrd_s2;
        rsp_slverr_q <= sf_sel_s2 ? sreg_slverr : lerr_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (acc_s1) begin
      sf_sel_s2 <= sf_sel_s1;
      lerr_s2   <= lerr_s1;
      lrd_s2    <= (wr_s1 || lerr_s1) ? 32'd0 : lrd;
    end
  end

  // --------------------------------------------------------------- outputs
  assign rsp_ev                 = rsp_ev_q;
  assign rsp_rdata              = rsp_rdata_q;
  assign rsp_slverr             = rsp_slverr_q;
  assign apb_busy               = acc_s1 || acc_s2 || rsp_ev_q;
  assign job_push               = push_q;
  assign job_head               = {head_hi_q, head_lo_full};
  assign sw_abort               = abort_q;
  assign drain_limit            = drain_q;
  assign cg_disable             = cgd_q;
  assign qch_accept_after_chain = qaac_q;
  assign watchdog_limit         = wdog_q;
  assign axi_timeout            = axitmo_q;
  assign mbist_port_enable      = mbpe_q;
  assign sreg_wr                = acc_s1 && wr_s1 && sf_sel_s1;
  assign sreg_rd                = acc_s1 && !wr_s1 && sf_sel_s1;
  assign sreg_addr              = addr_s1;
  assign sreg_wdata             = wdata_s1;
  assign sreg_strb              = strb_s1;
  assign irq                    = irq_q;
  assign irq_pend               = (|irq_set) || (irq_q != irq_d);

endmodule
