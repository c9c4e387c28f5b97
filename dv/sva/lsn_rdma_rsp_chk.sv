// ----------------------------------------------------------------------------
// lsn_rdma_rsp_chk: bound checker of lsn_rdma_rsp (response side of the read
// DMA; partitions page, Read DMA: request side, response side and staging
// side).
//
// Checks: r_ready is always high; an allocation names a slot that is free in
// the slot table and not outstanding (allocated, last R not yet) and never
// comes with the clear of its client; an R beat for an ID not outstanding
// gives rerr_ev with address 0 two cycles later, an r_last not on beat len
// gives rerr_ev with the burst address; descriptor and kernel valid and
// payload stable until ready (the descriptor unless cleared), the kernel
// generation changes only with a new beat; kd_stop and kp_start never
// together; at most one injection done per cycle.
// ----------------------------------------------------------------------------
module lsn_rdma_rsp_chk #(
    parameter int DW  = 128,
    parameter int IDW = 4,
    parameter int BL  = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           flush,
    input logic           al_valid,
    input logic [    3:0] al_id,
    input logic [    3:0] al_cli,
    input logic [    3:0] al_len,
    input logic [  39:BL] al_addr,
    input logic [    9:0] clr_cli,
    input logic [   15:0] free_mask,
    input logic           r_valid,
    input logic           r_ready,
    input logic [IDW-1:0] r_id,
    input logic           r_last,
    input logic           rerr_ev,
    input logic [   39:0] rerr_addr,
    input logic           dsc_valid,
    input logic           dsc_ready,
    input logic [ DW-1:0] dsc_data,
    input logic           dsc_last,
    input logic           dsc_err,
    input logic           kd_valid,
    input logic           kd_ready,
    input logic [ DW-1:0] kd_data,
    input logic           kd_last,
    input logic           kd_gen,
    input logic           kd_stop,
    input logic           kp_start,
    input logic           rob_inj_done,
    input logic           hbr_take
);

  localparam int NID = 1 << IDW;

  logic [NID-1:0] outst_q;  // ID outstanding (allocated, last R not yet)
  logic [    3:0] len_q                                                  [NID];
  logic [    4:0] beat_q                                                 [NID];
  logic [   39:0] addr_q                                                 [NID];
  logic           stray_s1;  // R beat for an ID not outstanding
  logic           lerr_s1;  // r_last mismatch on an outstanding ID
  logic           lerr_s2;
  logic [   39:0] lerr_addr_s1;
  logic [   39:0] lerr_addr_s2;

  wire            r_hs = r_valid && r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outst_q <= '0;
      for (int i = 0; i < NID; i++) begin
        beat_q[i] <= '0;
        len_q[i]  <= '0;
      end
    end else begin
      if (r_hs && outst_q[r_id]) begin
        if (beat_q[r_id] == {1'b0, len_q[r_id]}) begin
          outst_q[r_id] <= 1'b0;
          beat_q[r_id]  <= '0;
        end else begin
          beat_q[r_id] <= beat_q[r_id] + 5'd1;
        end
      end
      if (al_valid) begin
        outst_q[al_id] <= 1'b1;
        len_q[al_id]   <= al_len;
        beat_q[al_id]  <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_s1 <= 1'b0;
      lerr_s1  <= 1'b0;
      lerr_s2  <= 1'b0;
    end else begin
      stray_s1 <= r_hs && !outst_q[r_id];
      lerr_s1  <= r_hs && outst_q[r_id] && (r_last != (beat_q[r_id] == {1'b0, len_q[r_id]}));
      lerr_s2  <= lerr_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (al_valid) addr_q[al_id] <= {al_addr, {BL{1'b0}}};
    lerr_addr_s1 <= addr_q[r_id];
    lerr_addr_s2 <= lerr_addr_s1;
  end

  // ---------------------------------------------------------------- allocation
  // the free mask holds the previous allocation when the next one arrives
  // (no cycle to spare: partitions page, hazards of the read DMA cut)
  a_al_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_valid |-> free_mask[al_id] && !outst_q[al_id]);

  // the cancel is taken before the allocation register
  a_al_no_clr :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> !clr_cli[al_cli]);

  // ---------------------------------------------------------------- R
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) r_ready);

  a_r_stray_reported :
  assert property (@(posedge clk) disable iff (!rst_n) stray_s1 |=> rerr_ev && rerr_addr == 40'd0);

  a_r_last_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      lerr_s2 |-> rerr_ev && rerr_addr == lerr_addr_s2);

  // ---------------------------------------------------------------- clients
  // a descriptor beat stays offered unless the client is cleared in the next
  // cycle (clr_cli is the request side's registered clear)
  a_dsc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dsc_valid && !dsc_ready) |=> clr_cli[0] || (dsc_valid && $stable(
      {dsc_data, dsc_last, dsc_err}
  )));

  // the kernel beat is held in an output register: never withdrawn
  a_kd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kd_valid && !kd_ready) |=> kd_valid && $stable(
      {kd_data, kd_last, kd_gen}
  ));

  // the generation changes only with a new beat (the previous one taken)
  a_kd_gen_flip :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (kd_gen != $past(
      kd_gen
  )) && !$past(
      flush
  ) |-> $past(
      !kd_valid || kd_ready
  ));

  a_kd_stop_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(kd_stop && kp_start));

  // ---------------------------------------------------------------- injection
  // one request cycle corrupts one word: never the ROB and the HBR together
  a_inj_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(rob_inj_done && hbr_take));

endmodule

bind lsn_rdma_rsp lsn_rdma_rsp_chk #(
    .DW (DW),
    .IDW(IDW),
    .BL (BL)
) u_lsn_rdma_rsp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .al_valid    (al_valid),
    .al_id       (al_id),
    .al_cli      (al_cli),
    .al_len      (al_len),
    .al_addr     (al_addr),
    .clr_cli     (clr_cli),
    .free_mask   (free_mask),
    .r_valid     (r_valid),
    .r_ready     (r_ready),
    .r_id        (r_id),
    .r_last      (r_last),
    .rerr_ev     (rerr_ev),
    .rerr_addr   (rerr_addr),
    .dsc_valid   (dsc_valid),
    .dsc_ready   (dsc_ready),
    .dsc_data    (dsc_data),
    .dsc_last    (dsc_last),
    .dsc_err     (dsc_err),
    .kd_valid    (kd_valid),
    .kd_ready    (kd_ready),
    .kd_data     (kd_data),
    .kd_last     (kd_last),
    .kd_gen      (kd_gen),
    .kd_stop     (kd_stop),
    .kp_start    (kp_start),
    .rob_inj_done(rob_inj_done),
    .hbr_take    (hbr_take)
);
