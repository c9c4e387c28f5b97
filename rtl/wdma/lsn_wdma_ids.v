// ----------------------------------------------------------------------------
// lsn_wdma_ids: AW issue, ID table and B tracking of the write DMA.
//
// Function: takes the head of the burst queue when an ID is free (lowest
//   free ID, priority encoder) and the AW buffer has room; records address
//   and kind per ID; frees the ID at its B response (B1 stage), reports
//   SLVERR/DECERR (berr_ev) and, per ID, a response timeout (tmo_ev).
//   A B for an ID not busy is dropped and raises berr_ev (address 0); a B
//   for a busy ID before its core-side AW or last W handshake is dropped and
//   raises berr_ev with the burst address. The ID of each last W beat comes
//   from an ID order FIFO (W bursts leave in issue order).
// Latency: burst-queue head in cycle n -> aw_valid from cycle n+1 (skid
//   buffer). B handshake in cycle n -> bd_valid in cycle n+1, berr_ev in
//   cycle n+2. b_ready is always high.
// Handshakes: iq_valid/iq_pop (pop = issue); AW valid/ready through
//   lsn_skid_buf (outputs from flops); B valid/ready.
// ----------------------------------------------------------------------------
module lsn_wdma_ids #(
    parameter integer IDW = `LSN_AXI_IDW  // AXI ID width
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           block,        // no issue this cycle
    // burst queue head
    input  wire           iq_valid,
    output wire           iq_pop,
    input  wire [   39:0] iq_addr,
    input  wire [    3:0] iq_len,
    input  wire           iq_wb,        // the status write-back
    // AXI AW and B (core side)
    output wire           aw_valid,
    input  wire           aw_ready,
    output wire [IDW-1:0] aw_id,
    output wire [   39:0] aw_addr,
    output wire [    7:0] aw_len,
    input  wire           b_valid,
    output wire           b_ready,
    input  wire [IDW-1:0] b_id,
    input  wire [    1:0] b_resp,
    // AXI W (core side): last-beat handshake
    input  wire           wl_hs,        // w_valid, w_ready and w_last
    // B results
    output wire           bd_valid,     // a B for an outstanding ID (B1 stage)
    output wire           bd_wb,        // ... of the write-back
    output wire           ids_idle,     // no ID outstanding, AW buffer empty
    // timeout and errors
    input  wire [   31:0] axi_timeout,
    output wire           berr_ev,
    output wire [   39:0] berr_addr,
    output wire           tmo_ev,
    output wire [   39:0] tmo_addr
);

  localparam integer NID = 16;
  localparam integer AW_W = IDW + 40 + 4;

  generate
    if (IDW != 4) begin : g_bad_param
      $error("lsn_wdma_ids: IDW must be 4 (16 IDs)");
    end
  endgenerate

  // lowest set bit of a 16-bit mask (priority encoder)
  function [3:0] lowest16;
    input [15:0] m;
    integer i;
    begin
      lowest16 = 4'd0;
      for (i = NID - 1; i >= 0; i = i - 1) begin
        if (m[i]) lowest16 = i[3:0];
      end
    end
  endfunction

  reg [NID-1:0] busy_q;
  reg [NID-1:0] wb_q;  // the ID carries the write-back
  reg [NID-1:0] awd_q;  // AW handshake done (core side)
  reg [NID-1:0] wd_q;  // last W handshake done (core side)
  reg [39:0] addr_q[0:NID-1];  // burst address (datapath)
  reg b1_valid_s1;
  reg [3:0] b1_id_s1;
  reg b1_err_s1;
  reg berr_ev_q;
  reg [39:0] berr_addr_q;
  wire aw_in_ready;
  wire [3:0] free_id = lowest16(~busy_q);
  wire issue = iq_valid & ~block & aw_in_ready & ~(&busy_q);
  wire aw_hs = aw_valid & aw_ready;
  wire [3:0] wl_id;  // ID of the burst whose last W beat is handshaken
  // a B registered in B1 is checked against the table after its own cycle
  wire b1_busy = b1_valid_s1 & busy_q[b1_id_s1];
  wire b1_hit = b1_busy & awd_q[b1_id_s1] & wd_q[b1_id_s1];
  wire b1_early = b1_busy & ~(awd_q[b1_id_s1] & wd_q[b1_id_s1]);  // before AW or last W
  wire b1_stray = b1_valid_s1 & ~busy_q[b1_id_s1];  // no outstanding burst
  wire b1_ev = (b1_hit & b1_err_s1) | b1_early | b1_stray;

  // ---------------------------------------------------------------- ID table
  genvar gi;
  generate
    for (gi = 0; gi < NID; gi = gi + 1) begin : g_id
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[gi] <= 1'b0;
          wb_q[gi]   <= 1'b0;
        end else if (issue && free_id == gi) begin
          busy_q[gi] <= 1'b1;
          wb_q[gi]   <= iq_wb;
        end else if (b1_hit && b1_id_s1 == gi) begin
          busy_q[gi] <= 1'b0;
          wb_q[gi]   <= 1'b0;
        end
      end

      // Handshake flags: an AW handshake or a last W follows the issue of
      // its ID by at least one cycle, so clearing at issue never hides one.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          awd_q[gi] <= 1'b0;
          wd_q[gi]  <= 1'b0;
        end else if (issue && free_id == gi) begin
          awd_q[gi] <= 1'b0;
          wd_q[gi]  <= 1'b0;
        end else begin
          if (aw_hs && aw_id == gi) awd_q[gi] <= 1'b1;
          if (wl_hs && wl_id == gi) wd_q[gi] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (issue && free_id == gi) begin
          addr_q[gi] <= iq_addr;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- AW buffer
  wire [3:0] aw_len_b;

  lsn_skid_buf #(
      .WIDTH(AW_W)
  ) u_aw_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (issue),
      .in_ready (aw_in_ready),
      .in_data  ({free_id, iq_addr, iq_len}),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data ({aw_id, aw_addr, aw_len_b})
  );

  assign aw_len = {4'd0, aw_len_b};

  // ---------------------------------------------------------------- ID order
  // One entry per issued burst, popped at its last W handshake; an ID is
  // freed only after that pop, so at most NID entries are held.
  wire       io_valid;
  wire       io_wr_ready;
  wire [4:0] io_count;

  lsn_sync_fifo #(
      .WIDTH(4),
      .DEPTH(NID)
  ) u_id_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(issue),
      .wr_ready(io_wr_ready),
      .wr_data (free_id),
      .rd_valid(io_valid),
      .rd_ready(wl_hs),
      .rd_data (wl_id),
      .count   (io_count)
  );

  // ---------------------------------------------------------------- B stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_s1 <= 1'b0;
      berr_ev_q   <= 1'b0;
    end else begin
      b1_valid_s1 <= b_valid;
      berr_ev_q   <= b1_ev;
    end
  end

  always @(posedge clk) begin
    if (b_valid) begin
      b1_id_s1  <= b_id;
      b1_err_s1 <= b_resp[1];
    end
    if (b1_ev) begin
      berr_addr_q <= b1_stray ? 40'd0 : addr_q[b1_id_s1];  // early and error: burst
    end
  end

  // ---------------------------------------------------------------- timeout
  wire       tmo_ev_w;
  wire [3:0] tmo_id;

  lsn_axi_tmo #(
      .N    (NID),
      .IDX_W(4)
  ) u_tmo (
      .clk      (clk),
      .rst_n    (rst_n),
      .tmo_limit(axi_timeout),
      .st_valid (issue),
      .st_id    (free_id),
      .pend     (busy_q),
      .ev       (tmo_ev_w),
      .ev_id    (tmo_id)
  );

  assign iq_pop    = issue;
  assign b_ready   = 1'b1;
  assign bd_valid  = b1_hit;
  assign bd_wb     = wb_q[b1_id_s1];
  assign ids_idle  = ~(|busy_q) & ~aw_valid & aw_in_ready;
  assign berr_ev   = berr_ev_q;
  assign berr_addr = berr_addr_q;
  assign tmo_ev    = tmo_ev_w;
  assign tmo_addr  = addr_q[tmo_id];

  wire unused_ok = b_resp[0];  // OKAY and EXOKAY both count as success
  // a last W always has its entry and an issue always finds room (above);
  // the bound checker of the FIFO asserts both
  wire unused_io = ^{io_valid, io_wr_ready, io_count};

endmodule
