// ----------------------------------------------------------------------------
// lsn_ram_1r1w: one-read one-write synchronous RAM wrapper, scan and MBIST.
//
// Function: wr_en stores wr_data (whole word) at wr_addr; rd_en reads
//           rd_addr; one of each per cycle.
// Latency:  rd_data is valid in the cycle after a read and holds until the
//           next read. A read of the address written in the same cycle gives
//           undefined data (flagged by the bound checker).
// scan_en:  every access is suppressed; contents are held.
// MBIST:    selected when mbist_en and mbist_id == MB_ID. The functional
//           ports are ignored; every cycle is one raw access at mbist_addr:
//           a write on the write port when mbist_we, else a read on the read
//           port. mbist_rdata is the raw word in the cycle after a selected
//           read, zero otherwise.
// Copies:   NCP copies of the port inputs (enables, addresses, write data),
//           equal by construction: copy k serves addresses k*DEPTH/NCP ..
//           (k+1)*DEPTH/NCP-1 (its tiles, or its accesses to the array).
// Storage:  behavioural array; with LSN_ASAP7, more than 4,096 bits are
//           tiled from the platform's macros (lsn_ram_1r1w_asap7).
// ----------------------------------------------------------------------------
module lsn_ram_1r1w #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer MB_ID = 0,
    parameter integer NCP = 1  // port copies (a power of two)
) (
    input  wire                         clk,
    // read port (NCP copies)
    input  wire [              NCP-1:0] rd_en,
    input  wire [NCP*$clog2(DEPTH)-1:0] rd_addr,
    output wire [            WIDTH-1:0] rd_data,
    // write port (NCP copies)
    input  wire [              NCP-1:0] wr_en,
    input  wire [NCP*$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        NCP*WIDTH-1:0] wr_data,
    // test
    input  wire                         scan_en,
    // MBIST bus
    input  wire                         mbist_en,
    input  wire [                  7:0] mbist_id,
    input  wire [                 15:0] mbist_addr,
    input  wire                         mbist_we,
    input  wire [                143:0] mbist_wdata,
    output wire [                143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer AW = $clog2(DEPTH);

  generate
    if (DEPTH < 2 || AW > LSN_MB_AW) begin : g_bad_depth
      $error("lsn_ram_1r1w: DEPTH must be from 2 to 2^LSN_MB_AW");
    end
    if (WIDTH < 1 || WIDTH > LSN_MB_DW) begin : g_bad_width
      $error("lsn_ram_1r1w: WIDTH must be from 1 to LSN_MB_DW");
    end
    if (MB_ID < 0 || MB_ID >= (1 << LSN_MB_ID_W)) begin : g_bad_id
      $error("lsn_ram_1r1w: MB_ID out of range");
    end
    if (LSN_MB_ID_W != 8 || LSN_MB_AW != 16 || LSN_MB_DW != 144) begin : g_bad_bus
      $error("lsn_ram_1r1w: MBIST port widths differ from lsn_defs.vh");
    end
    if (NCP < 1 || (NCP & (NCP - 1)) != 0 || NCP > DEPTH) begin : g_bad_ncp
      $error("lsn_ram_1r1w: NCP must be a power of two, at most DEPTH");
    end
  endgenerate

  localparam [LSN_MB_ID_W-1:0] MY_ID = MB_ID[LSN_MB_ID_W-1:0];

  wire                 mb_sel;  // MBIST owns the RAM this cycle
  wire [      NCP-1:0] ram_rd_en;
  wire [   NCP*AW-1:0] ram_rd_addr;
  wire [    WIDTH-1:0] ram_rd_data;
  wire [      NCP-1:0] ram_wr_en;
  wire [   NCP*AW-1:0] ram_wr_addr;
  wire [NCP*WIDTH-1:0] ram_wr_data;
  reg                  mb_rd_q;  // the previous cycle was a selected raw read
  wire                 unused_mbist_bits;  // bus bits above this RAM's size

  assign unused_mbist_bits = ^{mbist_addr, mbist_wdata};

  assign mb_sel = mbist_en & (mbist_id == MY_ID);

  // the MBIST multiplexer, once per copy
  genvar gk;
  generate
    for (gk = 0; gk < NCP; gk = gk + 1) begin : g_k
      assign ram_rd_en[gk] = ~scan_en & (mb_sel ? ~mbist_we : rd_en[gk]);
      assign ram_rd_addr[gk*AW+:AW] = mb_sel ? mbist_addr[AW-1:0] : rd_addr[gk*AW+:AW];
      assign ram_wr_en[gk] = ~scan_en & (mb_sel ? mbist_we : wr_en[gk]);
      assign ram_wr_addr[gk*AW+:AW] = mb_sel ? mbist_addr[AW-1:0] : wr_addr[gk*AW+:AW];
      assign ram_wr_data[gk*WIDTH+:WIDTH] = mb_sel ? mbist_wdata[WIDTH-1:0] :
          wr_data[gk*WIDTH+:WIDTH];
    end
  endgenerate

  // a flop without reset: the MBIST bus is idle during reset, so the flag is
  // zero from the first edge
  always @(posedge clk) begin
    mb_rd_q <= mb_sel & ~mbist_we & ~scan_en;
  end

  generate
    if (WIDTH < LSN_MB_DW) begin : g_mb_pad
      assign mbist_rdata = mb_rd_q ? {{(LSN_MB_DW - WIDTH) {1'b0}}, ram_rd_data} :
          {LSN_MB_DW{1'b0}};
    end else begin : g_mb_full
      assign mbist_rdata = mb_rd_q ? ram_rd_data : {LSN_MB_DW{1'b0}};
    end
  endgenerate

  assign rd_data = ram_rd_data;

  // Array storage: each access takes the copy that serves its address (the
  // address's upper bits in copy 0), as the tiles do.
  localparam integer CPW = (NCP > 1) ? $clog2(NCP) : 1;

  wire [  CPW-1:0] rd_cp;
  wire [  CPW-1:0] wr_cp;
  wire             arr_rd_en;
  wire [   AW-1:0] arr_rd_addr;
  wire             arr_wr_en;
  wire [   AW-1:0] arr_wr_addr;
  wire [WIDTH-1:0] arr_wr_data;

  generate
    if (NCP > 1) begin : g_cp_sel
      assign rd_cp = ram_rd_addr[AW-1-:CPW];
      assign wr_cp = ram_wr_addr[AW-1-:CPW];
    end else begin : g_cp_one
      assign rd_cp = 1'b0;
      assign wr_cp = 1'b0;
    end
  endgenerate

  assign arr_rd_en   = ram_rd_en[rd_cp];
  assign arr_rd_addr = ram_rd_addr[rd_cp*AW+:AW];
  assign arr_wr_en   = ram_wr_en[wr_cp];
  assign arr_wr_addr = ram_wr_addr[wr_cp*AW+:AW];
  assign arr_wr_data = ram_wr_data[wr_cp*WIDTH+:WIDTH];

`ifdef LSN_ASAP7
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      lsn_ram_1r1w_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .NCP  (NCP)
      ) u_tile (
          .clk    (clk),
          .rd_en  (ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_data),
          .wr_en  (ram_wr_en),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data)
      );
    end else begin : g_flops
      lsn_ram_1r1w_array #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_array (
          .clk    (clk),
          .rd_en  (arr_rd_en),
          .rd_addr(arr_rd_addr),
          .rd_data(ram_rd_data),
          .wr_en  (arr_wr_en),
          .wr_addr(arr_wr_addr),
          .wr_data(arr_wr_data)
      );
    end
  endgenerate
`else
  lsn_ram_1r1w_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk    (clk),
      .rd_en  (arr_rd_en),
      .rd_addr(arr_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (arr_wr_en),
      .wr_addr(arr_wr_addr),
      .wr_data(arr_wr_data)
  );
`endif

endmodule
