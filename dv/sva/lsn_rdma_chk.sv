// ----------------------------------------------------------------------------
// lsn_rdma_chk: bound checker of lsn_rdma.
//
// Checks: AR valid and payload stable until ar_ready; ar_len <= 15 and no
// burst crosses 4 KB; an AR ID is never reused while outstanding; an R beat
// for an ID not outstanding (no AR of that ID pending) gives rerr_ev with
// address 0 two cycles later, an r_last not on beat ar_len gives rerr_ev with
// the burst address; r_ready is always high; no allocation in a flush cycle; descriptor, kernel
// and input client valid and payload stable until ready (unless the client
// is cleared); in_avail agrees with in_valid and holds until the group's beat
// is taken or the group is cleared; rd_idle only with nothing outstanding; at
// most 16 slots used.
// ----------------------------------------------------------------------------
module lsn_rdma_chk #(
    parameter int DW   = 128,
    parameter int IDW  = 4,
    parameter int NCLI = 10
) (
    input logic            clk,
    input logic            rst_n,
    input logic            flush,
    input logic            ar_valid,
    input logic            ar_ready,
    input logic [ IDW-1:0] ar_id,
    input logic [    39:0] ar_addr,
    input logic [     7:0] ar_len,
    input logic            r_valid,
    input logic            r_ready,
    input logic [ IDW-1:0] r_id,
    input logic            r_last,
    input logic            rerr_ev,
    input logic [    39:0] rerr_addr,
    input logic            dsc_valid,
    input logic            dsc_ready,
    input logic [  DW-1:0] dsc_data,
    input logic            dsc_last,
    input logic            dsc_err,
    input logic            kd_valid,
    input logic            kd_ready,
    input logic [  DW-1:0] kd_data,
    input logic            kd_last,
    input logic            kd_gen,
    input logic            kd_stop,
    input logic            kp_start,
    input logic [     2:0] in_sel,
    input logic [     7:0] in_avail,
    input logic            in_valid,
    input logic            in_ready,
    input logic [  DW-1:0] in_data,
    input logic            in_end,
    input logic            rd_idle,
    input logic            al_valid,
    input logic [NCLI-1:0] clr_d,
    input logic [     4:0] used_q
);

  localparam int BEAT_LSB = $clog2(DW / 8);
  localparam int NID = 1 << IDW;
  localparam int WIN_BEATS = 4096 / (DW / 8);  // beats in 4 KB

  logic [NID-1:0] outst_q;  // ID outstanding (AR accepted, last R not yet)
  logic [    7:0] len_q                                                        [NID];
  logic [    7:0] beat_q                                                       [NID];
  logic [   39:0] addr_q                                                       [NID];
  logic           stray_s1;  // R beat for an ID not outstanding, no AR pending
  logic [IDW-1:0] stray_id_s1;
  logic           lerr_s1;  // r_last mismatch on an outstanding ID
  logic           lerr_s2;
  logic [   39:0] lerr_addr_s1;
  logic [   39:0] lerr_addr_s2;

  wire            ar_hs = ar_valid && ar_ready;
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
        if (beat_q[r_id] == len_q[r_id]) begin
          outst_q[r_id] <= 1'b0;
          beat_q[r_id]  <= '0;
        end else begin
          beat_q[r_id] <= beat_q[r_id] + 8'd1;
        end
      end
      if (ar_hs) begin
        outst_q[ar_id] <= 1'b1;
        len_q[ar_id]   <= ar_len;
        beat_q[ar_id]  <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_s1 <= 1'b0;
      lerr_s1  <= 1'b0;
      lerr_s2  <= 1'b0;
    end else begin
      stray_s1 <= r_hs && !outst_q[r_id] && !(ar_valid && ar_id == r_id);
      lerr_s1  <= r_hs && outst_q[r_id] && (r_last != (beat_q[r_id] == len_q[r_id]));
      lerr_s2  <= lerr_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_hs) addr_q[ar_id] <= ar_addr;
    stray_id_s1  <= r_id;
    lerr_addr_s1 <= addr_q[r_id];
    lerr_addr_s2 <= lerr_addr_s1;
  end

  // ---------------------------------------------------------------- AR
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_valid && !ar_ready) |=> ar_valid && $stable(
      {ar_id, ar_addr, ar_len}
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_len <= 8'd15);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (int'(ar_addr[11:BEAT_LSB]) + int'(ar_len)) < WIN_BEATS);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[BEAT_LSB-1:0] == '0);

  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> !outst_q[ar_id]);

  // ---------------------------------------------------------------- R
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) r_ready);

  // responses outside the protocol are reported (the slot of an AR still
  // waiting in the AR buffer is already open, so that case is excluded)
  a_r_stray_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stray_s1 && !(ar_valid && ar_id == stray_id_s1)) |=> rerr_ev && rerr_addr == 40'd0);

  a_r_last_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      lerr_s2 |-> rerr_ev && rerr_addr == lerr_addr_s2);

  // ---------------------------------------------------------------- slots and flush
  a_no_alloc_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !al_valid);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= 5'd16);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_idle |-> (outst_q == '0 && !ar_valid));

  // ---------------------------------------------------------------- clients
  a_dsc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dsc_valid && !dsc_ready && !clr_d[0]) |=>
      dsc_valid && $stable(
      {dsc_data, dsc_last, dsc_err}
  ));

  a_kd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kd_valid && !kd_ready && !clr_d[1]) |=> kd_valid && $stable(
      {kd_data, kd_last, kd_gen}
  ));

  // the kernel region generation flips only in a cycle that shows no beat
  // (the clear of a start), and a stop never meets a start
  a_kd_gen_flip :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (kd_gen != $past(kd_gen)) && !$past(flush) |-> $past(!kd_valid));

  a_kd_stop_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(kd_stop && kp_start));

  // the input head is that of group in_sel: stable while in_sel stays
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_ready && !clr_d[2+in_sel]) |=>
      (in_sel != $past(
      in_sel
  )) || (in_valid && $stable(
      {in_data, in_end}
  )));

  // in_avail[g] is the in_valid that in_sel = g shows; a group's head beat
  // stays available until it is taken or the group is cleared
  a_in_avail_sel :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid == in_avail[in_sel]);

  for (genvar g = 0; g < 8; g++) begin : g_avail
    a_in_avail_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_avail[g] && !(in_ready && in_sel == g) && !clr_d[2+g]) |=> in_avail[g]);
  end

endmodule

bind lsn_rdma lsn_rdma_chk #(
    .DW  (DW),
    .IDW (IDW),
    .NCLI(NCLI)
) u_lsn_rdma_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .ar_valid (ar_valid),
    .ar_ready (ar_ready),
    .ar_id    (ar_id),
    .ar_addr  (ar_addr),
    .ar_len   (ar_len),
    .r_valid  (r_valid),
    .r_ready  (r_ready),
    .r_id     (r_id),
    .r_last   (r_last),
    .rerr_ev  (rerr_ev),
    .rerr_addr(rerr_addr),
    .dsc_valid(dsc_valid),
    .dsc_ready(dsc_ready),
    .dsc_data (dsc_data),
    .dsc_last (dsc_last),
    .dsc_err  (dsc_err),
    .kd_valid (kd_valid),
    .kd_ready (kd_ready),
    .kd_data  (kd_data),
    .kd_last  (kd_last),
    .kd_gen   (kd_gen),
    .kd_stop  (kd_stop),
    .kp_start (kp_start),
    .in_sel   (in_sel),
    .in_avail (in_avail),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .in_end   (in_end),
    .rd_idle  (rd_idle),
    .al_valid (al_valid),
    .clr_d    (clr_d),
    .used_q   (used_q)
);
