// ----------------------------------------------------------------------------
// lsn_rdma_rob: reorder buffer and in-order read scheduler of the read DMA.
//
// Function: the ROB (lsn_ram_1r1w_ecc, 16 slots x 16 beats, SEC-DED) holds
//   R beats at row {slot, beat}. Each client keeps an order FIFO of its slot
//   IDs (pushed at allocation, head in a register) and a read pointer; one beat per cycle is read
//   for the client chosen by a round-robin arbiter among those whose next
//   beat has arrived and, for the descriptor and kernel clients, whose
//   4-beat output FIFO (flops, {err, end, data}) has a credit; an input
//   group's beat goes to the staging register sw_* (the lease guarantees its
//   staging row). Reading a slot's last beat frees it (fr_*, registered). A
//   clear (clr_cli) empties the client's FIFOs and drops its reads in flight.
// Latency: read in cycle n (slot_rcv counted the beat at an earlier edge) ->
//   corrected data written into the output FIFO, or the staging register, at
//   the end of n+2 -> hb_valid or sw_valid in cycle n+3; fr_* in n+1.
//   Credits count stored beats plus reads in flight, so a client receives
//   one beat per cycle with four entries.
// Handshakes: hb_valid/hb_ready per direct client (valid from flops); sw_*
//   is a push without back-pressure.
// ----------------------------------------------------------------------------
module lsn_rdma_rob #(
    parameter integer DW       = `LSN_AXI_DW,  // AXI data width
    parameter integer NCLI     = 10,           // clients
    parameter integer CLI_W    = 4,            // client index width
    parameter integer NDIR     = 2,            // clients 0..NDIR-1 have output FIFOs
    parameter integer HB_DEPTH = 4,            // output-FIFO beats per direct client
    parameter integer OF_DEPTH = 16            // order-FIFO entries per client
) (
    input  wire               clk,
    input  wire               rst_n,
    // allocation: push the slot into its client's order FIFO
    input  wire               al_valid,
    input  wire [        3:0] al_id,
    input  wire [  CLI_W-1:0] al_cli,
    // client clear (pulse)
    input  wire [   NCLI-1:0] clr_cli,
    // slot state
    input  wire [   16*5-1:0] slot_rcv,
    input  wire [   16*4-1:0] slot_len,
    input  wire [       15:0] slot_rlast,
    input  wire [       15:0] slot_err,
    // free at the read of a slot's last beat
    output wire               fr_valid,
    output wire [        3:0] fr_id,
    output wire [  CLI_W-1:0] fr_cli,       // owner of the freed slot
    // ROB write port (R1 stage)
    input  wire               rob_wr_en,
    input  wire [        7:0] rob_wr_addr,
    input  wire [     DW-1:0] rob_wr_data,
    // output FIFOs of the direct clients (descriptor, kernel)
    output wire [   NDIR-1:0] hb_valid,
    input  wire [   NDIR-1:0] hb_ready,
    output wire [NDIR*DW-1:0] hb_data,
    output wire [   NDIR-1:0] hb_end,       // last beat of the client region
    output wire [   NDIR-1:0] hb_err,       // the burst saw SLVERR/DECERR
    // input-group beats to the staging regions (H1 register)
    output wire               sw_valid,
    output wire [        2:0] sw_grp,
    output wire [     DW+1:0] sw_data,      // {err, end, data}
    output wire               dlv_idle,     // nothing queued, buffered or in flight
    // ECC events and injection
    output wire               ce_ev,
    output wire               ue_ev,
    output wire [       39:0] err_addr,     // ROB row
    input  wire [        1:0] inj_ecc,
    output wire               inj_done,
    // MBIST and scan
    input  wire               scan_en,
    input  wire               mbist_en,
    input  wire [        7:0] mbist_id,
    input  wire [       15:0] mbist_addr,
    input  wire               mbist_we,
    input  wire [      143:0] mbist_wdata,
    output wire [      143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer HBE_W = DW + 2;  // head-buffer entry {err, end, data}
  localparam integer CRED_W = $clog2(HB_DEPTH + 1);
  localparam integer ARB_W = $clog2(NCLI);
  localparam [CRED_W-1:0] CRED_FULL = HB_DEPTH[CRED_W-1:0];

  generate
    if (HB_DEPTH < 4 || OF_DEPTH < 16 || NCLI != NDIR + 8 || NDIR < 1) begin : g_bad_param
      $error("lsn_rdma_rob: 4-beat output FIFOs, 16-slot order FIFOs, NDIR + 8 clients");
    end
  endgenerate

  // ---------------------------------------------------------------- per-client state
  reg [NCLI-1:0] gen_q;  // generation, flipped at a clear
  reg [3:0] dptr_q[0:NCLI-1];  // next beat of the head slot
  reg [CRED_W-1:0] cred_q[0:NCLI-1];  // free head-buffer entries
  // head register of each order FIFO: the slot being read and its length
  reg [NCLI-1:0] hd_v_q;
  reg [3:0] hd_id_q[0:NCLI-1];
  reg [3:0] hd_len_q[0:NCLI-1];
  wire [NCLI-1:0] hd_load;
  wire [4*NCLI-1:0] hd_ids;
  wire [NCLI-1:0] of_valid;
  wire [NCLI-1:0] of_ready;
  wire [4*NCLI-1:0] of_data;
  wire [NCLI-1:0] avail;  // next beat present and a credit left
  wire [NCLI-1:0] last_beat;  // the next beat is the head slot's last
  wire [NCLI-1:0] gnt;
  wire [ARB_W-1:0] gnt_idx;
  wire [NCLI-1:0] dlv_wr;  // the beat in the decode stage is delivered
  wire [NDIR-1:0] hb_pop;
  wire [NCLI-1:0] of_wr_ready;
  wire [NDIR-1:0] hb_wr_ready;
  wire [(NCLI*($clog2(OF_DEPTH)+1))-1:0] of_count;
  wire [(NDIR*($clog2(HB_DEPTH)+1))-1:0] hb_count;
  wire [HBE_W*NDIR-1:0] hb_rd_data;
  wire [NCLI-1:0] cli_pop = {{(NCLI - NDIR) {1'b0}}, hb_pop};
  reg fr_valid_q;
  reg [3:0] fr_id_q;
  reg [CLI_W-1:0] fr_cli_q;
  reg sw_valid_q;
  reg [2:0] sw_grp_q;
  reg [HBE_W-1:0] sw_data_q;

  // ---------------------------------------------------------------- read pipeline tags
  reg t1_valid_s1;
  reg [ARB_W-1:0] t1_cli_s1;
  reg t1_gen_s1;
  reg t1_end_s1;
  reg t1_err_s1;
  reg t2_valid_s2;
  reg [ARB_W-1:0] t2_cli_s2;
  reg t2_gen_s2;
  reg t2_end_s2;
  reg t2_err_s2;

  wire rob_rvalid;
  wire [DW-1:0] rob_rdata;
  wire rob_ce;
  wire rob_ue;
  wire [7:0] rob_raddr;
  reg ce_ev_q;
  reg ue_ev_q;
  reg [7:0] err_addr_q;

  genvar gc;
  generate
    for (gc = 0; gc < NCLI; gc = gc + 1) begin : g_cli
      // The slot ID at the head of the order FIFO moves into a head
      // register with its length when the head is empty or its last beat
      // is read: the scheduler selects the head slot's rcv by a flop, and
      // the next slot is in the register in the cycle after the last read.
      wire [3:0] head_id = hd_id_q[gc];
      wire [4:0] head_rcv = slot_rcv[head_id*5+:5];
      wire [3:0] of_id = of_data[gc*4+:4];
      wire       issue = gnt[gc];
      wire       hd_pop = issue & last_beat[gc];

      // a direct client needs an output-FIFO credit; a group's staging row
      // is guaranteed by its lease
      wire       cred_ok = (gc >= NDIR) | (cred_q[gc] != {CRED_W{1'b0}});
      wire       cred_use = issue & (gc < NDIR);  // groups keep their credits full

      assign last_beat[gc] = (dptr_q[gc] == hd_len_q[gc]);
      assign avail[gc] = hd_v_q[gc] & (head_rcv > {1'b0, dptr_q[gc]}) & cred_ok & ~clr_cli[gc];
      assign hd_load[gc] = (~hd_v_q[gc] | hd_pop) & of_valid[gc] & ~clr_cli[gc];
      assign of_ready[gc] = hd_load[gc];
      assign hd_ids[gc*4+:4] = hd_id_q[gc];
      assign dlv_wr[gc]    = rob_rvalid & t2_valid_s2 & (t2_cli_s2 == gc) &
                             (t2_gen_s2 == gen_q[gc]) & ~clr_cli[gc];

      // order FIFO: slot IDs of the client in allocation (address) order
      lsn_sync_fifo #(
          .WIDTH(4),
          .DEPTH(OF_DEPTH)
      ) u_order (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr     (clr_cli[gc]),
          .wr_valid(al_valid & (al_cli == gc)),
          .wr_ready(of_wr_ready[gc]),
          .wr_data (al_id),
          .rd_valid(of_valid[gc]),
          .rd_ready(of_ready[gc]),
          .rd_data (of_data[gc*4+:4]),
          .count   (of_count[gc*($clog2(OF_DEPTH)+1)+:($clog2(OF_DEPTH)+1)])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hd_v_q[gc] <= 1'b0;
        end else if (clr_cli[gc]) begin
          hd_v_q[gc] <= 1'b0;
        end else if (hd_load[gc]) begin
          hd_v_q[gc] <= 1'b1;
        end else if (hd_pop) begin
          hd_v_q[gc] <= 1'b0;
        end
      end

      // a slot's length is written at its allocation, with its FIFO entry
      always @(posedge clk) begin
        if (hd_load[gc]) begin
          hd_id_q[gc]  <= of_id;
          hd_len_q[gc] <= slot_len[of_id*4+:4];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gen_q[gc]  <= 1'b0;
          dptr_q[gc] <= 4'd0;
          cred_q[gc] <= CRED_FULL;
        end else if (clr_cli[gc]) begin
          gen_q[gc]  <= ~gen_q[gc];
          dptr_q[gc] <= 4'd0;
          cred_q[gc] <= CRED_FULL;
        end else begin
          if (issue) begin
            dptr_q[gc] <= last_beat[gc] ? 4'd0 : dptr_q[gc] + 4'd1;
          end
          case ({
            cred_use, cli_pop[gc]
          })
            2'b10:   cred_q[gc] <= cred_q[gc] - {{(CRED_W - 1) {1'b0}}, 1'b1};
            2'b01:   cred_q[gc] <= cred_q[gc] + {{(CRED_W - 1) {1'b0}}, 1'b1};
            default: cred_q[gc] <= cred_q[gc];
          endcase
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- output FIFOs
  genvar gd;
  generate
    for (gd = 0; gd < NDIR; gd = gd + 1) begin : g_dir
      assign hb_pop[gd] = hb_valid[gd] & hb_ready[gd];

      // beats ready for the descriptor or kernel client
      lsn_sync_fifo #(
          .WIDTH(HBE_W),
          .DEPTH(HB_DEPTH)
      ) u_head (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr     (clr_cli[gd]),
          .wr_valid(dlv_wr[gd]),
          .wr_ready(hb_wr_ready[gd]),
          .wr_data ({t2_err_s2, t2_end_s2, rob_rdata}),
          .rd_valid(hb_valid[gd]),
          .rd_ready(hb_ready[gd]),
          .rd_data (hb_rd_data[gd*HBE_W+:HBE_W]),
          .count   (hb_count[gd*($clog2(HB_DEPTH)+1)+:($clog2(HB_DEPTH)+1)])
      );

      assign hb_data[gd*DW+:DW] = hb_rd_data[gd*HBE_W+:DW];
      assign hb_end[gd]         = hb_rd_data[gd*HBE_W+DW];
      assign hb_err[gd]         = hb_rd_data[gd*HBE_W+DW+1];
    end
  endgenerate

  // ---------------------------------------------------------------- staging register (H1)
  // A group beat leaves the decode stage into one register before the HBR
  // write (its SEC-DED encode): one ECC operation per stage.
  wire       sw_load = |dlv_wr[NCLI-1:NDIR];
  wire [3:0] sw_cli = {{(4 - ARB_W) {1'b0}}, t2_cli_s2} - NDIR[3:0];  // group index in [2:0]

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_valid_q <= 1'b0;
    end else begin
      sw_valid_q <= sw_load;
    end
  end

  always @(posedge clk) begin
    if (sw_load) begin
      sw_grp_q  <= sw_cli[2:0];
      sw_data_q <= {t2_err_s2, t2_end_s2, rob_rdata};
    end
  end

  assign sw_valid = sw_valid_q;
  assign sw_grp   = sw_grp_q;
  assign sw_data  = sw_data_q;

  // ---------------------------------------------------------------- read scheduler
  lsn_rr_arb #(
      .N(NCLI)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (avail),
      .take   (|avail),
      .gnt    (gnt),
      .gnt_idx(gnt_idx)
  );

  wire [3:0] sel_id = hd_ids[gnt_idx*4+:4];
  wire [3:0] sel_ptr = dptr_q[gnt_idx];
  wire       sel_last = last_beat[gnt_idx];
  wire       rd_en = |avail;

  // the free of a slot whose last beat is read reaches the slot table and
  // the counts one cycle later (registered), with its owner (the client
  // read), so that the slot counters decode it from flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid_q <= 1'b0;
      fr_id_q    <= 4'd0;
      fr_cli_q   <= {CLI_W{1'b0}};
    end else begin
      fr_valid_q <= rd_en & sel_last;
      fr_id_q    <= sel_id;
      fr_cli_q   <= {{(CLI_W - ARB_W) {1'b0}}, gnt_idx};
    end
  end

  assign fr_valid = fr_valid_q;
  assign fr_id    = fr_id_q;
  assign fr_cli   = fr_cli_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_s1 <= 1'b0;
      t2_valid_s2 <= 1'b0;
    end else begin
      t1_valid_s1 <= rd_en;
      t2_valid_s2 <= t1_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      t1_cli_s1 <= gnt_idx;
      t1_gen_s1 <= gen_q[gnt_idx];
      t1_end_s1 <= sel_last & slot_rlast[sel_id];
      t1_err_s1 <= slot_err[sel_id];
    end
    if (t1_valid_s1) begin
      t2_cli_s2 <= t1_cli_s1;
      t2_gen_s2 <= t1_gen_s1;
      t2_end_s2 <= t1_end_s1;
      t2_err_s2 <= t1_err_s1;
    end
  end

  // ---------------------------------------------------------------- reorder buffer RAM
  lsn_ram_1r1w_ecc #(
      .DEPTH (256),
      .DATA_W(DW),
      .MB_ID (LSN_MB_ID_ROB)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (rd_en),
      .rd_addr    ({sel_id, sel_ptr}),
      .rvalid     (rob_rvalid),
      .rdata      (rob_rdata),
      .ce         (rob_ce),
      .ue         (rob_ue),
      .raddr      (rob_raddr),
      .wr_en      (rob_wr_en),
      .wr_addr    (rob_wr_addr),
      .wdata      (rob_wr_data),
      .inj_ecc    (inj_ecc),
      .inj_done   (inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mbist_rdata)
  );

  // ---------------------------------------------------------------- ECC events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_ev_q <= 1'b0;
      ue_ev_q <= 1'b0;
    end else begin
      ce_ev_q <= rob_rvalid & rob_ce;
      ue_ev_q <= rob_rvalid & rob_ue;
    end
  end

  always @(posedge clk) begin
    if (rob_rvalid) begin
      err_addr_q <= rob_raddr;
    end
  end

  assign ce_ev = ce_ev_q;
  assign ue_ev = ue_ev_q;
  assign err_addr = {32'd0, err_addr_q};
  assign dlv_idle = ~(|of_valid) & ~(|hd_v_q) & ~(|hb_valid) & ~t1_valid_s1 & ~t2_valid_s2 &
                    ~sw_valid_q & ~fr_valid_q;

  // FIFO fill levels and write readies are guaranteed by the credits and the
  // slot caps; they are observed by the bound checker only.
  wire unused_ok = ^{of_wr_ready, hb_wr_ready, of_count, hb_count, sw_cli[3]};

endmodule
