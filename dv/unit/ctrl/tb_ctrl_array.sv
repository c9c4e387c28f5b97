// ----------------------------------------------------------------------------
// tb_ctrl_array: slice-array bench of units 7, 8 and 9 in the block's own
// composition (partitions page): lsn_kmem_loader -> kernel-write copy ->
// C lsn_part_slice (lsn_part_sctl with lsn_ctrl and the lane receiver, eight
// lsn_part_macgrp of two kernel banks and MAC blocks); pixel bus ->
// lsn_alloc -> lsn_bnd_lane_tx (the input side's lane sender) -> each
// slice's lane link; a PRE credit model (the PRE page, column buffers and
// credits: a column is freed when every active slice has handed it off;
// credit_ret of every active slice pulses after a random delay; a hand-off
// into four full buffers is an error).
// Boundary latencies of the partitions page around the slices: the
// kernel-write bus and kl_pass_done pass one copy register (lsn_part_kload's,
// a beat dropped in a flush cycle); credit_ret reaches the slices with no
// stage (lsn_part_pred's credit flops); the event address gets the slice
// index in front and the parity address is the slice index (the host side's
// combining); mac_active and stall_barrier leave the slice controller's
// output flops (one cycle after the broadcast); kernel-bank inj_done comes
// two cycles after the injected write (the group's filter flop, the slice
// controller's register). The injection requests reach the slices with no
// stage, ONCE clear (each slice's filters pass them through).
//
// Reads +stim (dv/unit/ctrl/run_ctrl.py): layers (L), passes (P) with blob
// beats and pixel-bus bundles, flush/reset points, ECC and parity injection.
// Logs to +log: every hand-off (H, set 0 of every block), product counts
// (MC), slice-0 MAC-active span (MACT), stall cycles, ECC (CE/UE), parity
// (PD/PE) events, pass ends.
// Bench checks: lockstep of the slices of a lane, nothing from inactive
// slices, no product before the slice's kl_pass_done, no product or hand-off
// after a flush, credits, idle flags and empty lane links at pass end.
// Inputs change after the falling edge; outputs are sampled 1 ns later.
// Case idle_slices: the bench logs pops per slice (POP), held heads and
// slice_active cycles of unassigned slices (HOLD), lane pops after
// kl_pass_done (LANE), and stops the stimulus when a lane stalls (STALLED).
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_ctrl_array;

  // verilator lint_off WIDTHEXPAND
  // verilator lint_off UNUSEDPARAM
  `include "lsn_defs.vh"
  // verilator lint_on UNUSEDPARAM
  // verilator lint_on WIDTHEXPAND

  localparam integer C = LSN_C;
  localparam integer DW = LSN_AXI_DW;
  localparam integer EW = PXE_W;
  localparam integer AW = LSN_KB_AW;
  localparam integer HW = LSN_HAND_W;  // hand-off bits per MAC block
  localparam integer EA_W = 4 + AW;  // slice event address {block, word}

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic [LC_W-1:0] layer_cfg = '0;
  logic [PC_W-1:0] pass_cfg = '0;
  logic layer_start = 1'b0;
  logic pass_start = 1'b0;
  // kernel stream
  logic kd_valid = 1'b0;
  logic kd_ready;
  logic [DW-1:0] kd_data = '0;
  logic kd_last = 1'b0;
  logic kw_valid;
  logic [LSN_C_W-1:0] kw_slice;
  logic [15:0] kw_be;
  logic [AW-1:0] kw_addr;
  logic [255:0] kw_data;
  logic bias_valid;
  logic [7:0] bias_base;
  logic bias_bank;
  logic [3:0] bias_be;
  logic [127:0] bias_data;
  logic kl_pass_done;
  logic [31:0] kl_kernel_crc;
  logic kl_idle;
  logic stall_kernel;
  // pixel bus
  logic px_valid = 1'b0;
  logic px_ready;
  logic [3:0] px_pix = '0;
  logic [63:0] px_value = '0;
  logic [39:0] px_chan = '0;
  logic [11:0] px_row = '0;
  logic [9:0] px_col = '0;
  logic px_eoc = 1'b0;
  logic px_eos = 1'b0;
  logic [C-1:0] sl_valid;  // alloc's lane heads
  logic [C*EW-1:0] sl_entry;
  logic alloc_idle;
  // slices
  logic [C-1:0] credit_ret = '0;
  logic [C-1:0] hand_valid;
  logic [C*16*HW-1:0] slc_hand_data;  // every block's LSN_HAND_W bits
  logic [C*1024-1:0] hand_data;  // set 0 of every block: {row 1, row 0}
  logic [C-1:0] km_ce_ev, km_ue_ev, par_ev, inj_done, inj_par_done;
  logic [C*EA_W-1:0] slc_km_err_addr;
  logic [C*40-1:0] km_err_addr, par_addr;
  logic [C*2-1:0] inj_ecc = '0;
  logic [C-1:0] inj_par = '0;
  logic [C*144-1:0] mbist_rdata;
  logic [C-1:0] mac_active, stall_barrier, slice_idle;
  // lane links: every slice gets its own copy of its lane through the
  // partitions page's lane-link cells, as in the block; idlecase: the
  // idle_slices case's pop counts and lane-rate checks
  logic idlecase = 1'b0;
  logic [C-1:0] a_pop;  // alloc's sl_pop (the lane sender's)
  logic [C-1:0] s_valid;  // lane head seen by each controller (its receiver's)
  logic [C-1:0] s_pop;  // each controller's sl_pop
  logic [C-1:0] lx_valid, lx_credit, rx_idle;
  logic [C*EW-1:0] lx_entry;
  logic tx_idle;
  logic [C-1:0] ctrl_active;  // lsn_ctrl slice_active of each slice

  // Kernel passes (kernel memory page): the bench starts each pass's kernel
  // load with its pass_start, into the bank used whole (half 0), and marks
  // its beats with the generation that the kp_start counts (the read DMA's
  // kd_gen, cleared by flush).
  logic kd_gen;
  logic kd_stop;
  logic kw_half;
  logic [31:0] kl_kend;
  logic kf_ev;
  logic [39:0] kf_addr;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) kd_gen <= 1'b0;
    else if (flush) kd_gen <= 1'b0;
    else if (pass_start) kd_gen <= !kd_gen;

  lsn_kmem_loader #(
      .LCW(LC_W),
      .PCW(PC_W)
  ) u_loader (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .layer_start  (layer_start),
      .pass_start   (pass_start),
      .kp_start     (pass_start),
      .kp_np_m1     (pass_cfg[PC_NP_M1+:PC_NP_M1_W]),
      .kp_half      (1'b0),
      .kp_last      (pass_cfg[PC_LAST]),
      .kd_valid     (kd_valid),
      .kd_ready     (kd_ready),
      .kd_data      (kd_data),
      .kd_last      (kd_last),
      .kd_gen       (kd_gen),
      .kd_stop      (kd_stop),
      .kw_valid     (kw_valid),
      .kw_slice     (kw_slice),
      .kw_be        (kw_be),
      .kw_addr      (kw_addr),
      .kw_half      (kw_half),
      .kw_data      (kw_data),
      .bias_valid   (bias_valid),
      .bias_base    (bias_base),
      .bias_be      (bias_be),
      .bias_bank    (bias_bank),
      .bias_data    (bias_data),
      .kl_pass_done (kl_pass_done),
      .kl_kend      (kl_kend),
      .kl_kernel_crc(kl_kernel_crc),
      .kl_idle      (kl_idle),
      .stall_kernel (stall_kernel),
      .kf_ev        (kf_ev),
      .kf_addr      (kf_addr)
  );

  // Kernel-write bus copy of the slices (lsn_part_kload's, partitions page,
  // Kernel-write bus): the bus and kl_pass_done registered in one stage.
  logic kc_valid;
  logic [LSN_C_W-1:0] kc_slice;
  logic [15:0] kc_be;
  logic [AW-1:0] kc_addr;
  logic kc_half;
  logic [255:0] kc_data;
  logic kl_s;  // the slices' kl_pass_done

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      kc_valid <= 1'b0;
      kl_s     <= 1'b0;
    end else begin
      kc_valid <= kw_valid && !flush;
      kl_s     <= kl_pass_done;
    end

  always_ff @(posedge clk)
    if (kw_valid) begin
      kc_slice <= kw_slice;
      kc_be    <= kw_be;
      kc_addr  <= kw_addr;
      kc_half  <= kw_half;
      kc_data  <= kw_data;
    end

  lsn_alloc #(
      .LCW(LC_W),
      .C  (C),
      .EW (EW)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .layer_cfg (layer_cfg),
      .px_valid  (px_valid),
      .px_ready  (px_ready),
      .px_pix    (px_pix),
      .px_value  (px_value),
      .px_chan   (px_chan),
      .px_row    (px_row),
      .px_col    (px_col),
      .px_eoc    (px_eoc),
      .px_eos    (px_eos),
      .sl_valid  (sl_valid),
      .sl_pop    (a_pop),
      .sl_entry  (sl_entry),
      .alloc_idle(alloc_idle)
  );

  lsn_bnd_lane_tx #(
      .C    (C),
      .EW   (EW),
      .DEPTH(LSN_BND_LANE_DEPTH)
  ) u_lane_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (flush),
      .cluster_log2(layer_cfg[LC_CLOG2+:LC_CLOG2_W]),
      .sl_valid    (sl_valid),
      .sl_entry    (sl_entry),
      .sl_pop      (a_pop),
      .lx_valid    (lx_valid),
      .lx_entry    (lx_entry),
      .lx_credit   (lx_credit),
      .tx_idle     (tx_idle)
  );

  for (genvar s = 0; s < C; s++) begin : g_slice
    assign ctrl_active[s] = u_slice.u_sctl.u_ctrl.slice_active;
    assign s_valid[s] = u_slice.u_sctl.sl_valid;
    assign s_pop[s] = u_slice.u_sctl.sl_pop;
    assign rx_idle[s] = u_slice.u_sctl.lane_rx_idle;
    // the host side's combining: {slice, block, word} and the slice index
    localparam logic [2:0] SI = s;
    assign km_err_addr[40*s+:40] = 40'({SI, slc_km_err_addr[EA_W*s+:EA_W]});
    assign par_addr[40*s+:40] = 40'(s);
    for (genvar i = 0; i < 16; i++) begin : g_set0
      assign hand_data[1024*s+64*i+:64] = slc_hand_data[16*HW*s+HW*i+:64];
    end
    lsn_part_slice #(
        .LCW      (LC_W),
        .PCW      (PC_W),
        .EW       (EW),
        .C        (C),
        .SLICE_IDX(s)
    ) u_slice (
        .clk          (clk),
        .rst_n        (rst_n),
        .layer_cfg    (layer_cfg),
        .pass_cfg     (pass_cfg),
        .layer_start  (layer_start),
        .pass_start   (pass_start),
        .flush        (flush),
        .lx_valid     (lx_valid[s]),
        .lx_entry     (lx_entry[EW*s+:EW]),
        .lx_credit    (lx_credit[s]),
        .kw_valid     (kc_valid),
        .kw_slice     (kc_slice),
        .kw_be        (kc_be),
        .kw_addr      (kc_addr),
        .kw_data      (kc_data),
        .kwr_half     (kc_half),
        .kl_pass_done (kl_s),
        .credit_ret   (credit_ret[s]),
        .hand_valid   (hand_valid[s]),
        .hand_data    (slc_hand_data[16*HW*s+:16*HW]),
        .cg_disable   (1'b0),
        .scan_mode    (1'b0),
        .km_ce_ev     (km_ce_ev[s]),
        .km_ue_ev     (km_ue_ev[s]),
        .km_err_addr  (slc_km_err_addr[EA_W*s+:EA_W]),
        .par_ev       (par_ev[s]),
        .inj_ecc      (inj_ecc[2*s+:2]),
        .inj_done     (inj_done[s]),
        .inj_par      (inj_par[s]),
        .inj_par_done (inj_par_done[s]),
        .inj_once     (1'b0),
        .par_once     (1'b0),
        .scan_en      (1'b0),
        .mbist_en     (1'b0),
        .mbist_id     (8'd0),
        .mbist_addr   (16'd0),
        .mbist_we     (1'b0),
        .mbist_wdata  (144'd0),
        .mbist_rdata  (mbist_rdata[144*s+:144]),
        .mac_active   (mac_active[s]),
        .stall_barrier(stall_barrier[s]),
        .slice_idle   (slice_idle[s])
    );
  end

  always #5 clk = ~clk;

  // ------------------------------------------------------------------ bench state
  string name, spath, lpath, tok, cname;
  int fs, fl;
  int cyc = 0;
  int errors = 0;
  int trace = 0;  // +trace=N: print the first N cycles of every pass
  bit give_up = 0;  // a lane stalled: the rest of the stimulus is not run

  task automatic bench_err(input string msg);
    errors++;
    if (errors <= 30) $display("cycle %0d: %s", cyc, msg);
    $fdisplay(fl, "ERR cycle %0d %s", cyc, msg);
  endtask

  // layer fields
  int unsigned f_h, f_w, f_nin, f_kh, f_kw, f_pt, f_pb, f_pl, f_pr, f_nout, f_np, f_l;
  int unsigned f_pool, f_poolc, f_hcv, f_wcv, f_ho, f_wo, f_nstr, f_khkw;
  // pass fields
  int unsigned p_idx, p_np, p_kbytes, p_nb, p_nbund, p_flush, p_reset, p_ikind, p_islice;
  int unsigned p_in, p_pslice, p_pat, p_pmin, p_pmax, p_nhand;

  logic [DW-1:0] kbeat[$];
  int kgap[$];
  int bgap[$];
  logic [3:0] bpix[$];
  logic [63:0] bval[$];
  logic [39:0] bch[$];
  logic [11:0] brow[$];
  logic [9:0] bcol[$];
  logic beoc[$];
  logic beos[$];

  // ------------------------------------------------------------------ one pass
  task automatic run_pass();
    int bi, kg, pi, pg, t, nkill, tail;
    int handed[C];
    int mcount[C];
    int freed, timer;
    bit khs, phs;
    bit killed, kl_ok, kl_ok_prev, kl_ok_prev2, done, lock_err, par_started, par_seen;
    int par_hold;
    int inj_cnt, inj_armed, inj_t;
    int first_mac, last_mac, mac0, stall0;
    // lane links: pops per slice, held heads and gate-enable cycles of the
    // unassigned slices, lane pops after kl_pass_done, lane stall watchdog
    int npop[C];
    int nhold[C];
    int ngate[C];
    int lpop[C];
    int lfirst[C];
    int llast[C];
    int lwait[C];
    bit stalled;
    logic [C-1:0] active;
    logic [31:0] tmp;
    int unsigned gap;
    logic [DW-1:0] beat;
    logic [3:0] pix;
    logic [63:0] val;
    logic [39:0] ch;
    logic [11:0] rw;
    logic [9:0] col;
    logic eoc, eos;
    void'($fscanf(
        fs,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        p_idx,
        p_np,
        p_kbytes,
        p_nb,
        p_nbund,
        p_flush,
        p_reset,
        p_ikind,
        p_islice,
        p_in,
        p_pslice,
        p_pat,
        p_pmin,
        p_pmax,
        p_nhand
    ));
    kbeat.delete();
    kgap.delete();
    bgap.delete();
    bpix.delete();
    bval.delete();
    bch.delete();
    brow.delete();
    bcol.delete();
    beoc.delete();
    beos.delete();
    for (int i = 0; i < int'(p_nb); i++) begin
      void'($fscanf(fs, "%h %h", gap, beat));
      kgap.push_back(int'(gap));
      kbeat.push_back(beat);
    end
    for (int i = 0; i < int'(p_nbund); i++) begin
      void'($fscanf(fs, "%h %h %h %h %h %h %h %h", gap, pix, val, ch, rw, col, eoc, eos));
      bgap.push_back(int'(gap));
      bpix.push_back(pix);
      bval.push_back(val);
      bch.push_back(ch);
      brow.push_back(rw);
      bcol.push_back(col);
      beoc.push_back(eoc);
      beos.push_back(eos);
    end
    for (int s = 0; s < C; s++) begin
      active[s] = (16 * (s >> f_l)) <= int'(p_np);
      handed[s] = 0;
      mcount[s] = 0;
      npop[s]   = 0;
      nhold[s]  = 0;
      ngate[s]  = 0;
      lpop[s]   = 0;
      lfirst[s] = -1;
      llast[s]  = -1;
      lwait[s]  = 0;
    end
    stalled = 0;
    pass_cfg = '0;
    pass_cfg[PC_IDX+:PC_IDX_W] = p_idx;
    pass_cfg[PC_NP_M1+:PC_NP_M1_W] = p_np;
    pass_cfg[PC_KBYTES+:PC_KBYTES_W] = p_kbytes;
    pass_cfg[PC_FIRST] = (p_idx == 0);
    pass_cfg[PC_OSEG+:PC_OSEG_W] = ((p_np + 1) * (f_wo + 1) + 15) / 16;
    // pass
    #1;
    @(negedge clk);
    cyc++;
    pass_start = 1'b1;
    $fdisplay(fl, "PS %0d", cyc);
    #1;
    @(negedge clk);
    cyc++;
    pass_start = 1'b0;
    bi = 0;
    khs = 0;
    phs = 0;
    kg = (p_nb > 0) ? kgap[0] : 0;
    pi = 0;
    pg = (p_nbund > 0) ? bgap[0] : 0;
    freed = 0;
    timer = -1;
    killed = 0;
    kl_ok = 0;
    kl_ok_prev = 0;
    kl_ok_prev2 = 0;
    done = 0;
    lock_err = 0;
    par_started = 0;
    par_seen = 0;
    par_hold = -1;
    inj_cnt = 0;
    inj_armed = 0;
    inj_t = -1;
    first_mac = -1;
    last_mac = -1;
    mac0 = 0;
    stall0 = 0;
    nkill = -1;
    tail = -1;
    for (t = 0; t < 400000; t++) begin
      // ---------------------------------------------------------------- drive
      credit_ret = '0;
      if (timer > 0) timer--;
      if (timer == 0) begin
        credit_ret = active;
        freed++;
        timer = -1;
      end
      // a handshake of the last cycle frees the bus for the next item
      if (khs) begin
        kd_valid = 1'b0;
        kd_last  = 1'b0;
        bi++;
        if (bi < int'(p_nb)) kg = kgap[bi];
      end
      if (phs) begin
        px_valid = 1'b0;
        pi++;
        if (pi < int'(p_nbund)) pg = bgap[pi];
      end
      khs = 0;
      phs = 0;
      if (!killed) begin
        if (!kd_valid && bi < int'(p_nb)) begin
          if (kg > 0) kg--;
          else begin
            kd_valid = 1'b1;
            kd_data  = kbeat[bi];
            kd_last  = (bi == int'(p_nb) - 1);
          end
        end
        if (!px_valid && pi < int'(p_nbund)) begin
          if (pg > 0) pg--;
          else begin
            px_valid = 1'b1;
            px_pix   = bpix[pi];
            px_value = bval[pi];
            px_chan  = bch[pi];
            px_row   = brow[pi];
            px_col   = bcol[pi];
            px_eoc   = beoc[pi];
            px_eos   = beos[pi];
          end
        end
      end
      // the chosen beat left the loader in inj_t: the copy register holds it
      // in inj_t + 1, the MAC groups' kernel-write registers (the bank write)
      // in inj_t + 2, when the request must be there
      if (inj_armed == 1 && t == inj_t + 2) begin
        inj_ecc[2*p_islice+:2] = p_ikind[1:0];
        inj_armed = 2;
      end else if (inj_armed == 2) begin
        inj_ecc   = '0;
        inj_armed = 3;
      end
      if (p_pat != 32'hFFFF_FFFF && !par_started && (t == int'(p_pat) || tail == 5)) begin
        inj_par[p_pslice] = 1'b1;
        par_started = 1;
      end
      if (par_hold > 0) begin
        par_hold--;
        if (par_hold == 0) inj_par = '0;
      end
      flush = 1'b0;
      if (!killed && p_flush != 32'hFFFF_FFFF && t == int'(p_flush)) begin
        flush  = 1'b1;
        killed = 1;
        nkill  = t;
        $fdisplay(fl, "FLUSH %0d", cyc);
      end
      if (!killed && p_reset != 32'hFFFF_FFFF && t == int'(p_reset)) begin
        rst_n  = 1'b0;
        killed = 1;
        nkill  = t;
        $fdisplay(fl, "RESET %0d", cyc);
      end
      if (killed) begin
        // the sources drop their streams on flush: valid falls after the flush cycle
        if (t > nkill || !rst_n) begin
          kd_valid = 1'b0;
          kd_last  = 1'b0;
          px_valid = 1'b0;
        end
        if (nkill == t) begin
          for (int s = 0; s < C; s++) handed[s] = 0;
          freed = 0;
          timer = -1;
          credit_ret = '0;
        end
        if (t == nkill + 3) rst_n = 1'b1;
      end
      // ---------------------------------------------------------------- sample
      #1;
      khs = kd_valid && kd_ready;
      phs = px_valid && px_ready;
      if (trace && t < trace)
        $display(
            "t%0d kd %b%b bi %0d px %b%b pi %0d kl %b slv %b pop %b mac %b hv %b cr %b sb %b",
            t,
            kd_valid,
            kd_ready,
            bi,
            px_valid,
            px_ready,
            pi,
            kl_pass_done,
            s_valid,
            s_pop,
            mac_active,
            hand_valid,
            credit_ret,
            stall_barrier
        );
      if (rst_n) begin
        kl_ok_prev2 = kl_ok_prev;
        kl_ok_prev = kl_ok;
        if (kl_s) kl_ok = 1;
        // kernel-bank write counting for the ECC injection
        if (p_ikind != 0 && kw_valid && kw_slice == p_islice[LSN_C_W-1:0]) begin
          if (inj_cnt == int'(p_in) && inj_armed == 0) begin
            inj_armed = 1;
            inj_t = t;
            $fdisplay(fl, "INJB %0d %04h %0h", cyc, kw_be, kw_addr);
          end
          inj_cnt++;
        end
        // inj_done two cycles after the injected write (inj_t + 2)
        if (inj_armed == 3 && t == inj_t + 4) begin
          if (inj_done[p_islice]) $fdisplay(fl, "INJ %0d", cyc);
          else bench_err("inj_done not seen two cycles after the injected bank write");
        end else if (|inj_done) bench_err("inj_done without injection");
        for (int s = 0; s < C; s++) begin
          if (hand_valid[s]) begin
            if (!active[s]) bench_err($sformatf("inactive slice %0d hand_valid", s));
            else begin
              if (handed[s] - freed >= 4)
                bench_err($sformatf("slice %0d hand-off with all four PRE buffers full", s));
              handed[s]++;
            end
            if (killed && t > nkill) bench_err($sformatf("slice %0d hand-off after flush", s));
            else $fdisplay(fl, "H %0d %0d %h", cyc, s, hand_data[1024*s+:1024]);
          end
          if (mac_active[s]) begin
            mcount[s]++;
            if (!active[s]) bench_err($sformatf("inactive slice %0d broadcasts", s));
            // mac_active is the broadcast of the cycle before: that broadcast
            // needs the slice's kl_pass_done in an earlier cycle still
            if (!kl_ok_prev2) bench_err($sformatf("slice %0d product before kl_pass_done", s));
            if (killed && t > nkill + 1)
              bench_err($sformatf("slice %0d product after flush", s));
          end
          if (active[s] && !lock_err && (mac_active[s] !== mac_active[s & ((1 << f_l) - 1)] ||
              hand_valid[s] !== hand_valid[s & ((1 << f_l) - 1)])) begin
            bench_err($sformatf("slice %0d not in lockstep with its lane lead", s));
            lock_err = 1;
          end
          if (km_ce_ev[s]) $fdisplay(fl, "CE %0d %0d %h", cyc, s, km_err_addr[40*s+:40]);
          if (km_ue_ev[s]) $fdisplay(fl, "UE %0d %0d %h", cyc, s, km_err_addr[40*s+:40]);
          if (inj_par_done[s]) begin
            $fdisplay(fl, "PD %0d %0d", cyc, s);
            if (par_hold < 0) par_hold = 6;  // keep the level a few cycles: one flip only
          end
          if (par_ev[s]) $fdisplay(fl, "PE %0d %0d %h", cyc, s, par_addr[40*s+:40]);
        end
        if (idlecase) begin
          for (int s = 0; s < C; s++) begin
            if (s_valid[s] && s_pop[s]) npop[s]++;
            if (s_pop[s] && !s_valid[s]) bench_err($sformatf("slice %0d pops an empty head", s));
            if (!active[s] && !flush) begin
              // controllers page: an unassigned slice pops every valid head
              // (not in a flush cycle) and needs no clock for it
              if (s_valid[s] && !s_pop[s]) begin
                if (nhold[s] == 0)
                  bench_err($sformatf("unassigned slice %0d holds a valid lane head", s));
                nhold[s]++;
              end
              if (s_pop[s] && ctrl_active[s]) begin
                if (ngate[s] == 0)
                  bench_err($sformatf("unassigned slice %0d: slice_active high on a discard", s));
                ngate[s]++;
              end
            end
            if (s < (1 << f_l)) begin
              if (a_pop[s] && sl_valid[s] && kl_ok_prev) begin
                if (lfirst[s] < 0) lfirst[s] = t;
                llast[s] = t;
                lpop[s]++;
              end
              // a lane whose head waits 2000 cycles after the kernels are in
              // has stalled (no tap takes more than a few cycles)
              if (kl_ok && sl_valid[s] && !a_pop[s]) lwait[s]++;
              else lwait[s] = 0;
              if (lwait[s] == 2000 && !stalled) begin
                bench_err($sformatf(
                          "lane %0d stalled: its head waits 2000 cycles (credits of its slices)", s
                          ));
                stalled = 1;
              end
            end
          end
        end
        if (mac_active[0]) begin
          if (first_mac < 0) first_mac = t;
          last_mac = t;
          mac0++;
        end
        if (stall_barrier[0]) stall0++;
        // PRE model: free the oldest column once every active slice holds it
        if (timer < 0 && !killed) begin
          done = 1;
          for (int s = 0; s < C; s++) if (active[s] && handed[s] <= freed) done = 0;
          if (done) begin
            tmp   = $urandom_range(p_pmax, p_pmin);
            timer = int'(tmp);
          end
        end
      end
      @(negedge clk);
      cyc++;
      // ---------------------------------------------------------------- end of pass
      if (killed && t >= nkill + 40) break;
      if (stalled) break;
      if (!killed && tail < 0) begin
        done = (bi == int'(p_nb)) && (pi == int'(p_nbund)) && kl_s;
        for (int s = 0; s < C; s++) if (active[s] && handed[s] < int'(p_nhand)) done = 0;
        if (done) tail = 0;
      end else if (tail >= 0) begin
        tail++;
        if (tail == 40) break;
      end
    end
    inj_par = '0;
    inj_ecc = '0;
    credit_ret = '0;
    if (idlecase) begin
      for (int s = 0; s < C; s++) begin
        $fdisplay(fl, "POP %0d %0d", s, npop[s]);
        if (!active[s]) $fdisplay(fl, "HOLD %0d %0d %0d", s, nhold[s], ngate[s]);
        if (s < (1 << f_l))
          $fdisplay(
              fl, "LANE %0d %0d %0d", s, lpop[s], (lfirst[s] < 0) ? 0 : llast[s] - lfirst[s] + 1
          );
      end
    end
    if (killed) $fdisplay(fl, "%s %0d", (p_flush != 32'hFFFF_FFFF) ? "FL" : "RS", cyc);
    else if (stalled) begin
      $fdisplay(fl, "STALLED %0d", cyc);
      give_up = 1;
    end else if (tail < 40) bench_err("pass did not end: time-out");
    else begin
      if (!alloc_idle) bench_err("alloc_idle low at the end of the pass");
      if (!kl_idle) bench_err("kl_idle low at the end of the pass");
      if (!tx_idle || rx_idle != '1)
        bench_err($sformatf(
                  "lane links not idle at the end of the pass: tx %b rx %b", tx_idle, rx_idle));
      for (int s = 0; s < C; s++) begin
        $fdisplay(fl, "MC %0d %0d", s, mcount[s]);
        if (active[s] && handed[s] != int'(p_nhand))
          bench_err($sformatf("slice %0d: %0d hand-offs, expected %0d", s, handed[s], p_nhand));
      end
      $fdisplay(fl, "MACT %0d %0d", mac0, (first_mac < 0) ? 0 : last_mac - first_mac + 1);
      $fdisplay(fl, "STALL %0d", stall0);
      $fdisplay(fl, "DONE %0d", cyc);
    end
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "ctrl_array";
    if (!$value$plusargs("stim=%s", spath)) $fatal(1, "TEST FAILED %s: no +stim", name);
    if (!$value$plusargs("log=%s", lpath)) $fatal(1, "TEST FAILED %s: no +log", name);
    fs = $fopen(spath, "r");
    fl = $fopen(lpath, "w");
    if (fs == 0 || fl == 0) $fatal(1, "TEST FAILED %s: cannot open files", name);
    void'($urandom(1));
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    forever begin
      if ($fscanf(fs, "%s", tok) != 1) begin
        bench_err("stimulus ends without E");
        break;
      end
      if (tok == "E" || give_up) break;
      if (tok == "C") begin
        void'($fscanf(fs, "%s", cname));
        idlecase = (cname == "idle_slices");
      end else if (tok == "L") begin
        void'($fscanf(
            fs,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            f_h,
            f_w,
            f_nin,
            f_kh,
            f_kw,
            f_pt,
            f_pb,
            f_pl,
            f_pr,
            f_nout,
            f_np,
            f_l,
            f_pool,
            f_poolc,
            f_hcv,
            f_wcv,
            f_ho,
            f_wo,
            f_nstr,
            f_khkw
        ));
        repeat (3) @(negedge clk);
        layer_cfg = '0;
        layer_cfg[LC_H_M1+:LC_H_M1_W] = f_h;
        layer_cfg[LC_W_M1+:LC_W_M1_W] = f_w;
        layer_cfg[LC_NIN_M1+:LC_NIN_M1_W] = f_nin;
        layer_cfg[LC_CPG_M1+:LC_CPG_M1_W] = f_nin;
        layer_cfg[LC_CPGL_M1+:LC_CPGL_M1_W] = f_nin;
        layer_cfg[LC_KH_M1+:LC_KH_M1_W] = f_kh;
        layer_cfg[LC_KW_M1+:LC_KW_M1_W] = f_kw;
        layer_cfg[LC_PADT+:LC_PADT_W] = f_pt;
        layer_cfg[LC_PADB+:LC_PADB_W] = f_pb;
        layer_cfg[LC_PADL+:LC_PADL_W] = f_pl;
        layer_cfg[LC_PADR+:LC_PADR_W] = f_pr;
        layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W] = f_nout;
        layer_cfg[LC_NP_M1+:LC_NP_M1_W] = f_np;
        layer_cfg[LC_CLOG2+:LC_CLOG2_W] = f_l;
        layer_cfg[LC_POOL] = f_pool[0];
        layer_cfg[LC_POOLC] = f_poolc[0];
        layer_cfg[LC_HCV_M1+:LC_HCV_M1_W] = f_hcv;
        layer_cfg[LC_WCV_M1+:LC_WCV_M1_W] = f_wcv;
        layer_cfg[LC_HO_M1+:LC_HO_M1_W] = f_ho;
        layer_cfg[LC_WO_M1+:LC_WO_M1_W] = f_wo;
        layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W] = f_nstr;
        layer_cfg[LC_KHKW+:LC_KHKW_W] = f_khkw;
        layer_start = 1'b1;
        @(negedge clk);
        cyc++;
        layer_start = 1'b0;
      end else if (tok == "P") begin
        run_pass();
      end
    end
    $fdisplay(fl, "END");
    $fclose(fl);
    if (errors == 0) $display("bench checks clean %s", name);
    else $display("TEST FAILED %s: %0d bench errors", name, errors);
    $finish;
  end

endmodule
