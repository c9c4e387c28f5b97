// ----------------------------------------------------------------------------
// lsn_ram_1r1w_asap7: 1R1W RAM tiled from ASAP7 fakeregfile macros.
//
// Function: the macro with the smallest placed footprint (LEF size plus the
//           2 um halo on each side, times the number of tiles) is chosen at
//           elaboration among fakeregfile_128x64, _64x64, _32x46. Both macro
//           clocks are clk; the write mask is tied to all ones (whole-word
//           writes). Depth rows are selected by the upper address bits of
//           each port, width columns padded with zeros.
// Copies:   NCP copies of every port input (enables, addresses, write data;
//           equal by construction, from the user's replicated registers):
//           copy k drives the tile rows of addresses k*DEPTH/NCP ..
//           (k+1)*DEPTH/NCP-1, so that no one net reaches every tile.
// Latency:  one cycle; the row of a read is registered to select the output.
// Use:      only inside lsn_ram_1r1w under LSN_ASAP7.
// ----------------------------------------------------------------------------
module lsn_ram_1r1w_asap7 #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 64,
    parameter integer NCP = 1  // port copies (a power of two)
) (
    input  wire                         clk,
    input  wire [              NCP-1:0] rd_en,
    input  wire [NCP*$clog2(DEPTH)-1:0] rd_addr,
    output wire [            WIDTH-1:0] rd_data,
    input  wire [              NCP-1:0] wr_en,
    input  wire [NCP*$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        NCP*WIDTH-1:0] wr_data
);

  localparam integer NMACRO = 3;

  // macro words, bits and footprint with halo (um^2, rounded)
  function integer MAC_D;
    input integer m;
    begin
      case (m)
        0: MAC_D = 128;
        1: MAC_D = 64;
        default: MAC_D = 32;
      endcase
    end
  endfunction

  function integer MAC_W;
    input integer m;
    begin
      case (m)
        0: MAC_W = 64;
        1: MAC_W = 64;
        default: MAC_W = 46;
      endcase
    end
  endfunction

  function integer MAC_AREA;
    input integer m;
    begin
      case (m)
        0: MAC_AREA = 465;  // fakeregfile_128x64: 12.36 x 37.6
        1: MAC_AREA = 396;  // fakeregfile_64x64:  12.36 x 32.0
        default: MAC_AREA = 210;  // fakeregfile_32x46: 10.08 x 20.8
      endcase
    end
  endfunction

  function integer COST;
    input integer m;
    begin
      COST = ((DEPTH + MAC_D(m) - 1) / MAC_D(m)) * ((WIDTH + MAC_W(m) - 1) / MAC_W(m)) *
          MAC_AREA(m);
    end
  endfunction

  function integer BEST;
    input integer first;
    integer m;
    begin
      BEST = first;
      for (m = first + 1; m < NMACRO; m = m + 1) begin
        if (COST(m) < COST(BEST)) begin
          BEST = m;
        end
      end
    end
  endfunction

  localparam integer MACRO = BEST(0);
  localparam integer MD = MAC_D(MACRO);
  localparam integer MW = MAC_W(MACRO);
  localparam integer MAW = $clog2(MD);
  localparam integer AW = $clog2(DEPTH);
  localparam integer NR = (DEPTH + MD - 1) / MD;  // depth tiles
  localparam integer NC = (WIDTH + MW - 1) / MW;  // width tiles
  localparam integer ROW_W = (AW > MAW) ? AW - MAW : 1;

  generate
    if (NCP < 1 || (NCP & (NCP - 1)) != 0 || NR % NCP != 0) begin : g_bad_ncp
      $error("lsn_ram_1r1w_asap7: NCP must be a power of two that divides the tile rows");
    end
  endgenerate

  wire [  NCP*MAW-1:0] mac_raddr;
  wire [  NCP*MAW-1:0] mac_waddr;
  wire [NCP*NC*MW-1:0] wdata_pad;
  wire [ NR*NC*MW-1:0] rd_all;
  wire [NCP*ROW_W-1:0] rd_row;
  wire [NCP*ROW_W-1:0] wr_row;
  reg  [    ROW_W-1:0] rd_row_q;  // row of the last read
  wire                 unused_tile_bits;  // padding columns; row of a one-row tile
  wire [       MW-1:0] mask_ones;

  assign mask_ones = {MW{1'b1}};

  genvar gk;
  generate
    for (gk = 0; gk < NCP; gk = gk + 1) begin : g_k
      wire [AW-1:0] ra = rd_addr[gk*AW+:AW];
      wire [AW-1:0] wa = wr_addr[gk*AW+:AW];
      if (AW >= MAW) begin : g_addr_full
        assign mac_raddr[gk*MAW+:MAW] = ra[MAW-1:0];
        assign mac_waddr[gk*MAW+:MAW] = wa[MAW-1:0];
      end else begin : g_addr_pad
        assign mac_raddr[gk*MAW+:MAW] = {{(MAW - AW) {1'b0}}, ra};
        assign mac_waddr[gk*MAW+:MAW] = {{(MAW - AW) {1'b0}}, wa};
      end
      if (AW > MAW) begin : g_row
        assign rd_row[gk*ROW_W+:ROW_W] = ra[AW-1:MAW];
        assign wr_row[gk*ROW_W+:ROW_W] = wa[AW-1:MAW];
      end else begin : g_one_row
        assign rd_row[gk*ROW_W+:ROW_W] = 1'b0;
        assign wr_row[gk*ROW_W+:ROW_W] = 1'b0;
      end
      if (NC * MW > WIDTH) begin : g_wpad
        assign wdata_pad[gk*NC*MW+:NC*MW] = {{(NC * MW - WIDTH) {1'b0}}, wr_data[gk*WIDTH+:WIDTH]};
      end else begin : g_wfull
        assign wdata_pad[gk*NC*MW+:NC*MW] = wr_data[gk*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // the output select follows copy 0 (one register, next to the read mux)
  always @(posedge clk) begin
    if (rd_en[0]) begin
      rd_row_q <= rd_row[ROW_W-1:0];
    end
  end

  assign unused_tile_bits = ^{rd_all, rd_row_q};

  genvar gr;
  genvar gc;
  generate
    for (gr = 0; gr < NR; gr = gr + 1) begin : g_r
      localparam [ROW_W-1:0] ROW_ID = gr;
      localparam integer K = gr / (NR / NCP);  // the copy that drives this row
      wire ren_row;
      wire wen_row;
      assign ren_row = rd_en[K] & (rd_row[K*ROW_W+:ROW_W] == ROW_ID);
      assign wen_row = wr_en[K] & (wr_row[K*ROW_W+:ROW_W] == ROW_ID);
      for (gc = 0; gc < NC; gc = gc + 1) begin : g_c
        if (MACRO == 0) begin : g_m128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ren_row),
              .raddr_in (mac_raddr[K*MAW+:MAW]),
              .rdata_out(rd_all[(gr*NC+gc)*MW+:MW]),
              .wclk     (clk),
              .wen_in   (wen_row),
              .waddr_in (mac_waddr[K*MAW+:MAW]),
              .wdata_in (wdata_pad[(K*NC+gc)*MW+:MW]),
              .wmask_in (mask_ones)
          );
        end else if (MACRO == 1) begin : g_m64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (ren_row),
              .raddr_in (mac_raddr[K*MAW+:MAW]),
              .rdata_out(rd_all[(gr*NC+gc)*MW+:MW]),
              .wclk     (clk),
              .wen_in   (wen_row),
              .waddr_in (mac_waddr[K*MAW+:MAW]),
              .wdata_in (wdata_pad[(K*NC+gc)*MW+:MW]),
              .wmask_in (mask_ones)
          );
        end else begin : g_m32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (ren_row),
              .raddr_in (mac_raddr[K*MAW+:MAW]),
              .rdata_out(rd_all[(gr*NC+gc)*MW+:MW]),
              .wclk     (clk),
              .wen_in   (wen_row),
              .waddr_in (mac_waddr[K*MAW+:MAW]),
              .wdata_in (wdata_pad[(K*NC+gc)*MW+:MW]),
              .wmask_in (mask_ones)
          );
        end
      end
    end
    if (NR > 1) begin : g_rd_mux
      assign rd_data = rd_all[rd_row_q*NC*MW+:WIDTH];
    end else begin : g_rd_one
      assign rd_data = rd_all[WIDTH-1:0];
    end
  endgenerate

endmodule
