// ----------------------------------------------------------------------------
// lsn_wdma_chk: bound checker of lsn_wdma.
//
// Checks: AW and W valid and payload stable until ready; aw_len <= 15 and no
// burst crosses 4 KB; an AW ID is never reused while outstanding; a B for an
// ID not outstanding (no AW of that ID pending) gives berr_ev with address 0
// two cycles later; a B for an outstanding ID before the last W handshake
// of its burst gives berr_ev with the burst address two cycles later;
// b_ready always high; W beats of each burst (in issue
// order) number aw_len + 1 with w_last exactly on the last; a data burst is
// issued only when all its beats are in the write buffer; wd and wb valid and
// payload stable until ready (the PRE and seq side); wd_idle only with
// nothing outstanding; nothing issued in a flush cycle.
// ----------------------------------------------------------------------------
module lsn_wdma_chk #(
    parameter int DW     = 128,
    parameter int IDW    = 4,
    parameter int BUF_AW = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            flush,
    input logic            wd_valid,
    input logic            wd_ready,
    input logic [   127:0] wd_words,
    input logic [     3:0] wd_count,
    input logic            wd_last,
    input logic            wb_valid,
    input logic            wb_ready,
    input logic [    39:0] wb_addr,
    input logic [   127:0] wb_data,
    input logic            aw_valid,
    input logic            aw_ready,
    input logic [ IDW-1:0] aw_id,
    input logic [    39:0] aw_addr,
    input logic [     7:0] aw_len,
    input logic            w_valid,
    input logic            w_ready,
    input logic [  DW-1:0] w_data,
    input logic [DW/8-1:0] w_strb,
    input logic            w_last,
    input logic            b_valid,
    input logic            b_ready,
    input logic [ IDW-1:0] b_id,
    input logic            berr_ev,
    input logic [    39:0] berr_addr,
    input logic            wd_idle,
    // internal: burst-queue pop (issue) and buffer pointers
    input logic            bq_pop,
    input logic [     3:0] bq_head_len,
    input logic            bq_head_wb,
    input logic [BUF_AW:0] wptr_q,
    input logic [BUF_AW:0] iptr_q
);

  localparam int BEAT_LSB = $clog2(DW / 8);
  localparam int NID = 1 << IDW;
  localparam int WIN_BEATS = 4096 / (DW / 8);

  logic [NID-1:0] outst_q;  // AW accepted, B not yet
  int wlen_q[$];  // lengths of issued bursts, in issue order
  int wbeat_q;  // beats of the head burst sent
  wire aw_hs = aw_valid && aw_ready;
  wire w_hs = w_valid && w_ready;
  wire b_hs = b_valid && b_ready;
  logic stray_s1;  // B for an ID not outstanding, no AW of that ID pending
  logic [IDW-1:0] stray_id_s1;
  // last-W tracking per ID: bursts are numbered in issue order, which is
  // both the AW and the W order
  int aw_ids[$];  // ID of burst k at index k - aw_base
  int aw_base;  // bursts whose last W has passed and that are matched
  int naw;  // AW handshakes so far
  int nwl;  // last-W handshakes so far
  logic [NID-1:0] wl_done_q;  // the outstanding burst of the ID had its last W
  logic [39:0] aw_addr_q[NID];
  logic early_s1;  // B for an outstanding ID before its last W
  wire wl_hs = w_hs && w_last;
  // the B's burst had its last W, in an earlier cycle or in this one
  wire b_wl_done = wl_done_q[b_id]
                   || (wl_hs && nwl < naw && aw_ids[nwl-aw_base] == int'(b_id));
  logic [39:0] early_addr_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_s1 <= 1'b0;
    end else begin
      stray_s1 <= b_hs && !outst_q[b_id] && !(aw_valid && aw_id == b_id);
    end
  end

  always_ff @(posedge clk) begin
    stray_id_s1 <= b_id;
    early_addr_s1 <= aw_addr_q[b_id];
    if (aw_hs) aw_addr_q[aw_id] <= aw_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ids.delete();
      aw_base <= 0;
      naw <= 0;
      nwl <= 0;
      wl_done_q <= '0;
      early_s1 <= 1'b0;
    end else begin
      // a last W in the B's own cycle counts as before it (write DMA page)
      early_s1 <= b_hs && outst_q[b_id] && !b_wl_done;
      if (aw_hs) begin
        aw_ids.push_back(int'(aw_id));
        naw <= naw + 1;
        // its W already ran ahead of the AW, or ends in this cycle
        wl_done_q[aw_id] <= (nwl > naw) || (w_hs && w_last && nwl == naw);
      end
      if (w_hs && w_last) begin
        nwl <= nwl + 1;
        if (nwl < naw) wl_done_q[aw_ids[nwl-aw_base]] <= 1'b1;
      end
      // drop entries whose W is done
      if (aw_ids.size() > 0 && aw_base < nwl && aw_base < naw) begin
        void'(aw_ids.pop_front());
        aw_base <= aw_base + 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outst_q <= '0;
    end else begin
      // an early B is dropped: the burst stays outstanding
      if (b_hs && b_wl_done) outst_q[b_id] <= 1'b0;
      if (aw_hs) outst_q[aw_id] <= 1'b1;
    end
  end

  // W beats per burst: issue order is the order of W
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlen_q.delete();
      wbeat_q <= 0;
    end else begin
      if (w_hs) begin
        if (wlen_q.size() == 0) begin
          a_w_issued :
          assert (0)
          else $error("lsn_wdma_chk: W beat without an issued burst");
        end else begin
          a_w_last :
          assert (w_last == (wbeat_q == wlen_q[0]))
          else $error("lsn_wdma_chk: w_last on beat %0d of a burst of len %0d", wbeat_q, wlen_q[0]);
          if (wbeat_q == wlen_q[0]) begin
            void'(wlen_q.pop_front());
            wbeat_q <= 0;
          end else begin
            wbeat_q <= wbeat_q + 1;
          end
        end
      end
      if (bq_pop) wlen_q.push_back(int'(bq_head_len));
    end
  end

  // ---------------------------------------------------------------- AW, W, B
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_valid && !aw_ready) |=> aw_valid && $stable(
      {aw_id, aw_addr, aw_len}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (w_valid && !w_ready) |=> w_valid && $stable(
      {w_data, w_strb, w_last}
  ));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_len <= 8'd15);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> (int'(aw_addr[11:BEAT_LSB]) + int'(aw_len)) < WIN_BEATS);

  a_aw_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |-> !outst_q[aw_id]);

  // a B outside the protocol is reported (the ID of an AW still waiting in
  // the AW buffer is already busy, so that case is excluded)
  a_b_stray_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stray_s1 && !(aw_valid && aw_id == stray_id_s1)) |=> berr_ev && berr_addr == 40'd0);

  a_b_early_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_s1 |=> berr_ev && berr_addr == $past(
      early_addr_s1
  ));

  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) b_ready);

  // a data burst is issued only with all its beats written into the buffer
  a_aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bq_pop && !bq_head_wb) |->
      ((wptr_q - iptr_q) & {(BUF_AW + 1) {1'b1}}) > (BUF_AW + 1)'(bq_head_len));

  a_no_issue_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !bq_pop);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_idle |-> (outst_q == '0 && !aw_valid && !w_valid));

  // ---------------------------------------------------------------- PRE and seq side
  a_wd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wd_valid && !wd_ready) |=> wd_valid && $stable(
      {wd_words, wd_count, wd_last}
  ));

  a_wd_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_valid |-> (wd_count >= 4'd1 && wd_count <= 4'd8));

  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wb_valid && !wb_ready) |=> wb_valid && $stable(
      {wb_addr, wb_data}
  ));

  a_wb_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_addr[3:0] == 4'd0);

