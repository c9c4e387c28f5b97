// ----------------------------------------------------------------------------
// safety_env.svh: common harness of the lsn_safety unit tests.
//
// Included once in module tb_safety (tb_safety.sv). Holds the clock, the DUT, a driver of
// the register port (sreg_*) and a cycle model of the safety page: enables, sticky
// status with W1C, first-error capture, CE_COUNT, fault levels, fault_abort /
// irq_fault_ev, fault_pend (an enabled CE or UE event or a level change still on
// its way to the fault outputs), pend_en (ERR_ENABLE's CE and UE bits), injection
// registers, watchdog and performance counters. The model observes the same port
// signals as the DUT and is compared with the DUT outputs every cycle and with
// every register read. Cycle n is the value sampled at the n-th rising edge;
// stimulus is driven with nonblocking assignments after an edge.
// ----------------------------------------------------------------------------
`include "lsn_defs.vh"

localparam int ES = LSN_ES_NUM;
localparam int NINJ = LSN_INJ_NUM;
localparam int NPINJ = LSN_PINJ_NUM;
localparam int C = LSN_C;
localparam int MSW = $clog2(C + 1);
localparam logic [ES-1:0] CE_M = LSN_ES_CE_MASK;
localparam logic [ES-1:0] UE_M = LSN_ES_UE_MASK;
localparam logic [ES-1:0] FLT_M = CE_M | UE_M;  // the classes that reach a fault output
localparam logic [31:0] ES_ALL = (32'd1 << ES) - 1;
localparam int NPERF = 9;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

logic [ES-1:0] err_ev = '0;
logic [ES*40-1:0] err_addr = '0;
logic [15:0] layer_tag = '0;
logic progress = 1'b0;
logic layer_active = 1'b0;
logic [31:0] watchdog_limit = '0;
logic busy = 1'b0;
logic [MSW-1:0] mac_slices = '0;
logic stall_input = 1'b0, stall_output = 1'b0, stall_kernel = 1'b0, stall_barrier = 1'b0;
logic zero_skip = 1'b0, rd_beat = 1'b0, wr_beat = 1'b0;
wire fault_ce, fault_ue, fault_abort, irq_fault_ev, fault_pend;
wire [ES-1:0] pend_en;
wire [NINJ*2-1:0] inj_ecc;
logic [NINJ-1:0] inj_done = '0;
wire [NPINJ-1:0] inj_par;
logic [NPINJ-1:0] inj_par_done = '0;
wire inj_once, par_once;
logic sreg_wr = 1'b0, sreg_rd = 1'b0;
logic [11:0] sreg_addr = '0;
logic [31:0] sreg_wdata = '0;
logic [3:0] sreg_strb = '0;
wire [31:0] sreg_rdata;
wire sreg_slverr;

lsn_safety dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .err_ev        (err_ev),
    .err_addr      (err_addr),
    .layer_tag     (layer_tag),
    .progress      (progress),
    .layer_active  (layer_active),
    .watchdog_limit(watchdog_limit),
    .busy          (busy),
    .mac_slices    (mac_slices),
    .stall_input   (stall_input),
    .stall_output  (stall_output),
    .stall_kernel  (stall_kernel),
    .stall_barrier (stall_barrier),
    .zero_skip     (zero_skip),
    .rd_beat       (rd_beat),
    .wr_beat       (wr_beat),
    .fault_ce      (fault_ce),
    .fault_ue      (fault_ue),
    .fault_abort   (fault_abort),
    .irq_fault_ev  (irq_fault_ev),
    .fault_pend    (fault_pend),
    .pend_en       (pend_en),
    .inj_ecc       (inj_ecc),
    .inj_done      (inj_done),
    .inj_par       (inj_par),
    .inj_par_done  (inj_par_done),
    .inj_once      (inj_once),
    .par_once      (par_once),
    .sreg_wr       (sreg_wr),
    .sreg_rd       (sreg_rd),
    .sreg_addr     (sreg_addr),
    .sreg_wdata    (sreg_wdata),
    .sreg_strb     (sreg_strb),
    .sreg_rdata    (sreg_rdata),
    .sreg_slverr   (sreg_slverr)
);

int errors = 0;
longint cyc = 0;

task automatic fail(input string msg);
  errors++;
  if (errors <= 20) $display("%s: cycle %0d: ERROR %s", NAME, cyc, msg);
endtask

function automatic logic [31:0] bmask(input logic [3:0] s);
  return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
endfunction

// ------------------------------------------------------------ model state
logic [ES-1:0] m_en, m_status, m_ev_s1;
logic [4:0] m_src_s1, m_first_src;
logic [39:0] m_addr_s1, m_first_addr;
logic [15:0] m_tag_s1, m_first_tag;
logic [31:0] m_ce_cnt;
logic m_ue_prev, m_flt_prev, m_fault_abort, m_irq_fault, m_fault_ce, m_fault_ue;
logic [NINJ-1:0] m_single, m_double;
logic m_once, m_par_once;
logic [NPINJ-1:0] m_par;
// watchdog
logic m_prog_s1, m_act_s1, m_wd_fired;
logic [31:0] m_wd_run, m_lim_q;
logic m_wd_ev;  // combinational: watchdog event of this cycle
// performance counters (true counts) and shadows
logic m_perf_en;
logic [63:0] m_cnt[NPERF];
logic [63:0] m_shadow[NPERF];
// checking control
bit check_outputs = 1'b1;
longint wd_ev_cycles[$];  // cycles with a model watchdog event

function automatic int popc(input logic [ES-1:0] v);
  int n = 0;
  for (int i = 0; i < ES; i++) n += v[i];
  return n;
endfunction

function automatic logic [31:0] m_reg(input logic [11:0] a, output logic slverr);
  slverr = 1'b0;
  m_reg  = 32'd0;
  case (a)
    12'h080: m_reg = 32'(m_status);
    12'h084: m_reg = 32'(m_en);
    12'h088: m_reg = {|m_status, 7'd0, m_first_tag, 3'd0, m_first_src};
    12'h08C: m_reg = m_first_addr[31:0];
    12'h090: m_reg = {24'd0, m_first_addr[39:32]};
    12'h094: m_reg = {15'd0, m_once, (8 - NINJ)'(0), m_double, (8 - NINJ)'(0), m_single};
    12'h098: m_reg = {15'd0, m_par_once, 13'd0, m_par};
    12'h09C: m_reg = m_ce_cnt;
    12'h0A0: m_reg = {30'd0, m_fault_ue, m_fault_ce};
    12'h100: m_reg = {31'd0, m_perf_en};
    default: begin
      if (a >= 12'h110 && a <= 12'h154 && a[1:0] == 2'b00) begin
        int k = (int'(a) - 'h110) / 8;
        m_reg = a[2] ? m_shadow[k][63:32] : m_shadow[k][31:0];
      end else begin
        slverr = 1'b1;
      end
    end
  endcase
endfunction

function automatic logic [15:0] perf_inc(input int k);
  case (k)
    0: return 16'(busy);
    1: return 16'(16 * mac_slices);
    2: return 16'(stall_input);
    3: return 16'(stall_output);
    4: return 16'(stall_kernel);
    5: return 16'(stall_barrier);
    6: return 16'(zero_skip);
    7: return 16'(rd_beat);
    default: return 16'(wr_beat);
  endcase
endfunction

// Combinational watchdog event of the current cycle (stage E).
always_comb begin
  logic stalled;
  stalled = m_act_s1 && !m_prog_s1;
  m_wd_ev = stalled && (m_lim_q != 0) && (m_wd_run + 1 >= m_lim_q) && !m_wd_fired;
end

// pend_en of the model: ERR_ENABLE's CE and UE bits, so it changes at the edge at
// which a write (with its byte lanes) changes ERR_ENABLE.
logic [ES-1:0] m_pend_en;
assign m_pend_en = m_en & FLT_M;

// fault_pend of the model in the current cycle. Only enabled events of the CE
// and UE classes count (a disabled source records nothing, a layer-class source
// drives no fault output): an enabled CE or UE event in the select stage (inputs
// and watchdog); a CE or UE event in the record stage (which holds enabled
// events only); a fault_abort or irq_fault_ev pulse; or a fault level not yet
// equal to the OR of its class of ERR_STATUS.
logic [ES-1:0] m_pend_ev;
logic m_fault_pend;
always_comb begin
  m_pend_ev = (err_ev | (ES'(m_wd_ev) << LSN_ES_WATCHDOG)) & m_pend_en;
  m_fault_pend = (|m_pend_ev) || (|(m_ev_s1 & FLT_M)) || m_fault_abort || m_irq_fault ||
      (m_fault_ce != |(m_status & CE_M)) || (m_fault_ue != |(m_status & UE_M));
end

// Read-data expectation: a read in cycle W is answered in W+1.
logic exp_rd_valid = 1'b0;
logic [31:0] exp_rd_data;
logic exp_rd_err;
logic [11:0] exp_rd_addr;
logic exp_rd_wr;  // the access was a write: only sreg_slverr is checked

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    m_en <= ES'(ES_ALL);
    m_status <= '0;
    m_ev_s1 <= '0;
    m_src_s1 <= '0;
    m_addr_s1 <= '0;
    m_tag_s1 <= '0;
    m_first_src <= '0;
    m_first_addr <= '0;
    m_first_tag <= '0;
    m_ce_cnt <= '0;
    m_ue_prev <= 1'b0;
    m_flt_prev <= 1'b0;
    m_fault_abort <= 1'b0;
    m_irq_fault <= 1'b0;
    m_fault_ce <= 1'b0;
    m_fault_ue <= 1'b0;
    m_single <= '0;
    m_double <= '0;
    m_once <= 1'b0;
    m_par <= '0;
    m_par_once <= 1'b0;
    m_prog_s1 <= 1'b0;
    m_act_s1 <= 1'b0;
    m_wd_fired <= 1'b0;
    m_wd_run <= '0;
    m_lim_q <= '0;
    m_perf_en <= 1'b1;
    for (int k = 0; k < NPERF; k++) begin
      m_cnt[k] <= '0;
      m_shadow[k] <= '0;
    end
    exp_rd_valid <= 1'b0;
  end else begin
    logic [ES-1:0] ev, clr, st_after_clr;
    logic [31:0] bm;
    logic wr_status, wr_en, wr_ecc, wr_par, wr_ce, wr_perf;
    int sel;
    cyc <= cyc + 1;
    // ---------------- compare outputs of this cycle
    if (check_outputs) begin
      if (fault_ce !== m_fault_ce) fail($sformatf("fault_ce=%b expected %b", fault_ce, m_fault_ce));
      if (fault_ue !== m_fault_ue) fail($sformatf("fault_ue=%b expected %b", fault_ue, m_fault_ue));
      if (fault_abort !== m_fault_abort)
        fail($sformatf("fault_abort=%b expected %b", fault_abort, m_fault_abort));
      if (irq_fault_ev !== m_irq_fault)
        fail($sformatf("irq_fault_ev=%b expected %b", irq_fault_ev, m_irq_fault));
      if (fault_pend !== m_fault_pend)
        fail({
             $sformatf("fault_pend=%b expected %b: ", fault_pend, m_fault_pend),
             $sformatf(
                 "enabled CE/UE events 0x%06h, record stage 0x%06h, ", m_pend_ev, m_ev_s1 & FLT_M
             ),
             $sformatf("fault_abort %b, irq_fault_ev %b, ", m_fault_abort, m_irq_fault),
             $sformatf(
                 "ERR_STATUS 0x%06h, fault_ce %b, fault_ue %b", m_status, m_fault_ce, m_fault_ue
             )
             });
      for (int k = 0; k < NINJ; k++)
      if (inj_ecc[2*k] !== m_single[k] || inj_ecc[2*k+1] !== m_double[k])
        fail($sformatf(
             "inj_ecc kind %0d = %b%b expected %b%b",
             k,
             inj_ecc[2*k+1],
             inj_ecc[2*k],
             m_double[k],
             m_single[k]
             ));
      if (inj_par !== m_par) fail($sformatf("inj_par=%b expected %b", inj_par, m_par));
      if (pend_en !== m_pend_en)
        fail($sformatf(
             "pend_en=0x%06h expected 0x%06h (ERR_ENABLE 0x%06h & CE/UE mask)",
             pend_en,
             m_pend_en,
             m_en
             ));
    end
    if (exp_rd_valid) begin
      if ((!exp_rd_wr && sreg_rdata !== exp_rd_data) || sreg_slverr !== exp_rd_err)
        fail($sformatf(
             "read 0x%03h: data 0x%08h slverr %b, expected 0x%08h slverr %b",
             exp_rd_addr,
             sreg_rdata,
             sreg_slverr,
             exp_rd_data,
             exp_rd_err
             ));
    end
    exp_rd_valid <= 1'b0;
    if (sreg_rd) begin
      logic e;
      exp_rd_data <= m_reg(sreg_addr, e);
      exp_rd_err  <= e;
      exp_rd_addr <= sreg_addr;
      exp_rd_wr   <= 1'b0;
      if (e) exp_rd_data <= 32'd0;
      exp_rd_valid <= 1'b1;
    end
    // ---------------- register writes of this cycle
    bm = bmask(sreg_strb);
    wr_status = sreg_wr && sreg_addr == 12'h080;
    wr_en = sreg_wr && sreg_addr == 12'h084;
    wr_ecc = sreg_wr && sreg_addr == 12'h094;
    wr_par = sreg_wr && sreg_addr == 12'h098;
    wr_ce = sreg_wr && sreg_addr == 12'h09C;
    wr_perf = sreg_wr && sreg_addr == 12'h100;
    if (sreg_wr) begin
      logic e;
      void'(m_reg(sreg_addr, e));
      exp_rd_err <= e;
      exp_rd_data <= 32'd0;
      exp_rd_addr <= sreg_addr;
      exp_rd_wr <= 1'b1;
      exp_rd_valid <= 1'b1;
    end
    // ---------------- stage E
    ev  = (err_ev | (ES'(m_wd_ev) << LSN_ES_WATCHDOG)) & m_en;
    sel = -1;
    for (int i = ES - 1; i >= 0; i--) if (ev[i]) sel = i;
    if (m_wd_ev && m_en[LSN_ES_WATCHDOG]) wd_ev_cycles.push_back(cyc);
    m_ev_s1 <= ev;
    if (sel >= 0) begin
      m_src_s1  <= 5'(sel);
      // the page: the watchdog's address is 0
      m_addr_s1 <= (sel == LSN_ES_WATCHDOG) ? 40'd0 : err_addr[40*sel+:40];
      m_tag_s1  <= layer_tag;
    end
    // ---------------- stage E+1
    clr = wr_status ? (ES'(sreg_wdata & bm)) : '0;
    st_after_clr = m_status & ~clr;
    m_status <= st_after_clr | m_ev_s1;
    if (st_after_clr == '0 && m_ev_s1 != '0) begin
      m_first_src  <= m_src_s1;
      m_first_addr <= m_addr_s1;
      m_first_tag  <= m_tag_s1;
    end
    if (wr_ce) m_ce_cnt <= 32'(popc(m_ev_s1 & CE_M));
    else begin
      logic [32:0] s;
      s = {1'b0, m_ce_cnt} + 33'(popc(m_ev_s1 & CE_M));
      m_ce_cnt <= s[32] ? 32'hFFFF_FFFF : s[31:0];
    end
    m_ue_prev <= |(m_ev_s1 & UE_M);
    m_flt_prev <= |(m_ev_s1 & (UE_M | CE_M));
    m_fault_abort <= |(m_ev_s1 & UE_M) && !m_ue_prev;
    m_irq_fault <= |(m_ev_s1 & (UE_M | CE_M)) && !m_flt_prev;
    // ---------------- E+2: fault levels
    m_fault_ce <= |(m_status & CE_M);
    m_fault_ue <= |(m_status & UE_M);
    // ---------------- enables
    if (wr_en) m_en <= ES'((32'(m_en) & ~bm) | (sreg_wdata & bm));
    // ---------------- injection
    begin
      logic [ NINJ-1:0] dclr;
      logic [NPINJ-1:0] pclr;
      dclr = m_once ? inj_done : '0;
      pclr = m_par_once ? inj_par_done : '0;
      m_single <= (wr_ecc && sreg_strb[0]) ? sreg_wdata[NINJ-1:0] : (m_single & ~dclr);
      m_double <= (wr_ecc && sreg_strb[1]) ? sreg_wdata[8+:NINJ] : (m_double & ~dclr);
      if (wr_ecc && sreg_strb[2]) m_once <= sreg_wdata[16];
      m_par <= (wr_par && sreg_strb[0]) ? sreg_wdata[NPINJ-1:0] : (m_par & ~pclr);
      if (wr_par && sreg_strb[2]) m_par_once <= sreg_wdata[16];
    end
    // ---------------- watchdog
    m_prog_s1 <= progress;
    m_act_s1  <= layer_active;
    m_lim_q   <= watchdog_limit;
    // a zero limit disables the watchdog: no stall run is counted meanwhile
    if (m_act_s1 && !m_prog_s1 && m_lim_q != 0) begin
      m_wd_run <= m_wd_run + 1;
      if (m_wd_ev) m_wd_fired <= 1'b1;
    end else begin
      m_wd_run   <= '0;
      m_wd_fired <= 1'b0;
    end
    // ---------------- performance counters
    begin
      logic snap, clear;
      snap  = wr_perf && sreg_strb[0] && sreg_wdata[1];
      clear = wr_perf && sreg_strb[0] && sreg_wdata[2];
      for (int k = 0; k < NPERF; k++) begin
        if (snap) m_shadow[k] <= m_cnt[k];
        if (clear) m_cnt[k] <= m_perf_en ? 64'(perf_inc(k)) : 64'd0;
        else if (m_perf_en) m_cnt[k] <= m_cnt[k] + 64'(perf_inc(k));
      end
      if (wr_perf && sreg_strb[0]) m_perf_en <= sreg_wdata[0];
    end
  end
end

// ------------------------------------------------------------ register driver
// A write or read strobe is high for exactly one cycle; the next access
// starts two cycles later (the read data of the previous one is checked by
// the model in between).
task automatic sreg_write(input logic [11:0] a, input logic [31:0] d, input logic [3:0] s = 4'hF);
  sreg_wr <= 1'b1;
  sreg_addr <= a;
  sreg_wdata <= d;
  sreg_strb <= s;
  @(posedge clk);
  sreg_wr <= 1'b0;
  sreg_wdata <= $urandom;
  sreg_strb <= 4'($urandom);
  @(posedge clk);
endtask

task automatic sreg_read(input logic [11:0] a, output logic [31:0] d, output logic e);
  sreg_rd <= 1'b1;
  sreg_addr <= a;
  sreg_wdata <= $urandom;
  sreg_strb <= 4'($urandom);
  @(posedge clk);
  sreg_rd <= 1'b0;
  @(posedge clk);
  d = sreg_rdata;
  e = sreg_slverr;
endtask

task automatic do_reset();
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  #0.3 rst_n = 1'b1;
  @(posedge clk);
endtask

task automatic finish_test();
  repeat (5) @(posedge clk);
  if (errors == 0) $display("TEST PASSED %s", NAME);
  else $display("TEST FAILED %s: %0d errors", NAME, errors);
  $finish;
endtask
