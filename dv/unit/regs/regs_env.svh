// ----------------------------------------------------------------------------
// regs_env.svh: common harness of the lsn_regs unit tests.
//
// Included once in module tb_regs (tb_regs.sv). A driver of the core side of the APB
// crossing (req_ev / rsp_ev, one transfer at a time), a model of the
// lsn_safety register port (registered answer one cycle after the strobe),
// random status inputs, and a cycle model of the regs and registers pages:
// register table reset values and access types (RO, RW with PSTRB lanes,
// WO, W1C, W1P), PSLVERR rules, DOORBELL with job_full, the T..T+3 access
// pipeline, forwarding of 0x080..0x1FF, IRQ_STATUS / IRQ_ENABLE / irq,
// irq_pend (an interrupt event at the inputs, or irq not yet the OR of the
// enabled status) and the LAST_* capture. Every output is compared with the
// model every cycle.
// ----------------------------------------------------------------------------
`include "lsn_defs.vh"

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

logic req_ev = 1'b0, req_write = 1'b0;
logic [11:0] req_addr = '0;
logic [31:0] req_wdata = '0;
logic [ 3:0] req_strb = '0;
wire rsp_ev, rsp_slverr, apb_busy;
wire [31:0] rsp_rdata;
wire job_push, sw_abort;
wire [39:0] job_head;
logic job_full = 1'b0;
logic [2:0] job_count = '0;
wire [31:0] drain_limit;
logic seq_busy = 1'b0, seq_drain_tmo = 1'b0;
logic irq_layer_ev = 1'b0, irq_chain_ev = 1'b0, irq_abort_ev = 1'b0, irq_error_ev = 1'b0;
logic last_ev = 1'b0;
logic [31:0] last_status = '0, last_out_bytes = '0, last_out_crc = '0, last_kernel_crc = '0;
logic [39:0] last_desc = '0;
logic units_idle = 1'b1;
logic [1:0] qch_state = 2'd2;
logic mbist_en = 1'b0;
logic irq_fault_ev = 1'b0;
wire cg_disable, qch_accept_after_chain, mbist_port_enable;
wire [31:0] watchdog_limit, axi_timeout;
wire sreg_wr, sreg_rd;
wire [11:0] sreg_addr;
wire [31:0] sreg_wdata;
wire [3:0] sreg_strb;
logic [31:0] sreg_rdata = '0;
logic sreg_slverr = 1'b0;
wire irq, irq_pend;

lsn_regs dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .req_ev                (req_ev),
    .req_write             (req_write),
    .req_addr              (req_addr),
    .req_wdata             (req_wdata),
    .req_strb              (req_strb),
    .rsp_ev                (rsp_ev),
    .rsp_rdata             (rsp_rdata),
    .rsp_slverr            (rsp_slverr),
    .apb_busy              (apb_busy),
    .job_push              (job_push),
    .job_head              (job_head),
    .job_full              (job_full),
    .job_count             (job_count),
    .sw_abort              (sw_abort),
    .drain_limit           (drain_limit),
    .seq_busy              (seq_busy),
    .seq_drain_tmo         (seq_drain_tmo),
    .irq_layer_ev          (irq_layer_ev),
    .irq_chain_ev          (irq_chain_ev),
    .irq_abort_ev          (irq_abort_ev),
    .irq_error_ev          (irq_error_ev),
    .last_ev               (last_ev),
    .last_status           (last_status),
    .last_desc             (last_desc),
    .last_out_bytes        (last_out_bytes),
    .last_out_crc          (last_out_crc),
    .last_kernel_crc       (last_kernel_crc),
    .units_idle            (units_idle),
    .qch_state             (qch_state),
    .mbist_en              (mbist_en),
    .irq_fault_ev          (irq_fault_ev),
    .cg_disable            (cg_disable),
    .qch_accept_after_chain(qch_accept_after_chain),
    .watchdog_limit        (watchdog_limit),
    .axi_timeout           (axi_timeout),
    .mbist_port_enable     (mbist_port_enable),
    .sreg_wr               (sreg_wr),
    .sreg_rd               (sreg_rd),
    .sreg_addr             (sreg_addr),
    .sreg_wdata            (sreg_wdata),
    .sreg_strb             (sreg_strb),
    .sreg_rdata            (sreg_rdata),
    .sreg_slverr           (sreg_slverr),
    .irq                   (irq),
    .irq_pend              (irq_pend)
);

int errors = 0;
longint cyc = 0;

task automatic fail(input string msg);
  errors++;
  if (errors <= 25) $display("%s: cycle %0d: ERROR %s", NAME, cyc, msg);
endtask

function automatic logic [31:0] bmask(input logic [3:0] s);
  return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
endfunction

// ------------------------------------------------------------ constants of the table
localparam logic [31:0] ID_VAL = 32'h4C53_4E01;
localparam logic [31:0] CFG0_VAL = {8'(LSN_PM_BANKS), 12'(LSN_M), 8'(LSN_C), 4'(LSN_CFG_ID)};
localparam logic [31:0] CFG1_VAL = {8'(LSN_PM_LA_W), 8'(LSN_AXI_DW / 8), 16'(LSN_KB_WORDS)};
localparam logic [31:0] CFG2_VAL = {12'd7, 4'd8, 16'd512};

// safety port model: registered answer, a function of the address
function automatic logic [31:0] sfy_data(input logic [11:0] a);
  return {a, 4'h5, a ^ 12'hA5C, 4'h3};
endfunction
function automatic logic sfy_err(input logic [11:0] a);
  return (a[1:0] != 2'b00) || (a >= 12'h0A4 && a < 12'h100) || a[6:2] == 5'h1B;
endfunction
always @(posedge clk) begin
  if (sreg_rd || sreg_wr) begin
    // as lsn_safety: read data 0 with an error
    sreg_rdata  <= (sreg_rd && !sfy_err(sreg_addr)) ? sfy_data(sreg_addr) : 32'd0;
    sreg_slverr <= sfy_err(sreg_addr);
  end else begin
    sreg_rdata  <= $urandom;  // not sampled outside the answer cycle
    sreg_slverr <= $urandom_range(0, 1);
  end
end

// ------------------------------------------------------------ model state
logic m_cg, m_aac, m_mbist_pe;
logic [31:0] m_jh_lo, m_jh_hi, m_drain, m_wd, m_axi;
logic [4:0] m_irq_st, m_irq_en;
logic m_irq;
logic [31:0] m_last_status, m_last_desc_lo, m_last_desc_hi, m_last_bytes, m_last_ocrc, m_last_kcrc;
// access pipeline
logic s1_v, s1_w;
logic [11:0] s1_a;
logic [31:0] s1_d;
logic [ 3:0] s1_s;
logic s2_v, s2_fwd, s2_err;
logic [31:0] s2_d;
logic s3_v, s2_w, s3_w;
logic [31:0] s3_d;
logic s3_err;
logic exp_push, exp_abort;
bit check_on = 1'b1;
// irq_pend of the model in the current cycle: an event at the inputs, or irq
// not yet equal to the OR of the enabled status
wire [4:0] m_irq_ev = {irq_fault_ev, irq_error_ev, irq_abort_ev, irq_chain_ev, irq_layer_ev};
wire m_irq_pend = (|m_irq_ev) || (m_irq != |(m_irq_st & m_irq_en));

function automatic bit is_local(input logic [11:0] a);
  case (a)
    12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
    12'h028, 12'h02C, 12'h030, 12'h034, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054,
    12'h060:
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic bit is_fwd(input logic [11:0] a);
  return a >= 12'h080 && a <= 12'h1FF;
endfunction

function automatic logic [31:0] m_read(input logic [11:0] a);
  case (a)
    12'h000: return ID_VAL;
    12'h004: return CFG0_VAL;
    12'h008: return CFG1_VAL;
    12'h00C: return CFG2_VAL;
    12'h010: return {15'd0, m_cg, 7'd0, m_aac, 8'd0};
    12'h014:
    return {
      22'd0, qch_state, job_full, job_count, 1'b0, seq_drain_tmo, !seq_busy && units_idle, seq_busy
    };
    12'h018: return {m_jh_lo[31:7], 7'd0};
    12'h01C: return {24'd0, m_jh_hi[7:0]};
    12'h020: return 32'd0;
    12'h024: return m_drain;
    12'h028: return m_wd;
    12'h02C: return m_axi;
    12'h030: return {27'd0, m_irq_st};
    12'h034: return {27'd0, m_irq_en};
    12'h040: return m_last_status;
    12'h044: return m_last_desc_lo;
    12'h048: return m_last_desc_hi;
    12'h04C: return m_last_bytes;
    12'h050: return m_last_ocrc;
    12'h054: return m_last_kcrc;
    12'h060: return {30'd0, m_mbist_pe && mbist_en, m_mbist_pe};
    default: return 32'd0;
  endcase
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    m_cg <= 1'b0;
    m_aac <= 1'b0;
    m_mbist_pe <= 1'b0;
    m_jh_lo <= '0;
    m_jh_hi <= '0;
    m_drain <= 32'h0001_0000;
    m_wd <= 32'h0010_0000;
    m_axi <= 32'h0001_0000;
    m_irq_st <= '0;
    m_irq_en <= '0;
    m_irq <= 1'b0;
    m_last_status <= '0;
    m_last_desc_lo <= '0;
    m_last_desc_hi <= '0;
    m_last_bytes <= '0;
    m_last_ocrc <= '0;
    m_last_kcrc <= '0;
    s1_v <= 1'b0;
    s2_v <= 1'b0;
    s3_v <= 1'b0;
    exp_push <= 1'b0;
    exp_abort <= 1'b0;
  end else begin
    logic [4:0] ev, clr;
    logic [31:0] bm;
    cyc <= cyc + 1;
    // ---------------- compare this cycle
    if (check_on) begin
      if (rsp_ev !== s3_v) fail($sformatf("rsp_ev=%b expected %b", rsp_ev, s3_v));
      else if (s3_v && (rsp_slverr !== s3_err || (!s3_w && rsp_rdata !== s3_d)))
        fail($sformatf(
             "response data 0x%08h slverr %b, expected 0x%08h slverr %b",
             rsp_rdata,
             rsp_slverr,
             s3_d,
             s3_err
             ));
      if (apb_busy !== (s1_v || s2_v || s3_v))
        fail($sformatf("apb_busy=%b expected %b", apb_busy, s1_v || s2_v || s3_v));
      if (job_push !== exp_push) fail($sformatf("job_push=%b expected %b", job_push, exp_push));
      if (job_push && job_head !== {m_jh_hi[7:0], m_jh_lo[31:7], 7'd0})
        fail($sformatf(
             "job_head=0x%010h expected 0x%010h", job_head, {m_jh_hi[7:0], m_jh_lo[31:7], 7'd0}));
      if (sw_abort !== exp_abort) fail($sformatf("sw_abort=%b expected %b", sw_abort, exp_abort));
      if (irq !== m_irq) fail($sformatf("irq=%b expected %b", irq, m_irq));
      if (irq_pend !== m_irq_pend)
        fail($sformatf(
             "irq_pend=%b expected %b (events %b, IRQ_STATUS %b, IRQ_ENABLE %b, irq %b)",
             irq_pend,
             m_irq_pend,
             m_irq_ev,
             m_irq_st,
             m_irq_en,
             m_irq
             ));
      if (cg_disable !== m_cg || qch_accept_after_chain !== m_aac ||
          mbist_port_enable !== m_mbist_pe || drain_limit !== m_drain ||
          watchdog_limit !== m_wd || axi_timeout !== m_axi)
        fail($sformatf(
             "control outputs cg %b aac %b mbist %b drain %h wd %h axi %h",
             cg_disable,
             qch_accept_after_chain,
             mbist_port_enable,
             drain_limit,
             watchdog_limit,
             axi_timeout
             ));
      // forwarding strobes in T+1 from the stage 1 request
      if ((sreg_wr || sreg_rd) !== (s1_v && is_fwd(s1_a)))
        fail(
            $sformatf(
            "sreg strobe wr %b rd %b, expected a forward %b", sreg_wr, sreg_rd, s1_v && is_fwd(s1_a)
            ));
      else if (s1_v && is_fwd(s1_a)) begin
        if (sreg_wr !== s1_w || sreg_addr !== s1_a || (s1_w && (sreg_wdata !== s1_d ||
            sreg_strb !== s1_s)))
          fail($sformatf(
               "forward wr %b addr %h data %h strb %h, expected %b %h %h %h",
               sreg_wr,
               sreg_addr,
               sreg_wdata,
               sreg_strb,
               s1_w,
               s1_a,
               s1_d,
               s1_s
               ));
      end
    end
    // ---------------- pipeline
    s1_v <= req_ev;
    if (req_ev) begin
      s1_w <= req_write;
      s1_a <= req_addr;
      s1_d <= req_wdata;
      s1_s <= req_strb;
    end
    exp_push  <= 1'b0;
    exp_abort <= 1'b0;
    clr = '0;
    s2_v <= s1_v;
    s2_w <= s1_w;
    s3_w <= s2_w;
    if (s1_v) begin
      // T+1: decode
      bm = bmask(s1_s);
      if (is_fwd(s1_a)) begin
        s2_fwd <= 1'b1;
      end else if (!is_local(s1_a)) begin
        s2_fwd <= 1'b0;
        s2_err <= 1'b1;
        s2_d   <= 32'd0;
      end else begin
        s2_fwd <= 1'b0;
        s2_err <= 1'b0;
        s2_d   <= s1_w ? 32'd0 : m_read(s1_a);
        if (s1_w) begin
          case (s1_a)
            12'h010: begin
              if (s1_s[2]) m_cg <= s1_d[16];
              if (s1_s[1]) m_aac <= s1_d[8];
              if (s1_s[0] && s1_d[0]) exp_abort <= 1'b1;
            end
            12'h018: m_jh_lo <= (m_jh_lo & ~bm) | (s1_d & bm);
            12'h01C: m_jh_hi <= (m_jh_hi & ~bm) | (s1_d & bm);
            12'h020:
            if (job_full) begin
              s2_err <= 1'b1;
            end else exp_push <= 1'b1;
            12'h024: m_drain <= (m_drain & ~bm) | (s1_d & bm);
            12'h028: m_wd <= (m_wd & ~bm) | (s1_d & bm);
            12'h02C: m_axi <= (m_axi & ~bm) | (s1_d & bm);
            12'h030: clr = 5'(s1_d & bm);
            12'h034: m_irq_en <= 5'((32'(m_irq_en) & ~bm) | (s1_d & bm));
            12'h060: if (s1_s[0]) m_mbist_pe <= s1_d[0];
            default: ;
          endcase
        end
      end
    end
    s3_v <= s2_v;
    if (s2_v) begin
      // T+2: the response flops take the safety answer or the local data
      if (s2_fwd) begin
        s3_d   <= sreg_slverr ? 32'd0 : sreg_rdata;
        s3_err <= sreg_slverr;
      end else begin
        s3_d   <= s2_d;
        s3_err <= s2_err;
      end
    end
    // ---------------- interrupts
    ev = {irq_fault_ev, irq_error_ev, irq_abort_ev, irq_chain_ev, irq_layer_ev};
    m_irq_st <= (m_irq_st & ~clr) | ev;
    m_irq <= |(m_irq_st & m_irq_en);
    // ---------------- last_*
    if (last_ev) begin
      m_last_status <= last_status;
      m_last_desc_lo <= last_desc[31:0];
      m_last_desc_hi <= {24'd0, last_desc[39:32]};
      m_last_bytes <= last_out_bytes;
      m_last_ocrc <= last_out_crc;
      m_last_kcrc <= last_kernel_crc;
    end
  end
end

// ------------------------------------------------------------ crossing driver
// One transfer at a time; the next request comes 0..gap_max cycles after the
// response, as lsn_apb_cdc would. Returns the response seen at T+3.
int gap_max = 3;
task automatic apb(input bit w, input logic [11:0] a, input logic [31:0] d, input logic [3:0] s,
                   output logic [31:0] rd, output logic err);
  int n;
  req_ev <= 1'b1;
  req_write <= w;
  req_addr <= a;
  req_wdata <= w ? d : $urandom;
  req_strb <= s;
  @(posedge clk);
  req_ev <= 1'b0;
  req_write <= $urandom_range(0, 1);
  req_addr <= 12'($urandom);
  req_wdata <= $urandom;
  req_strb <= 4'($urandom);
  n = 0;
  do begin
    @(posedge clk);
    n++;
  end while (!rsp_ev && n < 10);
  rd  = rsp_rdata;
  err = rsp_slverr;
  if (n != 3) fail($sformatf("response %0d cycles after the request (0x%03h)", n, a));
  repeat ($urandom_range(0, gap_max)) @(posedge clk);
endtask

task automatic wr(input logic [11:0] a, input logic [31:0] d, input logic [3:0] s = 4'hF);
  logic [31:0] rd;
  logic e;
  apb(1'b1, a, d, s, rd, e);
endtask

task automatic rdreg(input logic [11:0] a, output logic [31:0] d, output logic e);
  apb(1'b0, a, 32'd0, 4'($urandom), d, e);
endtask

// random status inputs and events (enabled by the test)
bit rand_status = 1'b0;
logic [5:0] dir_ev = '0;  // directed events {last, fault, error, abort, chain, layer}
int ev_rate = 20;  // one event per about ev_rate cycles per source
always @(posedge clk) begin
  if (rand_status) begin
    if ($urandom_range(0, 15) == 0) begin
      int jc;
      jc = $urandom_range(0, 4);
      job_count <= 3'(jc);
      job_full  <= (jc == 4);
    end
    if ($urandom_range(0, 7) == 0) seq_busy <= $urandom_range(0, 1);
    if ($urandom_range(0, 7) == 0) units_idle <= $urandom_range(0, 1);
    if ($urandom_range(0, 7) == 0) qch_state <= 2'($urandom);
    if ($urandom_range(0, 31) == 0) seq_drain_tmo <= $urandom_range(0, 1);
    if ($urandom_range(0, 15) == 0) mbist_en <= $urandom_range(0, 1);
    irq_layer_ev <= ($urandom_range(0, ev_rate) == 0);
    irq_chain_ev <= ($urandom_range(0, ev_rate) == 0);
    irq_abort_ev <= ($urandom_range(0, ev_rate) == 0);
    irq_error_ev <= ($urandom_range(0, ev_rate) == 0);
    irq_fault_ev <= ($urandom_range(0, ev_rate) == 0);
    last_ev <= ($urandom_range(0, ev_rate) == 0);
    last_status <= $urandom;
    last_desc <= {8'($urandom), $urandom};
    last_out_bytes <= $urandom;
    last_out_crc <= $urandom;
    last_kernel_crc <= $urandom;
  end else begin
    irq_layer_ev <= dir_ev[0];
    irq_chain_ev <= dir_ev[1];
    irq_abort_ev <= dir_ev[2];
    irq_error_ev <= dir_ev[3];
    irq_fault_ev <= dir_ev[4];
    last_ev <= dir_ev[5];
  end
end

task automatic do_reset();
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  #0.3 rst_n = 1'b1;
  @(posedge clk);
endtask

task automatic finish_test();
  repeat (6) @(posedge clk);
  if (errors == 0) $display("TEST PASSED %s", NAME);
  else $display("TEST FAILED %s: %0d errors", NAME, errors);
  $finish;
endtask
