// ----------------------------------------------------------------------------
// lsn_seq: descriptor queue and layer sequencer.
//
// Job queue of four chain heads; chain FSM that loads each prefetched
// descriptor (lsn_seq_dfetch), validates it (lsn_seq_valid), broadcasts
// layer_cfg / pass_cfg with layer_start / pass_start, runs the pass loop
// (lsn_seq_pass), applies the layer fence, writes the status back through
// wdma and raises the interrupt events. Errors, sw_abort and fault_abort end
// the chain through flush and a bounded drain.
// Handshakes: dsc_req and wb valid/ready (valid held until ready); pass-done
// inputs are levels sampled from LSN_BND_DONE_LAT cycles after pass_start;
// pulses one cycle. layer_start, pass_start, flush, wb_valid, layer_active
// and the status levels are flops loaded with the decode of the next state;
// layer_cfg / pass_cfg bits are flop outputs; last_ev, irq_*_ev, desc_*_ev
// and last_* are registers (last_* hold the new values with last_ev).
// Latency: load to layer_start NE + 28 + NGRP cycles (NE slot entries: 5 at
// 128-bit AXI, 10 at 64-bit); pass setup 9 cycles.
// ----------------------------------------------------------------------------
module lsn_seq #(
    parameter integer AXI_DW = `LSN_AXI_DW,
    parameter integer C = `LSN_NUM_SLICES,
    parameter integer M = `LSN_NUM_SLICES * `LSN_MACS_PER_SLICE,
    parameter integer KB_WORDS = `LSN_KB_WORDS,
    parameter integer LCW = 409,  // LC_W
    parameter integer PCW = 140,  // PC_W
    parameter integer NCP = 1,  // control copies
    parameter integer PREFETCH = 1  // next-pass kernel prefetch
) (
    input  wire              clk,
    input  wire              rst_n,
    // register block
    input  wire              job_push,          // doorbell: push job_head
    // verilator lint_off UNUSEDSIGNAL
    input  wire [      39:0] job_head,          // chain head; bits 6:0 ignored
    // verilator lint_on UNUSEDSIGNAL
    output wire              job_full,          // 4 chain heads queued
    output wire [       2:0] job_count,
    input  wire              sw_abort,          // pulse
    input  wire              qch_hold,          // do not start a new chain
    input  wire [      31:0] drain_limit,       // cycles allowed for the drain
    output wire              seq_busy,          // a chain is running or queued
    output reg               seq_chain_active,  // a taken chain has not ended and drained
    output reg               seq_drain_tmo,     // a response never came
    output reg               irq_layer_ev,      // layer ended with IRQ_ON_DONE
    output reg               irq_chain_ev,      // chain ended (LAST or error)
    output reg               irq_abort_ev,      // abort or fault drain finished
    output reg               irq_error_ev,      // status other than OK
    output reg               last_ev,           // last_* updated
    output reg  [      31:0] last_status,       // code 7:0, tag 31:16
    output reg  [      39:0] last_desc,
    output reg  [      31:0] last_out_bytes,
    output reg  [      31:0] last_out_crc,
    output reg  [      31:0] last_kernel_crc,
    // descriptor fetch client of rdma
    output wire              dsc_req_valid,
    input  wire              dsc_req_ready,
    output wire [      39:0] dsc_req_addr,      // 128-byte aligned
    input  wire              dsc_valid,
    output wire              dsc_ready,
    input  wire [AXI_DW-1:0] dsc_data,
    input  wire              dsc_last,
    input  wire              dsc_err,           // SLVERR/DECERR on the fetch
    // broadcast to the datapath
    output wire [   LCW-1:0] layer_cfg,
    output wire [   PCW-1:0] pass_cfg,
    output reg               layer_start,       // pulse
    output reg               pass_start,        // pulse
    output reg               layer_active,
    output reg               flush,             // pulse
    // copies of the three pulses, each its own flop, one per load group
    output reg  [   NCP-1:0] layer_start_cp,
    output reg  [   NCP-1:0] pass_start_cp,
    output reg  [   NCP-1:0] flush_cp,
    // kernel-pass command (read DMA kernel client, kernel loader)
    output reg               kp_start,          // pulse: a kernel pass starts
    output reg  [   NCP-1:0] kp_start_cp,       // its copies, as the others
    output wire [      31:0] kp_koff,
    output wire [      31:0] kp_kbytes,
    output wire [       7:0] kp_np_m1,
    output wire              kp_half,
    output wire              kp_last,
    input  wire [      31:0] kl_kend,           // loader: blob offset after its last part
    // pass completion (levels, cleared by pass_start)
    input  wire              kl_pass_done,
    input  wire              idp_pass_done,
    input  wire              pre_pass_done,
    input  wire              wd_pass_done,
    input  wire              trk_resident,
    input  wire              units_idle,
    // status write-back through wdma
    output reg               wb_valid,
    input  wire              wb_ready,
    output wire [      39:0] wb_addr,           // descriptor + 0x70
    output wire [     127:0] wb_data,           // {KCRC, OCRC, OUT_BYTES, STATUS}
    input  wire              wb_done,           // B received for the write-back
    input  wire              wd_idle,           // no write outstanding (fence)
    input  wire [      31:0] wd_out_bytes,
    input  wire [      31:0] wd_out_crc,
    input  wire [      31:0] kl_kernel_crc,
    // errors
    input  wire              fault_abort,       // uncorrectable fault (pulse)
    input  wire              layer_err_ev,      // format, overflow or bound
    input  wire [       7:0] layer_err_code,    // LSN_ST_*
    output reg               desc_err_ev,       // validation failed
    output reg  [      39:0] desc_err_addr,
    output reg               desc_par_ev,       // descriptor parity mismatch
    output reg  [      39:0] desc_par_addr,
    input  wire              inj_par,
    output wire              inj_par_done,
    // test: descriptor slot RAM
    input  wire              scan_en,
    input  wire              mbist_en,
    input  wire [       7:0] mbist_id,
    input  wire [      15:0] mbist_addr,
    input  wire              mbist_we,
    input  wire [     143:0] mbist_wdata,
    output wire [     143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_seq: LCW/PCW differ from LC_W/PC_W");
    end
    if (NCP < 1 || NCP > 16) begin : g_bad_ncp
      $error("lsn_seq: NCP must be 1..16");
    end
    if (PC_KHALF != PC_W - 1) begin : g_bad_khalf
      $error("lsn_seq: PC_KHALF must be the top bit of the pass bus");
    end
    if (LSN_BND_DONE_LAT < 1 || LSN_BND_DONE_LAT > 16) begin : g_bad_done_lat
      $error("lsn_seq: LSN_BND_DONE_LAT must be 1..16 (4-bit blank counter)");
    end
    if ((LSN_DO_CTRL / 4) / (AXI_DW / 32) > 1) begin : g_bad_ctrl_ent
      $error("lsn_seq: CTRL must be in slot entry 0 or 1 (tag of an abort in the copy)");
    end
  endgenerate

  // ------------------------------------------------------------ chain states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_WAITD = 4'd1;
  localparam [3:0] S_CHECK = 4'd2;
  localparam [3:0] S_LSTART = 4'd3;
  localparam [3:0] S_PSET = 4'd4;
  localparam [3:0] S_FENCE = 4'd5;
  localparam [3:0] S_PSTART = 4'd6;
  localparam [3:0] S_PRUN = 4'd7;
  localparam [3:0] S_LEND = 4'd8;
  localparam [3:0] S_WB = 4'd9;
  localparam [3:0] S_WBW = 4'd10;
  localparam [3:0] S_DONE = 4'd11;
  localparam [3:0] S_FLUSH = 4'd12;
  localparam [3:0] S_DRAIN = 4'd13;
  localparam [3:0] S_TMO = 4'd14;

  // shortest drain: a fault_abort of the same event arrives within it
  localparam integer LSN_SEQ_DRAIN_MIN = 32;
  localparam integer JOB_DEPTH = 4;

  // pass-done levels are stale until LSN_BND_DONE_LAT cycles after pass_start
  localparam integer DONE_BLANK = LSN_BND_DONE_LAT - 1;

  reg [3:0] st_q;
  reg [3:0] st_d;
  reg end_abort_q;  // the chain ends by abort or fault: no write-back
  reg [3:0] blank_q;  // PRUN cycles left before the pass-done levels count

  // Decodes of the state register for use inside seq only; the ports take
  // their own flops (below), loaded with the same decode of st_d.
  wire st_lstart = (st_q == S_LSTART);
  wire st_flush = (st_q == S_FLUSH);
  wire st_active = (st_q == S_LSTART) || (st_q == S_PSET) || (st_q == S_FENCE)
                   || (st_q == S_PSTART) || (st_q == S_PRUN);

  // Abort requests act in every chain state up to DONE; absorbed in FLUSH
  // and in an abort drain, ignored in IDLE and TMO.
  wire        abort_in = (sw_abort || fault_abort) && (st_q != S_IDLE) && (st_q != S_TMO)
                         && (st_q != S_FLUSH) && (st_q != S_DRAIN);
  wire        abort_cvt = (sw_abort || fault_abort) && !end_abort_q
                          && ((st_q == S_FLUSH) || (st_q == S_DRAIN));

  // ------------------------------------------------------------ job queue
  wire job_valid;
  wire job_wr_ready;
  wire [39:7] job_rd_head;
  wire [2:0] job_cnt;
  wire job_pop = (st_q == S_IDLE) && job_valid && !qch_hold;

  lsn_sync_fifo #(
      .WIDTH(33),
      .DEPTH(JOB_DEPTH)
  ) u_jobq (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(job_push && job_wr_ready),  // a push while full is dropped
      .wr_ready(job_wr_ready),
      .wr_data (job_head[39:7]),
      .rd_valid(job_valid),
      .rd_ready(job_pop),
      .rd_data (job_rd_head),
      .count   (job_cnt)
  );
  assign job_full  = !job_wr_ready;
  assign job_count = job_cnt;

  // ------------------------------------------------------------ fetch and slots
  localparam integer WPB = AXI_DW / 32;
  wire              df_hvalid;
  wire [       1:0] df_hslot;
  wire              df_ld_valid;
  wire [       3:0] df_ld_idx;
  wire              df_ld_last;
  wire [WPB*33-1:0] df_ld_entry;
  wire              df_load = (st_q == S_WAITD) && df_hvalid && !abort_in;

  lsn_seq_dfetch #(
      .AXI_DW(AXI_DW)
  ) u_dfetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (job_pop),
      .start_addr   (job_rd_head),
      .clear        (st_flush),
      .h_valid      (df_hvalid),
      .h_slot       (df_hslot),
      .h_load       (df_load),
      .ld_valid     (df_ld_valid),
      .ld_idx       (df_ld_idx),
      .ld_last      (df_ld_last),
      .ld_entry     (df_ld_entry),
      .dsc_req_valid(dsc_req_valid),
      .dsc_req_ready(dsc_req_ready),
      .dsc_req_addr (dsc_req_addr),
      .dsc_valid    (dsc_valid),
      .dsc_ready    (dsc_ready),
      .dsc_data     (dsc_data),
      .dsc_last     (dsc_last),
      .dsc_err      (dsc_err),
      .inj_par      (inj_par),
      .inj_par_done (inj_par_done),
      .scan_en      (scan_en),
      .mbist_en     (mbist_en),
      .mbist_id     (mbist_id),
      .mbist_addr   (mbist_addr),
      .mbist_we     (mbist_we),
      .mbist_wdata  (mbist_wdata),
      .mbist_rdata  (mbist_rdata)
  );

  // ------------------------------------------------------------ validation
  wire        vd_done;
  wire        vd_par_fail;
  wire        vd_desc_fail;
  wire [ 5:0] vd_rule;  // first failing rule (debug, visible in waves)
  wire [ 6:0] vd_par_addr;
  wire        vd_last;
  wire        vd_irq;
  wire        vd_no_fence;
  wire [15:0] vd_tag;
  wire [39:7] vd_next;

  lsn_seq_valid #(
      .C       (C),
      .M       (M),
      .KB_WORDS(KB_WORDS),
      .WPB     (WPB),
      .LCW     (LCW)
  ) u_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (df_load),
      .ld_slot   (df_hslot),
      .ld_valid  (df_ld_valid),
      .ld_idx    (df_ld_idx),
      .ld_last   (df_ld_last),
      .ld_entry  (df_ld_entry),
      .done      (vd_done),
      .par_fail  (vd_par_fail),
      .desc_fail (vd_desc_fail),
      .rule      (vd_rule),
      .par_addr  (vd_par_addr),
      .d_last    (vd_last),
      .d_irq     (vd_irq),
      .d_no_fence(vd_no_fence),
      .d_tag     (vd_tag),
      .d_next    (vd_next),
      .layer_cfg (layer_cfg)
  );

  // ------------------------------------------------------------ pass loop
  // The levels count only once blank_q has run out: before that they may
  // still show the previous pass through the partition boundary flops.
  wire pass_done_all = kl_pass_done && idp_pass_done && pre_pass_done && wd_pass_done
                       && (blank_q == 4'd0);
  wire ps_ready;
  wire [PCW-1:0] pass_cfg_u;  // u_pass's fields; PC_KHALF comes from u_kpass
  wire pc_first = pass_cfg[PC_FIRST];
  wire pc_last = pass_cfg[PC_LAST];
  wire ps_advance = (st_q == S_PRUN) && pass_done_all && !pc_last && !abort_in && !layer_err_ev;

  lsn_seq_pass #(
      .LCW(LCW),
      .PCW(PCW)
  ) u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (st_lstart),
      .advance     (ps_advance),
      .ready       (ps_ready),
      .layer_cfg   (layer_cfg),
      .trk_resident(trk_resident),
      .pass_cfg    (pass_cfg_u)
  );

  // ------------------------------------------------------------ kernel passes
  wire kp_rdy;
  wire kp_go;
  wire khalf;
  wire kl_done_q = kl_pass_done && (blank_q == 4'd0);

  lsn_seq_kpass #(
      .KB_WORDS(KB_WORDS),
      .LCW     (LCW),
      .PCW     (PCW),
      .PREFETCH(PREFETCH)
  ) u_kpass (
      .clk      (clk),
      .rst_n    (rst_n),
      .init     (st_lstart),
      .clear    (st_flush),
      .in_setup ((st_q == S_PSET) || (st_q == S_FENCE)),
      .pstart_d (st_d == S_PSTART),
      .in_prun  (st_q == S_PRUN),
      .prun_stay((st_q == S_PRUN) && (st_d == S_PRUN)),
      .pass_adv (ps_advance),
      .pc_last  (pc_last),
      .kl_done  (kl_done_q),
      .kl_kend  (kl_kend),
      .layer_cfg(layer_cfg),
      .kp_rdy   (kp_rdy),
      .kp_go    (kp_go),
      .kp_koff  (kp_koff),
      .kp_kbytes(kp_kbytes),
      .kp_np_m1 (kp_np_m1),
      .kp_half  (kp_half),
      .kp_last  (kp_last),
      .khalf    (khalf)
  );

  // PC_KHALF is the bus's top bit (checked at elaboration)
  assign pass_cfg = {khalf, pass_cfg_u[PC_KHALF-1:0]};
  wire        unused_khalf = pass_cfg_u[PC_KHALF];

  // ------------------------------------------------------------ end-of-layer state
  reg         do_wb_q;  // the end goes through WB
  reg         tmo_q;  // the drain timed out
  reg         started_q;  // layer_start issued for the current descriptor
  reg         loaded_q;  // a descriptor of the chain is loaded (tag valid)
  reg  [ 7:0] status_q;
  reg  [31:0] tot_bytes_q;
  reg  [31:0] tot_ocrc_q;
  reg  [31:0] tot_kcrc_q;
  reg  [39:7] run_addr_q;  // descriptor waited for (chain head or NEXT)
  reg  [ 5:0] dcnt_q;  // drain cycles since flush, saturating at DRAIN_MIN
  reg  [31:0] drem_q;  // drain_limit minus drain cycles, saturating at 0
  reg         dlim_en_q;  // drain_limit != 0

  wire [ 7:0] abort_code = fault_abort ? LSN_ST_FAULT : LSN_ST_ABORTED;
  wire        lerr_in = layer_err_ev && st_active && !abort_in;
  wire        done_now = (st_q == S_DONE) && !abort_in;  // last_* and events written
  wire        drain_ok = (st_q == S_DRAIN) && units_idle && (dcnt_q == LSN_SEQ_DRAIN_MIN[5:0]);
  wire        drain_tmo = (st_q == S_DRAIN) && !units_idle && dlim_en_q && (drem_q[31:1] == 31'd0);
  wire        chk_par = (st_q == S_CHECK) && vd_done && vd_par_fail && !abort_in;
  wire        chk_err = (st_q == S_CHECK) && vd_done && vd_desc_fail && !abort_in;
  wire        fetch_rule = (vd_rule == 6'd1);
  wire        ok_end = (status_q == LSN_ST_OK);

  // ------------------------------------------------------------ next state
  always @(*) begin
    st_d = st_q;
    case (st_q)
      S_IDLE:   if (job_pop) st_d = S_WAITD;
      S_WAITD:  if (df_hvalid) st_d = S_CHECK;
      S_CHECK:
      if (vd_done) begin
        if (vd_par_fail || vd_desc_fail) st_d = S_FLUSH;
        else st_d = S_LSTART;
      end
      S_LSTART: st_d = S_PSET;
      S_PSET:   if (ps_ready) st_d = S_FENCE;
      S_FENCE:  if ((!pc_first || vd_no_fence || wd_idle) && kp_rdy) st_d = S_PSTART;
      S_PSTART: st_d = S_PRUN;
      S_PRUN:   if (pass_done_all) st_d = pc_last ? S_LEND : S_PSET;
      S_LEND:   st_d = S_WB;
      S_WB:     if (wb_ready) st_d = S_WBW;
      S_WBW:    if (wb_done) st_d = S_DONE;
      S_DONE: begin
        if (tmo_q) st_d = S_TMO;
        else if (ok_end && !vd_last) st_d = S_WAITD;
        else st_d = S_IDLE;
      end
      S_FLUSH:  st_d = S_DRAIN;
      S_DRAIN: begin
        if (drain_tmo) st_d = S_DONE;
        else if (drain_ok) st_d = (do_wb_q && !abort_cvt) ? S_WB : S_DONE;
      end
      default:  st_d = S_TMO;
    endcase
    if (lerr_in) st_d = S_FLUSH;
    if (abort_in) st_d = S_FLUSH;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_q <= S_IDLE;
    else st_q <= st_d;
  end

  // PSTART (cycle T) loads the blank count; it runs down from T+1, so the
  // levels count from T + LSN_BND_DONE_LAT (PRUN always follows PSTART)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blank_q <= 4'd0;
    else if (st_q == S_PSTART) blank_q <= DONE_BLANK[3:0];
    else if (blank_q != 4'd0) blank_q <= blank_q - 4'd1;
  end

  // ------------------------------------------------------------ state outputs
  // Each output flop holds (st_q == S_X) in every cycle: it is loaded with
  // (st_d == S_X), so the cycle timing equals a decode of st_q while the
  // ports are driven from flops with no logic after them.
  wire active_d = (st_d == S_LSTART) || (st_d == S_PSET) || (st_d == S_FENCE)
                  || (st_d == S_PSTART) || (st_d == S_PRUN);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_start      <= 1'b0;
      pass_start       <= 1'b0;
      flush            <= 1'b0;
      wb_valid         <= 1'b0;
      layer_active     <= 1'b0;
      seq_chain_active <= 1'b0;
      seq_drain_tmo    <= 1'b0;
    end else begin
      layer_start      <= (st_d == S_LSTART);
      pass_start       <= (st_d == S_PSTART);
      flush            <= (st_d == S_FLUSH);
      wb_valid         <= (st_d == S_WB);
      layer_active     <= active_d;
      seq_chain_active <= (st_d != S_IDLE);
      seq_drain_tmo    <= (st_d == S_TMO);
    end
  end
  assign seq_busy = seq_chain_active || (job_cnt != 3'd0);

  // Copies: the same next-state decode as the ports above, so each copy is
  // high in exactly the cycles of its port; keep: synthesis must not merge
  // them into one flop, each drives only its own load group.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_start_cp <= {NCP{1'b0}};
      pass_start_cp  <= {NCP{1'b0}};
      flush_cp       <= {NCP{1'b0}};
      kp_start_cp    <= {NCP{1'b0}};
      kp_start       <= 1'b0;
    end else begin
      layer_start_cp <= {NCP{st_d == S_LSTART}};
      pass_start_cp  <= {NCP{st_d == S_PSTART}};
      flush_cp       <= {NCP{st_d == S_FLUSH}};
      kp_start_cp    <= {NCP{kp_go}};
      kp_start       <= kp_go;
    end
  end

  // CTRL (word 2) is in slot entry 0 (WPB = 4) or 1 (WPB = 2), read in the
  // load cycle and the next one, before a flush (two cycles after the load
  // at the earliest) can stop the copy: once loaded, the tag is always the
  // loaded descriptor's (checked at elaboration).
  wire [31:0] status_word = {loaded_q ? vd_tag : 16'd0, 8'd0, status_q};
  // Address of the descriptor: the one waited for, which is the one loaded
  // (the slots hold the chain in order). Not the flag word of the copy: it
  // is the last entry copied, and an abort in the copy stops it before.
  wire [39:7] desc_addr = run_addr_q;
  assign wb_addr = {desc_addr, LSN_DO_WB_STATUS[6:0]};
  assign wb_data = {tot_kcrc_q, tot_ocrc_q, tot_bytes_q, status_word};

  // ------------------------------------------------------------ end-of-layer registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_abort_q <= 1'b0;
      do_wb_q     <= 1'b0;
      tmo_q       <= 1'b0;
      started_q   <= 1'b0;
      loaded_q    <= 1'b0;
      status_q    <= LSN_ST_NONE;
      run_addr_q  <= 33'd0;
    end else begin
      if (job_pop) begin
        run_addr_q  <= job_rd_head;
        loaded_q    <= 1'b0;
        started_q   <= 1'b0;
        end_abort_q <= 1'b0;
        do_wb_q     <= 1'b0;
        status_q    <= LSN_ST_NONE;
      end
      if (df_load) begin
        loaded_q  <= 1'b1;
        started_q <= 1'b0;
      end
      if (st_lstart) started_q <= 1'b1;
      if (chk_err) begin
        status_q <= LSN_ST_DESC_ERR;
        do_wb_q  <= !fetch_rule;
      end
      if (chk_par) begin
        status_q    <= LSN_ST_FAULT;
        end_abort_q <= 1'b1;
        do_wb_q     <= 1'b0;
      end
      if (lerr_in) begin
        status_q <= layer_err_code;
        do_wb_q  <= 1'b1;
      end
      if (st_q == S_LEND) begin
        status_q <= LSN_ST_OK;
        do_wb_q  <= 1'b1;
      end
      if (abort_in || abort_cvt) begin
        status_q    <= abort_code;
        end_abort_q <= 1'b1;
        do_wb_q     <= 1'b0;
      end
      if (drain_tmo) begin
        status_q    <= LSN_ST_DRAIN_TMO;
        end_abort_q <= 1'b1;
        tmo_q       <= 1'b1;
      end
      if (st_q == S_DONE && !abort_in) begin
        // next descriptor of the chain: the one the prefetch followed
        if (ok_end && !vd_last) run_addr_q <= vd_next;
        loaded_q    <= 1'b0;
        started_q   <= 1'b0;
        end_abort_q <= 1'b0;
        do_wb_q     <= 1'b0;
      end
    end
  end

  // totals: at LEND for OK, at the end of a drain for an end after layer_start;
  // cleared at DONE, once last_* took them, so that an end before the next
  // layer_start (an abort in WAITD or in the copy, a descriptor error) gives zero
  wire drain_end = drain_ok || drain_tmo;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tot_bytes_q <= 32'd0;
      tot_ocrc_q  <= 32'd0;
      tot_kcrc_q  <= 32'd0;
    end else if ((st_q == S_LEND) || (drain_end && started_q)) begin
      tot_bytes_q <= wd_out_bytes;
      tot_ocrc_q  <= wd_out_crc;
      tot_kcrc_q  <= kl_kernel_crc;
    end else if (done_now) begin
      tot_bytes_q <= 32'd0;
      tot_ocrc_q  <= 32'd0;
      tot_kcrc_q  <= 32'd0;
    end
  end

  // drain counters: d = dcnt_q counts DRAIN cycles from 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcnt_q    <= 6'd0;
      drem_q    <= 32'd0;
      dlim_en_q <= 1'b0;
    end else if (st_q == S_FLUSH) begin
      dcnt_q    <= 6'd1;
      drem_q    <= drain_limit;
      dlim_en_q <= (drain_limit != 32'd0);
    end else if (st_q == S_DRAIN) begin
      if (dcnt_q != LSN_SEQ_DRAIN_MIN[5:0]) dcnt_q <= dcnt_q + 6'd1;
      if (drem_q != 32'd0) drem_q <= drem_q - 32'd1;
    end
  end

  // ------------------------------------------------------------ events and last_*
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ev         <= 1'b0;
      irq_layer_ev    <= 1'b0;
      irq_chain_ev    <= 1'b0;
      irq_abort_ev    <= 1'b0;
      irq_error_ev    <= 1'b0;
      last_status     <= 32'd0;
      last_desc       <= 40'd0;
      last_out_bytes  <= 32'd0;
      last_out_crc    <= 32'd0;
      last_kernel_crc <= 32'd0;
      desc_err_ev     <= 1'b0;
      desc_err_addr   <= 40'd0;
      desc_par_ev     <= 1'b0;
      desc_par_addr   <= 40'd0;
    end else begin
      last_ev      <= done_now;
      irq_layer_ev <= done_now && do_wb_q && vd_irq && loaded_q;
      irq_chain_ev <= done_now && (!ok_end || vd_last);
      irq_abort_ev <= done_now && end_abort_q;
      irq_error_ev <= done_now && !ok_end;
      if (done_now) begin
        last_status     <= status_word;
        last_desc       <= {desc_addr, 7'd0};
        last_out_bytes  <= tot_bytes_q;
        last_out_crc    <= tot_ocrc_q;
        last_kernel_crc <= tot_kcrc_q;
      end
      desc_err_ev <= chk_err;
      desc_par_ev <= chk_par;
      if (chk_err) desc_err_addr <= {desc_addr, 7'd0};
      if (chk_par) desc_par_addr <= {33'd0, vd_par_addr};
    end
  end

endmodule