endmodule

bind lsn_wdma lsn_wdma_chk #(
    .DW    (DW),
    .IDW   (IDW),
    .BUF_AW(BUF_AW)
) u_lsn_wdma_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .wd_valid   (wd_valid),
    .wd_ready   (wd_ready),
    .wd_words   (wd_words),
    .wd_count   (wd_count),
    .wd_last    (wd_last),
    .wb_valid   (wb_valid),
    .wb_ready   (wb_ready),
    .wb_addr    (wb_addr),
    .wb_data    (wb_data),
    .aw_valid   (aw_valid),
    .aw_ready   (aw_ready),
    .aw_id      (aw_id),
    .aw_addr    (aw_addr),
    .aw_len     (aw_len),
    .w_valid    (w_valid),
    .w_ready    (w_ready),
    .w_data     (w_data),
    .w_strb     (w_strb),
    .w_last     (w_last),
    .b_valid    (b_valid),
    .b_ready    (b_ready),
    .b_id       (b_id),
    .berr_ev    (berr_ev),
    .berr_addr  (berr_addr),
    .wd_idle    (wd_idle),
    .bq_pop     (bq_pop),
    .bq_head_len(bq_head_len),
    .bq_head_wb (bq_head_wb),
    .wptr_q     (wptr_q),
    .iptr_q     (iptr_q)
);
