// ----------------------------------------------------------------------------
// lsn_bnd_mbcp: NCP copies of the MBIST bus, each for one group of RAMs next
// to it (partitions page, MBIST bus copies).
//
// Function: each copy registers the block's MBIST port (mb_port, fields
//           {wdata, we, addr, id, en} as the host side's copies) gated by
//           MBIST_CTRL.PORT_ENABLE, as the host side's copy does: en (reset)
//           loads mbist_en & port_enable every cycle, the payload (no reset)
//           loads in a cycle with that enable. Only the low AW address and
//           DW data bits are registered (the groups' use); the bits above are
//           zero at the outputs. Each copy is a generate block of its own
//           with kept flops, so that synthesis keeps the copies apart.
// Latency:  a request at the port in cycle T is at the outputs in T+1, the
//           cycle of the host side's copies.
// Handshakes: none (one raw access per cycle, integration page).
// ----------------------------------------------------------------------------
module lsn_bnd_mbcp #(
    parameter integer NCP = 1,    // copies
    parameter integer AW  = 16,   // address bits registered (1..16)
    parameter integer DW  = 144,  // data bits registered (1..144)
    parameter integer MBW = 170   // LSN_HB_MB_W of lsn_bnd_defs.vh
) (
    input  wire               clk,
    input  wire               rst_n,
    // the block's MBIST port and MBIST_CTRL.PORT_ENABLE
    input  wire               port_enable,
    input  wire [    MBW-1:0] mb_port,
    // the copies, copy k to group k of the RAM wrappers
    output wire [    NCP-1:0] cp_en,
    output wire [  NCP*8-1:0] cp_id,
    output wire [ NCP*16-1:0] cp_addr,
    output wire [    NCP-1:0] cp_we,
    output wire [NCP*144-1:0] cp_wdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  generate
    if (NCP < 1 || AW < 1 || AW > LSN_MB_AW || DW < 1 || DW > LSN_MB_DW) begin : g_bad_w
      $error("lsn_bnd_mbcp: NCP >= 1, AW 1..LSN_MB_AW and DW 1..LSN_MB_DW");
    end
    if (MBW != LSN_HB_MB_W || LSN_MB_ID_W != 8 || LSN_MB_AW != 16 || LSN_MB_DW != 144)
    begin : g_bad_bus
      $error("lsn_bnd_mbcp: MBIST bus widths differ from lsn_defs.vh / lsn_bnd_defs.vh");
    end
  endgenerate

  // port fields, {wdata, we, addr, id, en}
  wire          mb_en = mb_port[0];
  wire [   7:0] mb_id = mb_port[1+:8];
  wire [AW-1:0] mb_addr = mb_port[9+:AW];
  wire          mb_we = mb_port[25];
  wire [DW-1:0] mb_wdata = mb_port[26+:DW];
  wire          gated_en = mb_en & port_enable;

  // bus bits above the registered ones are not used by the groups
  // verilator lint_off UNUSEDSIGNAL
  wire          unused_bits = ^mb_port;
  // verilator lint_on UNUSEDSIGNAL

  genvar k;
  generate
    for (k = 0; k < NCP; k = k + 1) begin : g_copy
      reg          en_q;
      reg [   7:0] id_q;
      reg [AW-1:0] addr_q;
      reg          we_q;
      reg [DW-1:0] wdata_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q <= 1'b0;
        end else begin
          en_q <= gated_en;
        end
      end

      // a copy whose en is low is ignored by the RAMs
      (* keep *)
      always @(posedge clk) begin
        if (gated_en) begin
          id_q    <= mb_id;
          addr_q  <= mb_addr;
          we_q    <= mb_we;
          wdata_q <= mb_wdata;
        end
      end

      assign cp_en[k]      = en_q;
      assign cp_id[k*8+:8] = id_q;
      assign cp_we[k]      = we_q;
      if (AW < 16) begin : g_addr_pad
        assign cp_addr[k*16+:16] = {{(16 - AW) {1'b0}}, addr_q};
      end else begin : g_addr_full
        assign cp_addr[k*16+:16] = addr_q;
      end
      if (DW < 144) begin : g_data_pad
        assign cp_wdata[k*144+:144] = {{(144 - DW) {1'b0}}, wdata_q};
      end else begin : g_data_full
        assign cp_wdata[k*144+:144] = wdata_q;
      end
    end
  endgenerate

endmodule
