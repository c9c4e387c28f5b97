// ----------------------------------------------------------------------------
// tb_top: top-level testbench of lsn_npu.
//
// Clocks: clk_bus 400 MHz (2.5 ns) and a core clock source of 500 MHz
// (2.0 ns), free running and asynchronous to each other (the core clock
// starts 0.3 ns late). clk_core, the core clock of lsn_npu, of lsn_tb_if, of
// the MBIST port and of every bound checker, is that source through a clock
// gate: the enable tbi.clk_core_en (high unless a Q-channel stop test's
// clock-controller model lowers it) is taken on the falling edge of the
// source, so the gated clock stops and starts only while low, with no
// glitch; with the enable high it is the source itself. Resets rst_bus_n /
// rst_core_n come from the environment (lsn_tb_if).
// The AXI manager and APB target ports of lsn_npu connect to lsn_axi_if
// (DW from the configuration define) and lsn_apb_if, whose protocol checkers
// are bound to the interfaces; the unit checkers of dv/sva are bound by the
// file list. The Q-channel request comes from lsn_tb_if (high, run, unless
// the qch tests lower it), scan inactive; the MBIST port is driven through
// lsn_mbist_if (idle unless the mbist test runs).
// Plusargs: +test=<directed|random|cover|abort|abort_load|reset|perf|mbist|drain_tmo|
// drain_release|errors|inj_kbank|inj_par|inj_pre|resident|watchdog|qch|qch_stop|
// qch_irq|random_i8|cover_i8|err_i8|err_zstride|perf_i8|kpath|kfmt|perf_kernel|px_flush>,
// +name=<test name>, +seed=<n>, and for directed +mem=<image> +head=<hex>
// +dump=<file> (lsn_test_directed lists its memory-model plusargs).
// The simulation ends with TEST PASSED <name> or TEST FAILED <name>: <why>.
// ----------------------------------------------------------------------------
`include "lsn_inj_probe.sv"  // slice-partition event counts of the injection tests
`include "lsn_kload_probe.sv"  // kernel passes at the loader, for the kernel-path tests
`include "lsn_px_probe.sv"  // pixel-FIFO boundary traffic, for the px_flush test
module tb_top;
  import lsn_env_pkg::*;
  import lsn_test_pkg::*;
  `include "lsn_defs.vh"

  logic clk_bus = 1'b0;
  logic clk_core_src = 1'b0;  // the core clock source, free running
  logic clk_core_en_q = 1'b1;  // the clock gate's enable, taken while the source is low
  wire  clk_core;  // the gated core clock
  always #1250ps clk_bus = ~clk_bus;
  initial begin
    #300ps;
    forever #1000ps clk_core_src = ~clk_core_src;
  end
  always @(negedge clk_core_src) clk_core_en_q <= tbi.clk_core_en;
  assign clk_core = clk_core_src & clk_core_en_q;

  lsn_tb_if tbi (
      .clk_bus (clk_bus),
      .clk_core(clk_core)
  );

  lsn_apb_if apb (
      .pclk   (clk_bus),
      .presetn(tbi.rst_bus_n)
  );

  lsn_axi_if #(
      .DW (LSN_AXI_DW),
      .IDW(LSN_AXI_IDW),
      .AW (LSN_AXI_AW)
  ) axi (
      .aclk   (clk_bus),
      .aresetn(tbi.rst_bus_n)
  );

  lsn_mbist_if mbi (.clk(clk_core));

  // the safety unit's error events, for the error tests; with the bus partition's routed
  // netlist in place (the netlist smoke test, its directed layer reads none) there is no
  // hierarchy to probe
`ifdef LSN_TB_NETLIST_lsn_part_bus
  assign tbi.err_ev = '0;
`else
  assign tbi.err_ev = u_npu.u_part_host.u_part_bus.u_safety.u_safety.err_ev;
