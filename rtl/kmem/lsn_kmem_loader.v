// ----------------------------------------------------------------------------
// lsn_kmem_loader: loads the kernel-blob part of one kernel pass per
// kp_start: weights into the kernel banks of the slices, biases into PRE;
// CRC-32 of the blob bytes taken; blob format checks.
// Part: ceil(Np'/4) 16-byte bias chunks, then per (c, ky, kx) the tap's weight
//       chunks (INT16: ceil(Np'/8), maps 8t..; INT8: ceil(Np'/16), byte pairs),
//       dense or (WCOMP) segments expanded by lsn_kmem_wexp. Chunk t goes to slice
//       ((t>>1)<<L) | (c mod K), blocks 8*(t&1).., address (c>>L)*kh*kw + ky*kw + kx.
// Handshake: kd valid/ready; beats of another region generation (kd_gen),
//       or beats while no part is loading, are taken and dropped.
// Latency: dense chunk complete in cycle n -> kw_* / bias_* valid in n+1
//       (from flops); the done level of the part's pass rises in n+2 after
//       the last chunk. A 64-bit bus gives half a chunk per beat.
// Done: cur_done (kl_pass_done, the running pass) and nxt_done (the next
//       pass, prefetched); kp_start alone loads the next pass, with
//       pass_start the running one; pass_start alone makes next current.
// CRC:  kl_kernel_crc = zlib CRC-32 of every blob byte used since layer_start.
// Errors: PADB, PADV, PADW, PAST, SHORT found in cycle n: nothing taken or
//       written from n+1, state ERR from n+2, kf_ev / kf_addr in n+4.
// ----------------------------------------------------------------------------
module lsn_kmem_loader #(
    parameter integer LCW    = 409,                     // LC_W of lsn_defs.vh
    parameter integer PCW    = 140,                     // PC_W of lsn_defs.vh
    parameter integer AXI_DW = `LSN_AXI_DW,
    parameter integer C      = `LSN_NUM_SLICES,
    parameter integer KB_AW  = $clog2(`LSN_KB_WORDS),
    parameter integer C_W    = (C > 1) ? $clog2(C) : 1
) (
    input wire clk,
    input wire rst_n,
    // sequencer
    input wire flush,
    // verilator lint_off UNUSEDSIGNAL
    input wire [LCW-1:0] layer_cfg,  // CLUSTER_LOG2, KHKW, NIN_M1, INT8, WCOMP, KBASE, KBYTES
    input wire [PCW-1:0] pass_cfg,  // not used: the kernel pass has its own command
    // verilator lint_on UNUSEDSIGNAL
    input wire layer_start,
    input wire pass_start,
    // kernel-pass command
    input wire kp_start,  // pulse: load the next kernel pass
    input wire [7:0] kp_np_m1,  // Np' - 1 of that pass
    input wire kp_half,  // bank half and bias bank written
    input wire kp_last,  // the layer's last pass
    // kernel stream from rdma
    input wire kd_valid,
    output wire kd_ready,
    input wire [AXI_DW-1:0] kd_data,
    input wire kd_last,
    input wire kd_gen,  // region generation of the beat
    output wire kd_stop,  // pulse: drop the rest of the region
    // kernel-bank write beat to one slice
    output wire kw_valid,
    output wire [C_W-1:0] kw_slice,
    output wire [15:0] kw_be,  // MAC block enables in the slice
    output wire [KB_AW-1:0] kw_addr,
    output wire kw_half,  // bank half written
    output wire [255:0] kw_data,  // word of block i in 16i+15:16i
    // biases to PRE
    output wire bias_valid,
    output wire [7:0] bias_base,  // map of bias 0
    output wire [3:0] bias_be,
    output wire bias_bank,
    output wire [127:0] bias_data,  // four int32
    // status
    output wire kl_pass_done,  // kernel of the running pass loaded
    output wire [31:0] kl_kend,  // blob offset after the bytes taken
    output wire [31:0] kl_kernel_crc,
    output wire kl_idle,
    output wire stall_kernel,
    // blob format error
    output wire kf_ev,
    output wire [39:0] kf_addr
);

  `include "lsn_defs.vh"

  localparam integer CHUNK_W = 128;
  localparam integer HALVES = CHUNK_W / AXI_DW;  // beats per chunk: 1 or 2
  localparam integer BEAT_LSB = $clog2(AXI_DW / 8);
  localparam integer BOFF_W = 32 - BEAT_LSB;  // beat offset in the blob
  localparam integer BASE_W = 16;
  localparam integer BCH_W = 6;  // bias chunks 0..63
  localparam integer WCH_W = 4;  // weight chunks per tap 0..15
  localparam integer TAP_W = LC_KHKW_W;
  localparam integer CH_W = LC_NIN_M1_W;
  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_BIAS = 3'd1;
  localparam [2:0] ST_WGT = 3'd2;
  localparam [2:0] ST_PAD = 3'd3;  // WCOMP: padding after the last segment
  localparam [2:0] ST_DONE = 3'd4;
  localparam [2:0] ST_ERR = 3'd5;

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_kmem_loader: LCW/PCW differ from LC_W/PC_W");
    end
    if (AXI_DW != 64 && AXI_DW != 128) begin : g_bad_dw
      $error("lsn_kmem_loader: AXI_DW must be 64 or 128");
    end
    if (C != LSN_C || KB_AW != LSN_KB_AW) begin : g_bad_c
      $error("lsn_kmem_loader: C or KB_AW differ from the configuration");
    end
  endgenerate

  // ------------------------------------------------------------ layer fields
  wire [ LC_CLOG2_W-1:0] cfg_clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire [  LC_KHKW_W-1:0] cfg_khkw = layer_cfg[LC_KHKW+:LC_KHKW_W];
  wire [LC_NIN_M1_W-1:0] cfg_nin_m1 = layer_cfg[LC_NIN_M1+:LC_NIN_M1_W];
  wire                   cfg_int8 = layer_cfg[LC_INT8];
  wire                   cfg_wcomp = layer_cfg[LC_WCOMP];
  wire [ LC_KBASE_W-1:0] cfg_kbase = layer_cfg[LC_KBASE+:LC_KBASE_W];
  wire [LC_KBYTES_W-1:0] cfg_kbytes = layer_cfg[LC_KBYTES+:LC_KBYTES_W];
  reg  [            2:0] lane_mask;  // K - 1

  always @(*) begin
    case (cfg_clog2)
      2'd0:    lane_mask = 3'd0;
      2'd1:    lane_mask = 3'd1;
      2'd2:    lane_mask = 3'd3;
      default: lane_mask = 3'd7;
    endcase
  end

  // layer constants, registered after layer_start (layer_cfg is stable from
  // then on): the blob bound in beats (KERNEL_BYTES rounded down to 16
  // bytes) and NIN*KH*KW for the expander
  reg              bnd_en_q;  // VERSION 0x02: KERNEL_BYTES bounds the blob
  reg [BOFF_W-1:0] bnd_q;
  reg [      16:0] nk_q;

  always @(posedge clk) begin
    if (layer_start) begin
      bnd_en_q <= (cfg_kbytes != 32'd0);
      bnd_q    <= {cfg_kbytes[31:4], {(4 - BEAT_LSB) {1'b0}}};
      nk_q     <= {1'b0, ({1'b0, cfg_nin_m1} + 11'd1)} * {11'd0, cfg_khkw};
    end
  end

  // ------------------------------------------------------------ state
  reg  [        2:0] st_q;
  reg  [        2:0] st_d;
  reg                half_q;  // low half of a chunk held (64-bit bus)
  reg                gen_q;  // generation of the current region
  reg  [ BOFF_W-1:0] boff_q;  // beats used since layer_start
  reg  [ BOFF_W-1:0] pstart_q;  // beat offset of the part's first byte
  reg                lastb_q;  // the last beat used was kd_last
  reg  [  BCH_W-1:0] bch_q;  // bias chunk
  reg  [  BCH_W-1:0] bch_last_q;
  reg  [  WCH_W-1:0] wch_q;  // weight chunk within a tap
  reg  [  WCH_W-1:0] wch_last_q;
  reg  [  TAP_W-1:0] tap_q;  // ky*kw + kx
  reg  [  TAP_W-1:0] tap_last_q;
  reg  [   CH_W-1:0] ch_q;  // input channel c
  reg  [ BASE_W-1:0] base_q;  // (c >> L) * kh*kw
  reg  [        3:0] bmask_last_q;  // valid biases of the last bias chunk
  reg  [        7:0] wmask_last_q;  // valid blocks of the last chunk of a tap
  reg                half_sel_q;  // kp_half of the part
  reg                last_q;  // kp_last of the part
  reg                wcomp_q;  // the part is compressed
  reg                int8_q;

  reg                err_q;  // a format error was found in the previous cycle
  wire               loading = (st_q == ST_BIAS) || (st_q == ST_WGT) || (st_q == ST_PAD);
  wire               gen_ok = (kd_gen == gen_q);
  wire               bnd_ok = !bnd_en_q || (boff_q < bnd_q);
  wire               ex_room;
  wire               ex_starved;
  // a beat is taken for the dense path without the expander's room (its
  // parse), for the compressed path only with it; once a check failed, only stale beats drop
  wire               use_base = loading && gen_ok && bnd_ok && !lastb_q && !err_q;
  wire               use_ok = use_base && (!wcomp_q || ex_room);
  wire               drop_ok = !gen_ok || (!loading && st_q != ST_ERR && !err_q);
  wire               kd_use = kd_valid && use_ok && !flush && !layer_start;
  wire               dn_use = kd_valid && use_base && !wcomp_q && !flush && !layer_start;

  // dense chunks from the beats
  wire               dn_fire;
  wire [CHUNK_W-1:0] dn_chunk;
  // compressed chunks from the expander
  wire               ex_valid;
  wire               ex_bias;
  wire               ex_pair;
  wire [      255:0] ex_chunk;
  wire               ex_done;
  wire               ex_idle;
  wire               ex_er;
  wire [        1:0] ex_er_kind;
  wire [       23:0] ex_er_wbase;
  wire [        4:0] ex_er_woff;

  generate
    if (HALVES == 1) begin : g_full
      assign dn_fire  = dn_use;
      assign dn_chunk = kd_data;
    end else begin : g_half
      reg [AXI_DW-1:0] low_q;  // low half of the chunk

      always @(posedge clk) begin
        if (dn_use && !half_q) begin
          low_q <= kd_data;
        end
      end

      assign dn_fire  = dn_use && half_q;
      assign dn_chunk = {kd_data, low_q};
    end
  endgenerate

  wire chunk_fire = wcomp_q ? ex_valid : dn_fire;
  // a pair (compressed INT16: chunks t, t+1 of one tap) is one write
  wire pair = wcomp_q && ex_pair;
  wire [255:0] chunk = wcomp_q ? ex_chunk : {128'd0, dn_chunk};
  wire bias_last = (bch_q == bch_last_q);
  // the write ends the tap: its (last) chunk is the tap's last
  wire wch_end = pair ? (wch_q + 1'b1 == wch_last_q) : (wch_q == wch_last_q);
  wire tap_end = (tap_q == tap_last_q);
  wire ch_end = (ch_q == cfg_nin_m1);
  wire lane_end = ((ch_q[2:0] & lane_mask) == lane_mask);
  wire wgt_last = wch_end & tap_end & ch_end;
  wire in_bias = (st_q == ST_BIAS);
  wire in_wgt = (st_q == ST_WGT);

  // format checks: the part needs a beat past the bound or after the
  // region's last beat (PAST: no such beat ever comes, so an overrunning
  // part ends here instead of waiting), the last part ends before
  // KERNEL_BYTES (SHORT), or the expander's padding rules
  wire need_beat = wcomp_q ? ex_starved : (in_bias || in_wgt);
  wire past_err = loading && need_beat && bnd_en_q && (!bnd_ok || lastb_q);
  wire part_end = wcomp_q ? ex_done : (chunk_fire && in_wgt && wgt_last);
  // SHORT compares the part's end (the beat offset after this cycle's beat)
  // with KERNEL_BYTES: both candidates are compared from flops, and the beat
  // taken in this cycle, late in it, only selects one
  wire [BOFF_W-1:0] boff_p1 = boff_q + 1'b1;
  wire kb_at_q = ({boff_q, {BEAT_LSB{1'b0}}} == cfg_kbytes);
  wire kb_at_p1 = ({boff_p1, {BEAT_LSB{1'b0}}} == cfg_kbytes);
  wire short_err = part_end && last_q && bnd_en_q && !(kd_use ? kb_at_p1 : kb_at_q);
  wire fmt_err = (loading && (past_err || (wcomp_q && ex_er))) || short_err;

  // state machine
  // A format error found in cycle n is registered (err_q) and the loader
  // enters ERR from it in n+1: in n+1 it takes no beat, writes nothing and
  // ends no part (all gated by err_q), so the state, the writes and the beat
  // enables do not wait on the checks' logic. The write of cycle n itself is
  // of a step that passed its checks (a failing step's chunk is dropped in
  // the expander).
  always @(*) begin
    st_d = st_q;
    if (flush || layer_start) begin
      st_d = ST_IDLE;
    end else if (st_q == ST_ERR || err_q) begin
      st_d = ST_ERR;
    end else if (kp_start) begin
      st_d = ST_BIAS;
    end else if (part_end && loading) begin
      st_d = ST_DONE;
    end else if (chunk_fire && in_bias && bias_last) begin
      st_d = ST_WGT;
    end else if (chunk_fire && in_wgt && wgt_last) begin
      st_d = ST_PAD;  // compressed: the expander ends the part
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q    <= ST_IDLE;
      half_q  <= 1'b0;
      gen_q   <= 1'b0;
      boff_q  <= {BOFF_W{1'b0}};
      lastb_q <= 1'b0;
    end else begin
      st_q <= st_d;
      if (flush) gen_q <= 1'b0;
      else if (kp_start) gen_q <= ~gen_q;
      if (flush || layer_start) begin
        boff_q <= {BOFF_W{1'b0}};
      end else if (kd_use) begin
        boff_q <= boff_q + 1'b1;
      end
      if (flush || layer_start || kp_start) begin
        half_q  <= 1'b0;
        lastb_q <= 1'b0;
      end else if (kd_use) begin
        half_q  <= (HALVES != 1) ? ~half_q : 1'b0;
        lastb_q <= kd_last;
      end
    end
  end

  // part constants, sampled at kp_start (the command is stable from then on)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bch_last_q   <= {BCH_W{1'b0}};
      wch_last_q   <= {WCH_W{1'b0}};
      tap_last_q   <= {TAP_W{1'b0}};
      bmask_last_q <= 4'd0;
      wmask_last_q <= 8'd0;
      half_sel_q   <= 1'b0;
      last_q       <= 1'b0;
      wcomp_q      <= 1'b0;
      int8_q       <= 1'b0;
      pstart_q     <= {BOFF_W{1'b0}};
    end else if (kp_start) begin
      bch_last_q <= kp_np_m1[2+:BCH_W];
      // INT16 passes have Np' <= 128, so bit 7 is zero
      wch_last_q <= cfg_int8 ? kp_np_m1[4+:WCH_W] : kp_np_m1[3+:WCH_W];
      tap_last_q <= cfg_khkw - 1'b1;
      bmask_last_q <= ~(4'b1110 << kp_np_m1[1:0]);
      wmask_last_q <= cfg_int8 ? ~(8'b1111_1110 << kp_np_m1[3:1]) :
          ~(8'b1111_1110 << kp_np_m1[2:0]);
      half_sel_q <= kp_half;
      last_q <= kp_last;
      wcomp_q <= cfg_wcomp;
      int8_q <= cfg_int8;
      pstart_q <= boff_q;
    end
  end

  // structure counters: bias chunk, then weight chunk / tap / channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bch_q  <= {BCH_W{1'b0}};
      wch_q  <= {WCH_W{1'b0}};
      tap_q  <= {TAP_W{1'b0}};
      ch_q   <= {CH_W{1'b0}};
      base_q <= {BASE_W{1'b0}};
    end else if (kp_start || flush || layer_start) begin
      bch_q  <= {BCH_W{1'b0}};
      wch_q  <= {WCH_W{1'b0}};
      tap_q  <= {TAP_W{1'b0}};
      ch_q   <= {CH_W{1'b0}};
      base_q <= {BASE_W{1'b0}};
    end else if (chunk_fire && in_bias) begin
      bch_q <= bch_q + 1'b1;
    end else if (chunk_fire && in_wgt) begin
      wch_q <= wch_end ? {WCH_W{1'b0}} : wch_q + (pair ? 4'd2 : 4'd1);
      if (wch_end) begin
        tap_q <= tap_end ? {TAP_W{1'b0}} : tap_q + 1'b1;
      end
      if (wch_end && tap_end) begin
        ch_q <= ch_q + 1'b1;
        if (lane_end) begin
          base_q <= base_q + {{(BASE_W - LC_KHKW_W) {1'b0}}, cfg_khkw};
        end
      end
    end
  end

  // ------------------------------------------------------------ expander
  lsn_kmem_wexp #(
      .AXI_DW(AXI_DW)
  ) u_wexp (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush || layer_start),
      .start     (kp_start && cfg_wcomp),
      .int8      (int8_q),
      .bias_n    ({1'b0, kp_np_m1[7:2]} + 7'd1),
      .nk        (nk_q),
      .cpt       ({1'b0, wch_last_q} + 5'd1),
      .bt_room   (ex_room),
      .bt_starved(ex_starved),
      .bt_offer  (kd_valid && wcomp_q),
      .bt_valid  (kd_use && wcomp_q),
      .bt_data   (kd_data),
      .ck_valid  (ex_valid),
      .ck_bias   (ex_bias),
      .ck_pair   (ex_pair),
      .ck_data   (ex_chunk),
      .ex_done   (ex_done),
      .ex_idle   (ex_idle),
      .er_ev     (ex_er),
      .er_kind   (ex_er_kind),
      .er_wbase  (ex_er_wbase),
      .er_woff   (ex_er_woff)
  );

  // the expander's chunk kind follows the same structure as the counters
  wire              unused_ex = ^{ex_bias, ex_er_kind};

  // ------------------------------------------------------------ output stage
  reg               kw_valid_q;
  reg  [   C_W-1:0] kw_slice_q;
  reg  [      15:0] kw_be_q;
  reg  [ KB_AW-1:0] kw_addr_q;
  reg               bias_valid_q;
  reg  [       7:0] bias_base_q;
  reg  [       3:0] bias_be_q;
  reg  [     255:0] chunk_q;
  reg               pair_q;

  wire [       7:0] wmask = wch_end ? wmask_last_q : 8'hFF;
  wire [       3:0] bmask = bias_last ? bmask_last_q : 4'hF;
  // slice and address are below C and KB_WORDS by the descriptor check
  // verilator lint_off UNUSEDSIGNAL
  wire [       7:0] slice_full = {2'b00, wch_q[WCH_W-1:1], 3'b000} >> (3 - cfg_clog2);
  wire [       7:0] slice_sel = slice_full | {5'd0, ch_q[2:0] & lane_mask};
  wire [BASE_W-1:0] addr_full = base_q + {{(BASE_W - TAP_W) {1'b0}}, tap_q};
  // verilator lint_on UNUSEDSIGNAL
  wire              ok_now = chunk_fire & ~flush & ~layer_start & ~err_q & loading;
  wire              wr_now = ok_now & in_wgt;
  wire              bias_now = ok_now & in_bias;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kw_valid_q   <= 1'b0;
      bias_valid_q <= 1'b0;
    end else begin
      kw_valid_q   <= wr_now;
      bias_valid_q <= bias_now;
    end
  end

  always @(posedge clk) begin
    if (wr_now) begin
      kw_slice_q <= slice_sel[C_W-1:0];
      kw_be_q    <= pair ? {wmask, 8'hFF} : wch_q[0] ? {wmask, 8'd0} : {8'd0, wmask};
      pair_q     <= pair;
      kw_addr_q  <= addr_full[KB_AW-1:0];
    end
    if (bias_now) begin
      bias_base_q <= {bch_q, 2'b00};
      bias_be_q   <= bmask;
    end
    if (wr_now || bias_now) begin
      chunk_q <= chunk;
    end
  end

  // ------------------------------------------------------------ done levels
  // The end of a part sets the level of its pass in the cycle after its
  // last write (end_q is the part end registered); kp_start alone loads the
  // next pass, kp_start with pass_start the running one.
  reg  end_q;
  reg  stop_q;
  reg  nxt_q;  // the part loading (or loaded last) is the next pass's
  reg  cur_done_q;
  reg  nxt_done_q;
  wire clr_all = flush || layer_start;
  // SHORT is the one check met with the part's end; the expander's padding
  // error and an end of its part are exclusive, PAST needs a starved parse
  wire end_now = part_end && loading && !short_err && !err_q && !flush && !layer_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q      <= 1'b0;
      stop_q     <= 1'b0;
      nxt_q      <= 1'b0;
      cur_done_q <= 1'b0;
      nxt_done_q <= 1'b0;
    end else if (clr_all) begin
      end_q      <= 1'b0;
      stop_q     <= 1'b0;
      nxt_q      <= 1'b0;
      cur_done_q <= 1'b0;
      nxt_done_q <= 1'b0;
    end else begin
      end_q  <= end_now;
      // a compressed region runs to KERNEL_BYTES: stop the rest of it
      stop_q <= end_now && !(kd_use ? kd_last : lastb_q);
      if (kp_start && pass_start) begin
        nxt_q      <= 1'b0;
        cur_done_q <= 1'b0;
        nxt_done_q <= 1'b0;
      end else if (kp_start) begin
        nxt_q      <= 1'b1;
        nxt_done_q <= 1'b0;
      end else if (pass_start) begin
        nxt_q      <= 1'b0;
        cur_done_q <= nxt_done_q || (end_q && nxt_q);
        nxt_done_q <= 1'b0;
      end else if (end_q) begin
        if (nxt_q) nxt_done_q <= 1'b1;
        else cur_done_q <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ error event
  // Found in cycle n (fmt_now): the kind and the candidates of the address
  // are registered (S1, err_q); S2 adds the expander's word offset in its
  // step and the beat taken with a SHORT end (so that the beat decision does
  // not reach the S1 flops through an add); S3 forms the blob offset (PAST,
  // SHORT: the beat offset; padding checks: the part's first byte + 2 x the
  // word offset); S4 adds KERNEL_BASE; kf_ev in n+4. One add per stage.
  localparam [1:0] KF_EX = 2'd0;
  localparam [1:0] KF_PAST = 2'd1;
  localparam [1:0] KF_SHORT = 2'd2;
  wire              fmt_now = fmt_err && (st_q != ST_ERR) && !err_q && !flush && !layer_start;
  wire              kf_clr = flush || layer_start;
  reg  [       1:0] kf_kind_s1;
  reg  [BOFF_W-1:0] kf_beat_s1;  // the beat offset of the failing cycle
  reg               kf_inc_s1;  // SHORT with a beat taken: the part ends one beat later
  reg  [      23:0] kf_wbase_s1;
  reg  [       4:0] kf_woff_s1;
  reg               kf_s2_q;
  reg  [       1:0] kf_kind_s2;
  reg  [BOFF_W-1:0] kf_beat_s2;
  reg  [      23:0] kf_word_s2;
  reg               kf_s3_q;
  reg  [      31:0] kf_off_s3;
  reg               kf_q;
  reg  [      39:0] kf_addr_q;
  wire [      31:0] pstart_b = {pstart_q, {BEAT_LSB{1'b0}}};
  wire [      31:0] boff_b = {boff_q, {BEAT_LSB{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q   <= 1'b0;
      kf_s2_q <= 1'b0;
      kf_s3_q <= 1'b0;
      kf_q    <= 1'b0;
    end else begin
      err_q   <= fmt_now;
      kf_s2_q <= err_q && !kf_clr;
      kf_s3_q <= kf_s2_q && !kf_clr;
      kf_q    <= kf_s3_q && !kf_clr;
    end
  end

  // the kind and the candidates are captured in every loading cycle (the
  // enable does not wait on the checks) and used with err_q
  always @(posedge clk) begin
    if (loading) begin
      kf_kind_s1  <= short_err ? KF_SHORT : past_err ? KF_PAST : KF_EX;
      kf_beat_s1  <= boff_q;
      kf_inc_s1   <= short_err && kd_use;
      kf_wbase_s1 <= ex_er_wbase;
      kf_woff_s1  <= ex_er_woff;
    end
    if (err_q) begin
      kf_kind_s2 <= kf_kind_s1;
      kf_beat_s2 <= kf_beat_s1 + {{(BOFF_W - 1) {1'b0}}, kf_inc_s1};
      kf_word_s2 <= kf_wbase_s1 + {19'd0, kf_woff_s1};
    end
    if (kf_s2_q) begin
      kf_off_s3 <= (kf_kind_s2 == KF_EX) ? pstart_b + {7'd0, kf_word_s2, 1'b0} :
          {kf_beat_s2, {BEAT_LSB{1'b0}}};
    end
    if (kf_s3_q) begin
      kf_addr_q <= cfg_kbase + {8'd0, kf_off_s3};
    end
  end

  // ------------------------------------------------------------ CRC
  lsn_crc32 #(
      .DATA_W(AXI_DW)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (layer_start),
      .en   (kd_use),
      .data (kd_data),
      .be   ({(AXI_DW / 8) {1'b1}}),
      .crc  (kl_kernel_crc)
  );

  assign kd_ready = use_ok || drop_ok;
  assign kd_stop = stop_q;
  assign kw_valid = kw_valid_q;
  assign kw_slice = kw_slice_q;
  assign kw_be = kw_be_q;
  assign kw_addr = kw_addr_q;
  assign kw_half = half_sel_q;
  assign kw_data = pair_q ? chunk_q : {chunk_q[127:0], chunk_q[127:0]};
  assign bias_valid = bias_valid_q;
  assign bias_base = bias_base_q;
  assign bias_be = bias_be_q;
  assign bias_bank = half_sel_q;
  assign bias_data = chunk_q[127:0];
  assign kl_pass_done = cur_done_q;
  assign kl_kend = boff_b;
  assign kf_ev = kf_q;
  assign kf_addr = kf_addr_q;
  assign kl_idle      = ((st_q == ST_IDLE) | (st_q == ST_DONE) | (st_q == ST_ERR)) & ~kw_valid_q &
      ~bias_valid_q & ~end_q & ~stop_q & ex_idle & ~err_q & ~kf_s2_q & ~kf_s3_q & ~kf_q;
  assign stall_kernel = loading & ~kd_valid;

endmodule
