// ----------------------------------------------------------------------------
// lsn_axi_cdc: AXI4 manager crossing between clk (core) and clk_bus.
//
// Function: five lsn_async_fifo carry the channels: AR (depth 8), AW (8) and
//           W (16) from the core to the bus, R (16) and B (8) from the bus to
//           the core. Each FIFO word is the concatenation of the channel
//           fields. AxSIZE is the full beat, AxBURST INCR, AxLOCK 0, AxCACHE
//           4'b0010, AxPROT 3'b000, AxQOS 0 (constants).
//           AR, AW and W leave through an lsn_skid_buf on clk_bus, so their
//           payload ports come from bus flops: the FIFO storage is written on
//           the core clock, and its read select would otherwise run from core
//           flops to the ports, a crossing path with only the share of the
//           crossing bound that the port's output budget leaves.
// Latency:  AR, AW, W: one bus cycle more than the FIFO (the skid buffer).
// Handshake: valid/ready on every channel; every valid the crossing drives
//           comes from a flop (a FIFO flag or the skid buffer's) and stays
//           stable with its payload until ready.
// Rate:     one beat per cycle of the slower clock on each channel.
// Reset:    both domain resets are asserted together.
// ----------------------------------------------------------------------------
module lsn_axi_cdc #(
    parameter integer DW  = `LSN_AXI_DW,
    parameter integer AW  = `LSN_AXI_AW,
    parameter integer IDW = `LSN_AXI_IDW
) (
    // core domain
    input  wire            clk,
    input  wire            rst_n,
    // read address
    input  wire            ar_valid,
    output wire            ar_ready,
    input  wire [ IDW-1:0] ar_id,
    input  wire [  AW-1:0] ar_addr,
    input  wire [     7:0] ar_len,
    // read data
    output wire            r_valid,
    input  wire            r_ready,
    output wire [ IDW-1:0] r_id,
    output wire [  DW-1:0] r_data,
    output wire [     1:0] r_resp,
    output wire            r_last,
    // write address
    input  wire            aw_valid,
    output wire            aw_ready,
    input  wire [ IDW-1:0] aw_id,
    input  wire [  AW-1:0] aw_addr,
    input  wire [     7:0] aw_len,
    // write data
    input  wire            w_valid,
    output wire            w_ready,
    input  wire [  DW-1:0] w_data,
    input  wire [DW/8-1:0] w_strb,
    input  wire            w_last,
    // write response
    output wire            b_valid,
    input  wire            b_ready,
    output wire [ IDW-1:0] b_id,
    output wire [     1:0] b_resp,
    // bus domain
    input  wire            clk_bus,
    input  wire            rst_bus_n,
    // AXI4 manager: read address
    output wire            m_axi_arvalid,
    input  wire            m_axi_arready,
    output wire [ IDW-1:0] m_axi_arid,
    output wire [  AW-1:0] m_axi_araddr,
    output wire [     7:0] m_axi_arlen,
    output wire [     2:0] m_axi_arsize,
    output wire [     1:0] m_axi_arburst,
    output wire            m_axi_arlock,
    output wire [     3:0] m_axi_arcache,
    output wire [     2:0] m_axi_arprot,
    output wire [     3:0] m_axi_arqos,
    // AXI4 manager: read data
    input  wire            m_axi_rvalid,
    output wire            m_axi_rready,
    input  wire [ IDW-1:0] m_axi_rid,
    input  wire [  DW-1:0] m_axi_rdata,
    input  wire [     1:0] m_axi_rresp,
    input  wire            m_axi_rlast,
    // AXI4 manager: write address
    output wire            m_axi_awvalid,
    input  wire            m_axi_awready,
    output wire [ IDW-1:0] m_axi_awid,
    output wire [  AW-1:0] m_axi_awaddr,
    output wire [     7:0] m_axi_awlen,
    output wire [     2:0] m_axi_awsize,
    output wire [     1:0] m_axi_awburst,
    output wire            m_axi_awlock,
    output wire [     3:0] m_axi_awcache,
    output wire [     2:0] m_axi_awprot,
    output wire [     3:0] m_axi_awqos,
    // AXI4 manager: write data
    output wire            m_axi_wvalid,
    input  wire            m_axi_wready,
    output wire [  DW-1:0] m_axi_wdata,
    output wire [DW/8-1:0] m_axi_wstrb,
    output wire            m_axi_wlast,
    // AXI4 manager: write response
    input  wire            m_axi_bvalid,
    output wire            m_axi_bready,
    input  wire [ IDW-1:0] m_axi_bid,
    input  wire [     1:0] m_axi_bresp
);

  localparam integer SW = DW / 8;  // WSTRB width
  localparam integer AX_W = IDW + AW + 8;  // {id, addr, len}
  localparam integer R_W = IDW + DW + 2 + 1;  // {id, data, resp, last}
  localparam integer W_W = DW + SW + 1;  // {data, strb, last}
  localparam integer B_W = IDW + 2;  // {id, resp}
  localparam integer AX_DEPTH = 8;
  localparam integer R_DEPTH = 16;
  localparam integer W_DEPTH = 16;
  localparam integer B_DEPTH = 8;
  localparam integer SIZE_I = $clog2(SW);
  localparam [2:0] AXSIZE_BEAT = SIZE_I[2:0];
  localparam [1:0] AXBURST_INCR = 2'b01;
  localparam [3:0] AXCACHE_MOD = 4'b0010;  // normal non-cacheable, modifiable

  // bus side of the core-to-bus FIFOs, before the output skid buffers
  wire            arf_valid;
  wire            arf_ready;
  wire [AX_W-1:0] arf_data;
  wire            awf_valid;
  wire            awf_ready;
  wire [AX_W-1:0] awf_data;
  wire            wf_valid;
  wire            wf_ready;
  wire [ W_W-1:0] wf_data;

  generate
    if (DW < 32 || DW > 1024 || (DW & (DW - 1)) != 0) begin : g_bad_dw
      $error("lsn_axi_cdc: DW must be a power of two from 32 to 1024");
    end
    if (AW < 12 || AW > 64) begin : g_bad_aw
      $error("lsn_axi_cdc: AW must be from 12 to 64");
    end
    if (IDW < 1 || IDW > 16) begin : g_bad_idw
      $error("lsn_axi_cdc: IDW must be from 1 to 16");
    end
  endgenerate

  // ---------------------------------------------------------------- AR: core to bus
  lsn_async_fifo #(
      .WIDTH(AX_W),
      .DEPTH(AX_DEPTH)
  ) u_ar_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(ar_valid),
      .wr_ready(ar_ready),
      .wr_data ({ar_id, ar_addr, ar_len}),
      .rd_clk  (clk_bus),
      .rd_rst_n(rst_bus_n),
      .rd_valid(arf_valid),
      .rd_ready(arf_ready),
      .rd_data (arf_data)
  );

  lsn_skid_buf #(
      .WIDTH(AX_W)
  ) u_ar_out (
      .clk      (clk_bus),
      .rst_n    (rst_bus_n),
      .clr      (1'b0),
      .in_valid (arf_valid),
      .in_ready (arf_ready),
      .in_data  (arf_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  assign m_axi_arsize  = AXSIZE_BEAT;
  assign m_axi_arburst = AXBURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXCACHE_MOD;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // ---------------------------------------------------------------- R: bus to core
  lsn_async_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .wr_clk  (clk_bus),
      .wr_rst_n(rst_bus_n),
      .wr_valid(m_axi_rvalid),
      .wr_ready(m_axi_rready),
      .wr_data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(r_valid),
      .rd_ready(r_ready),
      .rd_data ({r_id, r_data, r_resp, r_last})
  );

  // ---------------------------------------------------------------- AW: core to bus
  lsn_async_fifo #(
      .WIDTH(AX_W),
      .DEPTH(AX_DEPTH)
  ) u_aw_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(aw_valid),
      .wr_ready(aw_ready),
      .wr_data ({aw_id, aw_addr, aw_len}),
      .rd_clk  (clk_bus),
      .rd_rst_n(rst_bus_n),
      .rd_valid(awf_valid),
      .rd_ready(awf_ready),
      .rd_data (awf_data)
  );

  lsn_skid_buf #(
      .WIDTH(AX_W)
  ) u_aw_out (
      .clk      (clk_bus),
      .rst_n    (rst_bus_n),
      .clr      (1'b0),
      .in_valid (awf_valid),
      .in_ready (awf_ready),
      .in_data  (awf_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  assign m_axi_awsize  = AXSIZE_BEAT;
  assign m_axi_awburst = AXBURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXCACHE_MOD;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;

  // ---------------------------------------------------------------- W: core to bus
  lsn_async_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(w_valid),
      .wr_ready(w_ready),
      .wr_data ({w_data, w_strb, w_last}),
      .rd_clk  (clk_bus),
      .rd_rst_n(rst_bus_n),
      .rd_valid(wf_valid),
      .rd_ready(wf_ready),
      .rd_data (wf_data)
  );

  lsn_skid_buf #(
      .WIDTH(W_W)
  ) u_w_out (
      .clk      (clk_bus),
      .rst_n    (rst_bus_n),
      .clr      (1'b0),
      .in_valid (wf_valid),
      .in_ready (wf_ready),
      .in_data  (wf_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // ---------------------------------------------------------------- B: bus to core
  lsn_async_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .wr_clk  (clk_bus),
      .wr_rst_n(rst_bus_n),
      .wr_valid(m_axi_bvalid),
      .wr_ready(m_axi_bready),
      .wr_data ({m_axi_bid, m_axi_bresp}),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(b_valid),
      .rd_ready(b_ready),
      .rd_data ({b_id, b_resp})
  );

endmodule