`endif

  lsn_npu u_npu (
      .clk_bus      (clk_bus),
      .rst_bus_n    (tbi.rst_bus_n),
      .clk_core     (clk_core),
      .rst_core_n   (tbi.rst_core_n),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock (axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot (axi.arprot),
      .m_axi_arqos  (axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock (axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_awqos  (axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .s_apb_psel   (apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite (apb.pwrite),
      .s_apb_paddr  (apb.paddr),
      .s_apb_pwdata (apb.pwdata),
      .s_apb_pstrb  (apb.pstrb),
      .s_apb_pprot  (apb.pprot),
      .s_apb_prdata (apb.prdata),
      .s_apb_pready (apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .irq          (tbi.irq),
      .fault_ce     (tbi.fault_ce),
      .fault_ue     (tbi.fault_ue),
      .qreq_n       (tbi.qreq_n),
      .qaccept_n    (tbi.qaccept_n),
      .qdeny        (tbi.qdeny),
      .qactive      (tbi.qactive),
      .scan_en      (1'b0),
      .scan_mode    (1'b0),
      .mbist_en     (mbi.en),
      .mbist_id     (mbi.id),
      .mbist_addr   (mbi.addr),
      .mbist_we     (mbi.we),
      .mbist_wdata  (mbi.wdata),
      .mbist_rdata  (mbi.rdata)
  );

  initial begin
    string tname = "directed";
    string name;
    lsn_env env;
    lsn_test_base t;
    void'($value$plusargs("test=%s", tname));
    name = {"top_", tname};
    void'($value$plusargs("name=%s", name));
    env = new(apb, axi, tbi);
    case (tname)
      "directed": begin
        lsn_test_directed x;
        x = new(env, name);
        t = x;
      end
      "random": begin
        lsn_test_random x;
        x = new(env, name);
        t = x;
      end
      "cover": begin
        lsn_test_cover x;
        x = new(env, name);
        t = x;
      end
      "abort": begin
        lsn_test_abort x;
        x = new(env, name);
        t = x;
      end
      "abort_load": begin
        lsn_test_abort_load x;
        x = new(env, name);
        t = x;
      end
      "reset": begin
        lsn_test_reset x;
        x = new(env, name);
        t = x;
      end
      "perf": begin
        lsn_test_perf x;
        x = new(env, name);
        t = x;
      end
      "mbist": begin
        lsn_test_mbist x;
        x = new(env, name);
        x.mb = mbi;
        t = x;
      end
      "drain_tmo": begin
        lsn_test_drain_tmo x;
        x = new(env, name);
        t = x;
      end
      "drain_release": begin
        lsn_test_drain_release x;
        x = new(env, name);
        t = x;
      end
      "errors": begin
        lsn_test_errors x;
        x = new(env, name);
        t = x;
      end  // scenario from +name
      "inj_kbank": begin
        lsn_test_inj_once_kbank x;
        x = new(env, name);
        x.mb = mbi;
        t = x;
      end
      "inj_par": begin
        lsn_test_inj_once_par x;
        x = new(env, name);
        t = x;
      end
      "inj_pre": begin
        lsn_test_inj_pre_rewrite x;
        x = new(env, name);
        t = x;
      end
      "resident": begin
        lsn_test_resident x;
        x = new(env, name);
        t = x;
      end
      "watchdog": begin
        lsn_test_watchdog x;
        x = new(env, name);
        t = x;
      end
      "qch": begin
        lsn_test_qch x;
        x = new(env, name);
        t = x;
      end
      "qch_stop": begin
        lsn_test_qch_stop x;
        x = new(env, name);
        t = x;
      end
      "qch_irq": begin
        lsn_test_qch_irq x;
        x = new(env, name);
        t = x;
      end
      "random_i8": begin
        lsn_test_random_i8 x;
        x = new(env, name);
        t = x;
      end
      "cover_i8": begin
        lsn_test_cover_i8 x;
        x = new(env, name);
        t = x;
      end
      "err_i8": begin
        lsn_test_err_i8 x;
        x = new(env, name);
        t = x;
      end  // scenario from +name
      "err_zstride": begin
        lsn_test_err_zstride x;
        x = new(env, name);
        t = x;
      end  // from +name
      "perf_i8": begin
        lsn_test_perf_i8 x;
        x = new(env, name);
        t = x;
      end
      "kpath": begin
        lsn_test_kpath x;
        x = new(env, name);
        t = x;
      end  // scenario from +name
      "kfmt": begin
        lsn_test_kfmt x;
        x = new(env, name);
        t = x;
      end  // scenario from +name
      "perf_kernel": begin
        lsn_test_perf_kernel x;
        x = new(env, name);
        t = x;
      end
      "px_flush": begin
        lsn_test_px_flush x;
        x = new(env, name);
        t = x;
      end
      default: begin
        $display("TEST FAILED %s: unknown +test=%s", name, tname);
        $finish;
      end
    endcase
    $display("[tb_top] %s: test %s, configuration %s, AXI %0d bits", name, tname, `LSN_CFG_NAME,
             LSN_AXI_DW);
    t.run();
    t.report();
    $finish;
  end
endmodule
