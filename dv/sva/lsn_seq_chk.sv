// ----------------------------------------------------------------------------
// lsn_seq_chk: bound checker of lsn_seq (concurrent SVA).
//
// Pulse widths (flush, layer_start, pass_start, events), layer_start before
// pass_start, no pass_start while a pass runs, a pass that ends only on
// counted pass-done levels or a flush, layer_cfg / pass_cfg stability,
// dsc_req and wb valid/ready stability, job-queue bounds and the sticky drain
// time-out; the VERSION 0x02 fields of a started layer (INT8 and WCOMP only
// with a non-zero KERNEL_BYTES, NP against M/K or 2*M/K, Np' of every pass
// within NP, the pass sizes and offsets a multiple of 16 bytes). Pass
// tracking follows the sequencer page (Pass-done sampling): with pass_start
// in cycle T the four levels count only from T + LSN_BND_DONE_LAT; before
// that they may be the previous pass's.
// Kernel passes (sequencer page, Kernel passes): kp_start pulses only with a
// pass_start or while a pass runs, at most one kernel pass ahead of the
// passes; a kernel pass started ahead writes the half the running pass does
// not read; the command is stable between two kp_start.
// Bound to every lsn_seq instance at the end of this file; connects by name
// to lsn_seq's ports and its job_cnt.
// ----------------------------------------------------------------------------
module lsn_seq_chk #(
    parameter integer LCW = 409,
    parameter integer PCW = 140,
    parameter integer NCP = 1
) (
    input wire           clk,
    input wire           rst_n,
    input wire           job_push,
    input wire           job_full,
    input wire [    2:0] job_count,
    input wire [    2:0] job_cnt,
    input wire           sw_abort,
    input wire           fault_abort,
    input wire           seq_drain_tmo,
    input wire           irq_layer_ev,
    input wire           irq_chain_ev,
    input wire           irq_abort_ev,
    input wire           irq_error_ev,
    input wire           last_ev,
    input wire           dsc_req_valid,
    input wire           dsc_req_ready,
    input wire [   39:0] dsc_req_addr,
    input wire           dsc_valid,
    input wire           dsc_ready,
    input wire           dsc_last,
    input wire [LCW-1:0] layer_cfg,
    input wire [PCW-1:0] pass_cfg,
    input wire           layer_start,
    input wire           pass_start,
    input wire           layer_active,
    input wire           flush,
    input wire           kl_pass_done,
    input wire           idp_pass_done,
    input wire           pre_pass_done,
    input wire           wd_pass_done,
    input wire           wb_valid,
    input wire           wb_ready,
    input wire [   39:0] wb_addr,
    input wire [  127:0] wb_data,
    input wire           desc_err_ev,
    input wire           desc_par_ev,
    input wire           kp_start,
    input wire [NCP-1:0] kp_start_cp,
    input wire [   31:0] kp_koff,
    input wire [   31:0] kp_kbytes,
    input wire [    7:0] kp_np_m1,
    input wire           kp_half,
    input wire           kp_last
);

  `include "lsn_defs.vh"

  // ------------------------------------------------------------ tracking
  // Cycles after pass_start in which the pass-done levels do not count: loaded
  // with LSN_BND_DONE_LAT - 1 in the pass_start cycle T, down from T+1, so the
  // levels count from T + LSN_BND_DONE_LAT.
  localparam integer BLANK = LSN_BND_DONE_LAT - 1;
  reg  [4:0] blank_q;
  reg        layer_seen_q;  // layer_start seen, layer not ended
  reg        pass_run_q;  // pass_start seen, pass not done
  wire       pass_done_all = kl_pass_done && idp_pass_done && pre_pass_done && wd_pass_done;
  wire       pass_done_cnt = pass_run_q && pass_done_all && (blank_q == 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_seen_q <= 1'b0;
      pass_run_q   <= 1'b0;
      blank_q      <= 5'd0;
    end else begin
      if (layer_start) layer_seen_q <= 1'b1;
      else if (flush || !layer_active) layer_seen_q <= 1'b0;
      if (pass_start) pass_run_q <= 1'b1;
      else if (flush || pass_done_cnt) pass_run_q <= 1'b0;
      if (pass_start) blank_q <= BLANK[4:0];
      else if (blank_q != 5'd0) blank_q <= blank_q - 5'd1;
    end
  end

  // kernel passes started ahead of the passes (0 or 1)
  reg kp_ahead_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kp_ahead_q <= 1'b0;
    else if (flush || layer_start) kp_ahead_q <= 1'b0;
    else if (kp_start && !pass_start) kp_ahead_q <= 1'b1;
    else if (pass_start) kp_ahead_q <= 1'b0;
  end

  a_kp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kp_start |=> !kp_start);
  a_kp_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (kp_start_cp == {NCP{kp_start}}));
  a_kp_when :
  assert property (@(posedge clk) disable iff (!rst_n) kp_start |-> pass_start ||
                   (pass_run_q && layer_active));
  a_kp_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) kp_start |-> !kp_ahead_q);
  a_kp_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pass_start && !kp_start) |-> kp_ahead_q);
  a_kp_other_half :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (kp_start && !pass_start) |-> kp_half != pass_cfg[PC_KHALF]);
  a_kp_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !kp_start |-> $stable({kp_koff, kp_kbytes, kp_np_m1, kp_half, kp_last}));

  // ------------------------------------------------------------ pulses
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);
  a_lstart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) layer_start |=> !layer_start);
  a_pstart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |=> !pass_start);
  a_last_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) last_ev |=> !last_ev);
  a_irq_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (irq_layer_ev || irq_chain_ev || irq_abort_ev || irq_error_ev) |-> last_ev);
  a_desc_ev_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (desc_err_ev || desc_par_ev) |=> !(desc_err_ev || desc_par_ev));

  // ------------------------------------------------------------ layer and pass order
  a_pstart_after_lstart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_start |-> layer_seen_q && !layer_start && layer_active);
  a_no_pstart_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !pass_run_q);
  a_lstart_idle :
  assert property (@(posedge clk) disable iff (!rst_n) layer_start |-> !layer_seen_q);
  a_flush_not_active :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !layer_active);
  a_wb_not_active :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !layer_active);
  // a pass leaves PRUN only on counted levels (then pass_run_q is already low)
  // or into FLUSH: layer_active low with the pass still tracked is a flush
  a_pass_end_counted :
  assert property (@(posedge clk) disable iff (!rst_n) pass_run_q && !layer_active |-> flush);

  // ------------------------------------------------------------ configuration stability
  a_layer_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) layer_active && $past(
      layer_active
  ) |-> $stable(
      layer_cfg
  ));
  a_pass_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pass_run_q && $past(
      pass_run_q
  ) |-> $stable(
      pass_cfg
  ));

  // ------------------------------------------------------------ handshakes
  a_dsc_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dsc_req_valid && !dsc_req_ready && !flush
                   |=> dsc_req_valid && $stable(
      dsc_req_addr
  ));
  a_dsc_req_align :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dsc_req_valid |-> (dsc_req_addr[6:0] == 7'd0));
  a_dsc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_valid |-> dsc_ready);
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_valid && !wb_ready && !sw_abort && !fault_abort
                   |=> wb_valid && $stable(
      wb_addr
  ) && $stable(
      wb_data
  ));
  a_wb_addr :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> (wb_addr[6:0] == 7'h70));

  // ------------------------------------------------------------ job queue
  a_jobq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_cnt <= 3'd4);
  a_jobq_full :
  assert property (@(posedge clk) disable iff (!rst_n) job_full == (job_cnt == 3'd4));
  a_jobq_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_count == job_cnt);
  a_jobq_push :
  assert property (@(posedge clk) disable iff (!rst_n) job_push && !job_full |=> job_cnt >= $past(
      job_cnt
  ));

  // ------------------------------------------------------------ VERSION 0x02 fields
  // Validation lets a layer start only with these (descriptor page): a mode
  // bit or KERNEL_BYTES comes only with VERSION 0x02, which needs
  // KERNEL_BYTES != 0; NP-1 < (M >> CLUSTER_LOG2) << INT8.
  wire        lc_int8 = layer_cfg[LC_INT8];
  wire        lc_wcomp = layer_cfg[LC_WCOMP];
  wire [31:0] lc_kbytes = layer_cfg[LC_KBYTES+:LC_KBYTES_W];
  wire [ 7:0] lc_np_m1 = layer_cfg[LC_NP_M1+:LC_NP_M1_W];
  wire [ 1:0] lc_clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire [ 9:0] np_lim = ({2'd0, LSN_M[7:0]} >> lc_clog2) << lc_int8;
  a_lc_mode_kbytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   layer_start && (lc_int8 || lc_wcomp) |-> (lc_kbytes != 32'd0));
  a_lc_np_lim :
  assert property (@(posedge clk) disable iff (!rst_n) layer_start |-> ({2'd0, lc_np_m1} < np_lim));
  a_pc_np :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_start |-> (pass_cfg[PC_NP_M1+:PC_NP_M1_W] <= lc_np_m1));
  a_pc_kbytes16 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_start |-> (pass_cfg[PC_KBYTES+:4] == 4'd0) && (pass_cfg[PC_KOFF+:4] == 4'd0));
  c_int8_layer :
  cover property (@(posedge clk) disable iff (!rst_n) layer_start && lc_int8);
  c_int8_wide_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pass_start && lc_int8 && pass_cfg[PC_NP_M1+PC_NP_M1_W-1]);

  // ------------------------------------------------------------ drain time-out
  a_tmo_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) seq_drain_tmo |=> seq_drain_tmo);

  // ------------------------------------------------------------ coverage
  c_pass_start :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start);
  c_stale_done :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pass_run_q && pass_done_all && (blank_q != 5'd0));
  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush);
  c_jobq_full :
  cover property (@(posedge clk) disable iff (!rst_n) job_full);
  c_dsc_last :
  cover property (@(posedge clk) disable iff (!rst_n) dsc_valid && dsc_last);

endmodule

bind lsn_seq lsn_seq_chk #(
    .LCW(LCW),
    .PCW(PCW),
    .NCP(NCP)
) u_lsn_seq_chk (.*);
