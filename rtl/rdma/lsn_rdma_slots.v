// ----------------------------------------------------------------------------
// lsn_rdma_slots: ID/slot table and R write stage of the read DMA.
//
// Function: one slot per AXI ID (16). A slot is allocated with its AR
//   (al_*), counts its R beats, writes them into the reorder buffer at row
//   {id, beat}, records SLVERR/DECERR, and is freed by the read scheduler
//   after its last beat (fr_*) or, once dropped (drop_cli), by the drop
//   engine after its last R (lowest such slot picked into a register, freed
//   from it in a cycle when the scheduler frees none). fe_* reports every
//   free, with its owner; de_* is the drop engine's pick register, so that
//   the slot counters of the request side form the same free from flops.
//   rerr_ev also reports an R beat for an ID not open (dropped, address 0)
//   and an r_last that disagrees with len (burst address).
// Latency: R handshake in cycle n -> ROB write and slot_rcv update at edge
//   n+1 (R1 stage); rerr_ev one cycle after R1. r_ready is always high:
//   every outstanding burst owns its slot.
// Handshakes: R valid/ready; al/fr/drop are single-cycle commands.
// ----------------------------------------------------------------------------
module lsn_rdma_slots #(
    parameter integer DW    = `LSN_AXI_DW,  // AXI data width
    parameter integer NCLI  = 10,   // clients
    parameter integer CLI_W = 4     // client index width
) (
    input  wire             clk,
    input  wire             rst_n,
    // allocation (AR into the AR buffer)
    input  wire             al_valid,
    input  wire [      3:0] al_id,
    input  wire [CLI_W-1:0] al_cli,
    input  wire [     39:0] al_addr,
    input  wire [      3:0] al_len,
    input  wire             al_rlast,     // last burst of the client region
    output wire [     15:0] free_mask,    // slot s free
    // drop: every allocated slot of the clients set here (pulse)
    input  wire [ NCLI-1:0] drop_cli,
    // free by the read scheduler (last beat read)
    input  wire             fr_valid,
    input  wire [      3:0] fr_id,
    input  wire [CLI_W-1:0] fr_cli,       // owner of that slot
    // every free, with the owner
    output wire             fe_valid,
    output wire [      3:0] fe_id,
    output wire [CLI_W-1:0] fe_cli,
    // drop engine's pick (freed when fr_valid is low)
    output wire             de_valid,
    output wire [CLI_W-1:0] de_cli,
    // AXI R (core side)
    input  wire             r_valid,
    output wire             r_ready,
    input  wire [      3:0] r_id,
    input  wire [   DW-1:0] r_data,
    input  wire [      1:0] r_resp,
    input  wire             r_last,
    // reorder-buffer write port
    output wire             rob_wr_en,
    output wire [      7:0] rob_wr_addr,
    output wire [   DW-1:0] rob_wr_data,
    // slot state to the read scheduler
    output wire [ 16*5-1:0] slot_rcv,     // beats received, 0..16
    output wire [ 16*4-1:0] slot_len,     // beats - 1
    output wire [     15:0] slot_rlast,
    output wire [     15:0] slot_err,     // SLVERR/DECERR seen
    // timeout and errors
    input  wire [     31:0] axi_timeout,
    output wire             rerr_ev,
    output wire [     39:0] rerr_addr,
    output wire             tmo_ev,
    output wire [     39:0] tmo_addr
);

  localparam integer NSLOT = 16;
  localparam integer RCV_W = 5;

  generate
    if (NCLI < 2 || NCLI >= (1 << CLI_W)) begin : g_bad_param
      $error("lsn_rdma_slots: NCLI does not fit CLI_W");
    end
  endgenerate

  // lowest set bit of a 16-bit mask (priority encoder)
  function [3:0] lowest16;
    input [15:0] m;
    integer i;
    begin
      lowest16 = 4'd0;
      for (i = NSLOT - 1; i >= 0; i = i - 1) begin
        if (m[i]) lowest16 = i[3:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------- slot state
  reg [NSLOT-1:0] free_q;
  reg [NSLOT-1:0] cmpl_q;  // every beat received
  reg [NSLOT-1:0] err_q;
  reg [NSLOT-1:0] drop_q;
  reg [NSLOT-1:0] rlast_q;
  reg [RCV_W-1:0] rcv_q[0:NSLOT-1];
  reg [3:0] len_q[0:NSLOT-1];
  reg [CLI_W-1:0] owner_q[0:NSLOT-1];
  reg [39:0] addr_q[0:NSLOT-1];  // burst address (datapath)

  // ---------------------------------------------------------------- R1 stage
  reg r1_valid_s1;
  reg [3:0] r1_id_s1;
  reg [DW-1:0] r1_data_s1;
  reg r1_xerr_s1;  // r_resp[1]: SLVERR or DECERR
  reg r1_rlast_s1;  // r_last of the beat
  reg rerr_ev_q;
  reg [39:0] rerr_addr_q;

  localparam integer CLI_N = 1 << CLI_W;
  wire             unused_ok = r_resp[0];  // EXOKAY is not requested; OKAY and EXOKAY pass
  wire [CLI_N-1:0] drop_pad = {{(CLI_N - NCLI) {1'b0}}, drop_cli};

  wire             r1_open = ~free_q[r1_id_s1] & ~cmpl_q[r1_id_s1];
  wire             r1_beat = r1_valid_s1 & r1_open;  // a beat of an open slot
  wire [      3:0] r1_idx = rcv_q[r1_id_s1][3:0];
  wire             r1_last = (r1_idx == len_q[r1_id_s1]);
  wire             r1_err = r1_beat & r1_xerr_s1;  // SLVERR or DECERR
  wire             r1_stray = r1_valid_s1 & ~r1_open;  // no outstanding burst
  wire             r1_lerr = r1_beat & (r1_rlast_s1 ^ r1_last);  // r_last mismatch
  wire             r1_ev = (r1_err & ~err_q[r1_id_s1]) | r1_lerr | r1_stray;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_s1 <= 1'b0;
    end else begin
      r1_valid_s1 <= r_valid;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      r1_id_s1 <= r_id;
      r1_data_s1 <= r_data;
      r1_xerr_s1 <= r_resp[1];
      r1_rlast_s1 <= r_last;
    end
  end

  // ---------------------------------------------------------------- frees
  // The drop engine picks the lowest dropped slot whose last R has come
  // into a register, with its owner, and frees it from there in a cycle
  // without a scheduler free: every free event (fe_*) is a 2:1 select of
  // flops, so that the slot counters' update does not start at a priority
  // encoder. The picked slot, and a slot whose scheduler free is in this
  // cycle, are not picked (again): a slot is freed once.
  reg              de_v_q;
  reg  [      3:0] de_id_q;
  reg  [CLI_W-1:0] de_cli_q;
  wire [NSLOT-1:0] de_held = de_v_q ? (16'd1 << de_id_q) : {NSLOT{1'b0}};
  wire [NSLOT-1:0] fr_held = fr_valid ? (16'd1 << fr_id) : {NSLOT{1'b0}};
  wire [NSLOT-1:0] drop_done = drop_q & cmpl_q & ~free_q & ~de_held & ~fr_held;
  wire             de_take = de_v_q & ~fr_valid;
  wire             de_load = (~de_v_q | de_take) & (|drop_done);
  wire [      3:0] de_pick = lowest16(drop_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      de_v_q <= 1'b0;
    end else if (de_load) begin
      de_v_q <= 1'b1;
    end else if (de_take) begin
      de_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (de_load) begin
      de_id_q  <= de_pick;
      de_cli_q <= owner_q[de_pick];
    end
  end

  assign fe_valid = fr_valid | de_take;
  assign fe_id    = fr_valid ? fr_id : de_id_q;
  assign fe_cli   = fr_valid ? fr_cli : de_cli_q;
  assign de_valid = de_v_q;
  assign de_cli   = de_cli_q;

  // ---------------------------------------------------------------- per-slot update
  genvar gs;
  generate
    for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_slot
      wire alloc_here = al_valid & (al_id == gs);
      wire free_here = fe_valid & (fe_id == gs);
      wire beat_here = r1_beat & (r1_id_s1 == gs);
      wire drop_here = ~free_q[gs] & drop_pad[owner_q[gs]];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          free_q[gs]  <= 1'b1;
          cmpl_q[gs]  <= 1'b0;
          err_q[gs]   <= 1'b0;
          drop_q[gs]  <= 1'b0;
          rlast_q[gs] <= 1'b0;
          rcv_q[gs]   <= {RCV_W{1'b0}};
          len_q[gs]   <= 4'd0;
          owner_q[gs] <= {CLI_W{1'b0}};
        end else if (alloc_here) begin
          free_q[gs]  <= 1'b0;
          cmpl_q[gs]  <= 1'b0;
          err_q[gs]   <= 1'b0;
          drop_q[gs]  <= 1'b0;
          rlast_q[gs] <= al_rlast;
          rcv_q[gs]   <= {RCV_W{1'b0}};
          len_q[gs]   <= al_len;
          owner_q[gs] <= al_cli;
        end else begin
          if (free_here) begin
            free_q[gs] <= 1'b1;
            drop_q[gs] <= 1'b0;
          end else if (drop_here) begin
            drop_q[gs] <= 1'b1;
          end
          if (beat_here) begin
            rcv_q[gs] <= rcv_q[gs] + {{(RCV_W - 1) {1'b0}}, 1'b1};
            if (r1_last) cmpl_q[gs] <= 1'b1;
            if (r1_xerr_s1) err_q[gs] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (alloc_here) begin
          addr_q[gs] <= al_addr;
        end
      end

      assign slot_rcv[gs*RCV_W+:RCV_W] = rcv_q[gs];
      assign slot_len[gs*4+:4]         = len_q[gs];
    end
  endgenerate

  // ---------------------------------------------------------------- error event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerr_ev_q <= 1'b0;
    end else begin
      rerr_ev_q <= r1_ev;
    end
  end

  always @(posedge clk) begin
    if (r1_ev) begin
      rerr_addr_q <= r1_stray ? 40'd0 : addr_q[r1_id_s1];
    end
  end

  // ---------------------------------------------------------------- timeout
  wire       tmo_ev_w;
  wire [3:0] tmo_id;

  lsn_axi_tmo #(
      .N    (NSLOT),
      .IDX_W(4)
  ) u_tmo (
      .clk      (clk),
      .rst_n    (rst_n),
      .tmo_limit(axi_timeout),
      .st_valid (al_valid),
      .st_id    (al_id),
      .pend     (~free_q & ~cmpl_q),
      .ev       (tmo_ev_w),
      .ev_id    (tmo_id)
  );

  // ---------------------------------------------------------------- outputs
  assign free_mask   = free_q;
  assign slot_rlast  = rlast_q;
  assign slot_err    = err_q;
  assign r_ready     = 1'b1;
  assign rob_wr_en   = r1_beat & ~drop_q[r1_id_s1];
  assign rob_wr_addr = {r1_id_s1, r1_idx};
  assign rob_wr_data = r1_data_s1;
  assign rerr_ev     = rerr_ev_q;
  assign rerr_addr   = rerr_addr_q;
  assign tmo_ev      = tmo_ev_w;
  assign tmo_addr    = addr_q[tmo_id];

endmodule
