// ----------------------------------------------------------------------------
// lsn_safety: safety and diagnostics unit (core clock domain).
//
// Collects the error-event pulses of every unit (plus the internal layer
// progress watchdog), masks them with ERR_ENABLE, keeps sticky ERR_STATUS,
// captures the first error (source, layer tag, address), counts corrected
// errors, drives fault_ce / fault_ue (levels from flops), fault_abort and
// irq_fault_ev (one-cycle pulses), the ECC and parity injection levels with
// their ONCE bits, and holds the performance counters (lsn_perf_counters).
// Latency: an enabled event in cycle E sets ERR_STATUS at the end of E+1,
// pulses fault_abort / irq_fault_ev in E+2 and raises the fault level in E+3.
// fault_pend is high in E and E+1 for an enabled CE or UE event, and in E+2
// when it pulses an output or changes a fault level; pend_en, its enables.
// Register port: sreg_wr / sreg_rd in cycle W; writes act at the end of W,
// sreg_rdata and sreg_slverr are registered and valid in W+1.
// ----------------------------------------------------------------------------
module lsn_safety #(
    parameter integer ES_NUM   = 24,
    parameter integer INJ_NUM  = 6,
    parameter integer PINJ_NUM = 3,
    parameter integer C        = `LSN_NUM_SLICES
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // error events
    input  wire [     ES_NUM-1:0] err_ev,
    input  wire [  ES_NUM*40-1:0] err_addr,
    input  wire [           15:0] layer_tag,
    // watchdog
    input  wire                   progress,
    input  wire                   layer_active,
    input  wire [           31:0] watchdog_limit,
    // performance inputs
    input  wire                   busy,
    input  wire [$clog2(C+1)-1:0] mac_slices,
    input  wire                   stall_input,
    input  wire                   stall_output,
    input  wire                   stall_kernel,
    input  wire                   stall_barrier,
    input  wire                   zero_skip,
    input  wire                   rd_beat,
    input  wire                   wr_beat,
    // fault outputs
    output wire                   fault_ce,
    output wire                   fault_ue,
    output wire                   fault_abort,
    output wire                   irq_fault_ev,
    // to lsn_qch (through lsn_host_bus): an event or a level change in flight
    output wire                   fault_pend,
    // to lsn_host_collect: ERR_ENABLE's CE and UE bits, for its pending term
    output wire [     ES_NUM-1:0] pend_en,
    // error injection
    output wire [  INJ_NUM*2-1:0] inj_ecc,
    input  wire [    INJ_NUM-1:0] inj_done,
    output wire [   PINJ_NUM-1:0] inj_par,
    input  wire [   PINJ_NUM-1:0] inj_par_done,
    output wire                   inj_once,
    output wire                   par_once,
    // register port from lsn_regs
    input  wire                   sreg_wr,
    input  wire                   sreg_rd,
    input  wire [           11:0] sreg_addr,
    input  wire [           31:0] sreg_wdata,
    input  wire [            3:0] sreg_strb,
    output wire [           31:0] sreg_rdata,
    output wire                   sreg_slverr
);
  `include "lsn_defs.vh"
  `include "lsn_regmap.vh"

  localparam integer AW = 40;
  localparam integer SRC_W = LSN_F_ERR_FIRST_SRC_W;
  localparam integer MACS_W = $clog2(C + 1);
  localparam integer INC_W = MACS_W + 4;  // 16 products per slice
  localparam integer PERF_NUM = LSN_R_PERF_NUM;
  localparam integer PSEL_W = 5;
  localparam [ES_NUM-1:0] CE_MASK = LSN_ES_CE_MASK;
  localparam [ES_NUM-1:0] UE_MASK = LSN_ES_UE_MASK;
  localparam [ES_NUM-1:0] FLT_MASK = LSN_ES_CE_MASK | LSN_ES_UE_MASK;
  localparam [ES_NUM-1:0] EN_RST = LSN_R_ERR_ENABLE_RST[ES_NUM-1:0];

  generate
    if (ES_NUM != LSN_ES_NUM || INJ_NUM != LSN_INJ_NUM || PINJ_NUM != LSN_PINJ_NUM ||
        C != LSN_C) begin : g_bad_param
      $error("lsn_safety: parameters differ from lsn_defs.vh");
    end
    if (INJ_NUM > 8 || PINJ_NUM > 8 || ES_NUM > 32 || (1 << SRC_W) < ES_NUM) begin : g_bad_width
      $error("lsn_safety: a field does not fit its register");
    end
  endgenerate

  // --------------------------------------------------------------- register decode
  wire              acc = sreg_wr || sreg_rd;
  // Byte-lane mask over the error-source bits (ERR_STATUS, ERR_ENABLE).
  wire [ES_NUM-1:0] es_bmask;
  genvar b;
  generate
    for (b = 0; b < ES_NUM; b = b + 1) begin : g_es_bmask
      assign es_bmask[b] = sreg_strb[b/8];
    end
  endgenerate
  wire perf_lo_ok = (sreg_addr >= LSN_R_PERF_BUSY_LO);
  wire perf_hi_ok = (sreg_addr <= LSN_R_PERF_WR_BEATS_HI);
  wire perf_hit = perf_lo_ok && perf_hi_ok && (sreg_addr[1:0] == 2'b00);
  wire [PSEL_W-1:0] perf_sel = sreg_addr[PSEL_W+1:2] - LSN_R_PERF_BUSY_LO[PSEL_W+1:2];

  wire wr_status = sreg_wr && (sreg_addr == LSN_R_ERR_STATUS);
  wire wr_enable = sreg_wr && (sreg_addr == LSN_R_ERR_ENABLE);
  wire wr_ecc_inj = sreg_wr && (sreg_addr == LSN_R_ECC_INJECT);
  wire wr_par_inj = sreg_wr && (sreg_addr == LSN_R_PAR_INJECT);
  wire wr_ce_cnt = sreg_wr && (sreg_addr == LSN_R_CE_COUNT);
  wire wr_perf = sreg_wr && (sreg_addr == LSN_R_PERF_CTRL);

  // --------------------------------------------------------------- watchdog
  reg progress_s1;
  reg active_s1;
  reg [31:0] wd_cnt_q;
  reg wd_fired_q;
  reg [31:0] wd_lim_m1_q;
  reg wd_lim_nz_q;
  wire wd_stall = active_s1 && !progress_s1;
  // A limit lowered below the running count fires at once.
  wire wd_fire = wd_stall && wd_lim_nz_q && !wd_fired_q && (wd_cnt_q >= wd_lim_m1_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_s1 <= 1'b0;
      active_s1   <= 1'b0;
      wd_cnt_q    <= 32'd0;
      wd_fired_q  <= 1'b0;
      wd_lim_m1_q <= 32'd0;
      wd_lim_nz_q <= 1'b0;
    end else begin
      progress_s1 <= progress;
      active_s1   <= layer_active;
      wd_lim_m1_q <= watchdog_limit - 32'd1;
      wd_lim_nz_q <= |watchdog_limit;
      if (!wd_stall || !wd_lim_nz_q) begin
        wd_cnt_q   <= 32'd0;
        wd_fired_q <= 1'b0;
      end else if (wd_fire) begin
        wd_fired_q <= 1'b1;
      end else if (!wd_fired_q) begin
        wd_cnt_q <= wd_cnt_q + 32'd1;
      end
    end
  end

  // --------------------------------------------------------------- stage E: select
  reg     [ES_NUM-1:0] err_en_q;
  reg     [ES_NUM-1:0] pend_en_q;
  wire    [ES_NUM-1:0] wd_vec = {{(ES_NUM - 1) {1'b0}}, wd_fire} << LSN_ES_WATCHDOG;
  wire    [ES_NUM-1:0] ev_en = (err_ev | wd_vec) & err_en_q;

  // Lowest-numbered enabled source; its address by an AND-OR multiplexer.
  reg     [ES_NUM-1:0] sel_oh;
  reg     [ SRC_W-1:0] sel_src;
  reg     [    AW-1:0] sel_addr;
  reg                  seen;
  integer              i;

  always @(*) begin
    seen = 1'b0;
    for (i = 0; i < ES_NUM; i = i + 1) begin
      sel_oh[i] = ev_en[i] && !seen;
      seen      = seen || ev_en[i];
    end
  end

  always @(*) begin
    sel_src  = {SRC_W{1'b0}};
    sel_addr = {AW{1'b0}};
    for (i = 0; i < ES_NUM; i = i + 1) begin
      sel_src = sel_src | (i[SRC_W-1:0] & {SRC_W{sel_oh[i]}});
      // The watchdog has no address.
      if (i != LSN_ES_WATCHDOG) sel_addr = sel_addr | (err_addr[i*AW+:AW] & {AW{sel_oh[i]}});
    end
  end

  reg [ES_NUM-1:0] ev_s1;
  reg [ SRC_W-1:0] sel_src_s1;
  reg [    AW-1:0] sel_addr_s1;
  reg [      15:0] sel_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s1 <= {ES_NUM{1'b0}};
    end else begin
      ev_s1 <= ev_en;
    end
  end

  always @(posedge clk) begin
    if (|ev_en) begin
      sel_src_s1  <= sel_src;
      sel_addr_s1 <= sel_addr;
      sel_tag_s1  <= layer_tag;
    end
  end

  // --------------------------------------------------------------- stage E+1: record
  reg  [ES_NUM-1:0] status_q;
  reg  [ SRC_W-1:0] first_src_q;
  reg  [      15:0] first_tag_q;
  reg  [    AW-1:0] first_addr_q;
  reg  [      31:0] ce_cnt_q;
  reg               ue_prev_q;
  reg               flt_prev_q;
  reg               fault_abort_q;
  reg               irq_fault_q;
  reg               fault_ce_q;
  reg               fault_ue_q;

  wire [ES_NUM-1:0] status_clr = wr_status ? (sreg_wdata[ES_NUM-1:0] & es_bmask) : {ES_NUM{1'b0}};
  wire [ES_NUM-1:0] status_kept = status_q & ~status_clr;
  // The capture is free when the status is empty after this cycle's clear.
  wire              capture = (|ev_s1) && !(|status_kept);
  wire              ue_any_s1 = |(ev_s1 & UE_MASK);
  wire              flt_any_s1 = |(ev_s1 & (CE_MASK | UE_MASK));

  reg  [       2:0] ce_num;
  always @(*) begin
    ce_num = 3'd0;
    for (i = 0; i < ES_NUM; i = i + 1) begin
      if (CE_MASK[i]) ce_num = ce_num + {2'b00, ev_s1[i]};
    end
  end

  wire [32:0] ce_sum = {1'b0, (wr_ce_cnt ? 32'd0 : ce_cnt_q)} + {30'd0, ce_num};
  wire        fault_ce_d = |(status_q & CE_MASK);
  wire        fault_ue_d = |(status_q & UE_MASK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= {ES_NUM{1'b0}};
      first_src_q   <= {SRC_W{1'b0}};
      first_tag_q   <= 16'd0;
      first_addr_q  <= {AW{1'b0}};
      ce_cnt_q      <= 32'd0;
      ue_prev_q     <= 1'b0;
      flt_prev_q    <= 1'b0;
      fault_abort_q <= 1'b0;
      irq_fault_q   <= 1'b0;
      fault_ce_q    <= 1'b0;
      fault_ue_q    <= 1'b0;
    end else begin
      status_q <= status_kept | ev_s1;
      if (capture) begin
        first_src_q  <= sel_src_s1;
        first_tag_q  <= sel_tag_s1;
        first_addr_q <= sel_addr_s1;
      end
      ce_cnt_q      <= ce_sum[32] ? 32'hFFFF_FFFF : ce_sum[31:0];
      ue_prev_q     <= ue_any_s1;
      flt_prev_q    <= flt_any_s1;
      fault_abort_q <= ue_any_s1 && !ue_prev_q;
      irq_fault_q   <= flt_any_s1 && !flt_prev_q;
      // stage E+2: fault levels one cycle behind the status
      fault_ce_q    <= fault_ce_d;
      fault_ue_q    <= fault_ue_d;
    end
  end

  // --------------------------------------------------------------- enables and injection
  reg  [ INJ_NUM-1:0] inj_single_q;
  reg  [ INJ_NUM-1:0] inj_double_q;
  reg                 inj_once_q;
  reg  [PINJ_NUM-1:0] par_q;
  reg                 par_once_q;

  // A consumed ONCE injection clears; a byte lane written in the same cycle wins.
  wire [ INJ_NUM-1:0] inj_clr = inj_once_q ? inj_done : {INJ_NUM{1'b0}};
  wire [PINJ_NUM-1:0] par_clr = par_once_q ? inj_par_done : {PINJ_NUM{1'b0}};
  wire                wr_single = wr_ecc_inj && sreg_strb[LSN_F_ECC_INJECT_SINGLE/8];
  wire                wr_double = wr_ecc_inj && sreg_strb[LSN_F_ECC_INJECT_DOUBLE/8];
  wire                wr_ionce = wr_ecc_inj && sreg_strb[LSN_F_ECC_INJECT_ONCE/8];
  wire                wr_par = wr_par_inj && sreg_strb[LSN_F_PAR_INJECT_PAR/8];
  wire                wr_ponce = wr_par_inj && sreg_strb[LSN_F_PAR_INJECT_ONCE/8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_en_q     <= EN_RST;
      inj_single_q <= {INJ_NUM{1'b0}};
      inj_double_q <= {INJ_NUM{1'b0}};
      inj_once_q   <= 1'b0;
      par_q        <= {PINJ_NUM{1'b0}};
      par_once_q   <= 1'b0;
    end else begin
      if (wr_enable) begin
        err_en_q <= (err_en_q & ~es_bmask) | (sreg_wdata[ES_NUM-1:0] & es_bmask);
      end
      inj_single_q <= wr_single ? sreg_wdata[LSN_F_ECC_INJECT_SINGLE+:INJ_NUM] :
          (inj_single_q & ~inj_clr);
      inj_double_q <= wr_double ? sreg_wdata[LSN_F_ECC_INJECT_DOUBLE+:INJ_NUM] :
          (inj_double_q & ~inj_clr);
      if (wr_ionce) inj_once_q <= sreg_wdata[LSN_F_ECC_INJECT_ONCE];
      par_q <= wr_par ? sreg_wdata[LSN_F_PAR_INJECT_PAR+:PINJ_NUM] : (par_q & ~par_clr);
      if (wr_ponce) par_once_q <= sreg_wdata[LSN_F_PAR_INJECT_ONCE];
    end
  end

  // A copy of ERR_ENABLE's CE and UE bits for the pending OR (fault_pend,
  // lsn_host_collect), kept apart from the select stage's enables so that the
  // OR from the event ports to lsn_qch stays a tree of its own.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_en_q <= EN_RST & FLT_MASK;
    end else if (wr_enable) begin
      pend_en_q <= ((pend_en_q & ~es_bmask) | (sreg_wdata[ES_NUM-1:0] & es_bmask)) & FLT_MASK;
    end
  end

  genvar k;
  generate
    for (k = 0; k < INJ_NUM; k = k + 1) begin : g_inj
      assign inj_ecc[2*k]   = inj_single_q[k];
      assign inj_ecc[2*k+1] = inj_double_q[k];
    end
  endgenerate
  assign inj_par  = par_q;
  // The ONCE bits, for the injection filters at the partition boundaries.
  assign inj_once = inj_once_q;
  assign par_once = par_once_q;

  // --------------------------------------------------------------- performance counters
  reg              busy_s1;
  reg [MACS_W-1:0] mac_s1;
  reg [       6:0] perf_bits_s1;
  reg              perf_en_q;
  reg              perf_snap_q;
  reg              perf_clr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_s1      <= 1'b0;
      mac_s1       <= {MACS_W{1'b0}};
      perf_bits_s1 <= 7'd0;
      perf_en_q    <= LSN_R_PERF_CTRL_RST[LSN_F_PERF_CTRL_ENABLE];
      perf_snap_q  <= 1'b0;
      perf_clr_q   <= 1'b0;
    end else begin
      busy_s1 <= busy;
      mac_s1 <= mac_slices;
      perf_bits_s1 <= {
        wr_beat, rd_beat, zero_skip, stall_barrier, stall_kernel, stall_output, stall_input
      };
      if (wr_perf && sreg_strb[0]) perf_en_q <= sreg_wdata[LSN_F_PERF_CTRL_ENABLE];
      perf_snap_q <= wr_perf && sreg_strb[0] && sreg_wdata[LSN_F_PERF_CTRL_SNAPSHOT];
      perf_clr_q  <= wr_perf && sreg_strb[0] && sreg_wdata[LSN_F_PERF_CTRL_CLEAR];
    end
  end

  // Counter order follows the register map: BUSY, MAC_ACTIVE, then the bits.
  wire [PERF_NUM*INC_W-1:0] perf_inc;
  assign perf_inc[0*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, busy_s1};
  assign perf_inc[1*INC_W+:INC_W] = {mac_s1, 4'b0000};
  generate
    for (k = 0; k < PERF_NUM - 2; k = k + 1) begin : g_perf_inc
      assign perf_inc[(k+2)*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, perf_bits_s1[k]};
    end
    if (PERF_NUM != 9) begin : g_bad_perf
      $error("lsn_safety: the register map has a different number of counters");
    end
  endgenerate

  wire [31:0] perf_rd_data;

  lsn_perf_counters #(
      .NUM  (PERF_NUM),
      .INC_W(INC_W),
      .SEL_W(PSEL_W)
  ) u_perf (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (perf_en_q),
      .snapshot(perf_snap_q),
      .clear   (perf_clr_q),
      .inc     (perf_inc),
      .rd_sel  (perf_sel),
      .rd_data (perf_rd_data)
  );

  // --------------------------------------------------------------- read multiplexer
  reg [31:0] rd;
  reg        hit;

  always @(*) begin
    rd  = 32'd0;
    hit = 1'b1;
    case (sreg_addr)
      LSN_R_ERR_STATUS:        rd[ES_NUM-1:0] = status_q;
      LSN_R_ERR_ENABLE:        rd[ES_NUM-1:0] = err_en_q;
      LSN_R_ERR_FIRST: begin
        rd[LSN_F_ERR_FIRST_SRC+:SRC_W] = first_src_q;
        rd[LSN_F_ERR_FIRST_TAG+:16]    = first_tag_q;
        rd[LSN_F_ERR_FIRST_VALID]      = |status_q;
      end
      LSN_R_ERR_FIRST_ADDR_LO: rd = first_addr_q[31:0];
      LSN_R_ERR_FIRST_ADDR_HI: rd[AW-33:0] = first_addr_q[AW-1:32];
      LSN_R_ECC_INJECT: begin
        rd[LSN_F_ECC_INJECT_SINGLE+:INJ_NUM] = inj_single_q;
        rd[LSN_F_ECC_INJECT_DOUBLE+:INJ_NUM] = inj_double_q;
        rd[LSN_F_ECC_INJECT_ONCE]            = inj_once_q;
      end
      LSN_R_PAR_INJECT: begin
        rd[LSN_F_PAR_INJECT_PAR+:PINJ_NUM] = par_q;
        rd[LSN_F_PAR_INJECT_ONCE]          = par_once_q;
      end
      LSN_R_CE_COUNT:          rd = ce_cnt_q;
      LSN_R_FAULT_STATUS: begin
        rd[LSN_F_FAULT_STATUS_CE] = fault_ce_q;
        rd[LSN_F_FAULT_STATUS_UE] = fault_ue_q;
      end
      LSN_R_PERF_CTRL:         rd[LSN_F_PERF_CTRL_ENABLE] = perf_en_q;
      default: begin
        hit = perf_hit;
        rd  = perf_hit ? perf_rd_data : 32'd0;
      end
    endcase
  end

  reg [31:0] rdata_q;
  reg        slverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q  <= 32'd0;
      slverr_q <= 1'b0;
    end else if (acc) begin
      rdata_q  <= (sreg_rd && hit) ? rd : 32'd0;
      slverr_q <= !hit;
    end
  end

  // --------------------------------------------------------------- outputs
  assign fault_ce = fault_ce_q;
  assign fault_ue = fault_ue_q;
  assign fault_abort = fault_abort_q;
  assign irq_fault_ev = irq_fault_q;
  // Every stage from an enabled CE or UE event to the outputs (layer errors
  // reach no pin here: lsn_seq reports them); a level change covers also a
  // clear of ERR_STATUS, whose fault level falls one cycle later.
  assign pend_en = pend_en_q;
  assign fault_pend   = (|((err_ev | wd_vec) & pend_en_q)) || (|(ev_s1 & FLT_MASK)) ||
                        fault_abort_q || irq_fault_q ||
                        (fault_ce_q != fault_ce_d) || (fault_ue_q != fault_ue_d);
  assign sreg_rdata = rdata_q;
  assign sreg_slverr = slverr_q;

endmodule
