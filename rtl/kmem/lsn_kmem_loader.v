// ----------------------------------------------------------------------------
// lsn_kmem_loader: parses the kernel blob of one pass and writes weights into
// the kernel banks of the slices and biases into PRE; CRC-32 of the blob.
//
// Blob: ceil(Np'/4) 16-byte bias chunks (int32), then per (c, ky, kx), c
//       outer, kx inner, ceil(Np'/8) 16-byte weight chunks (int16, map
//       fastest). Chunk t of (c, ky, kx) goes to slice ((t>>1)<<L) | (c mod K),
//       blocks 8*(t&1).., address (c>>L)*kh*kw + ky*kw + kx (counters).
// Handshake: kd valid/ready; kd_ready is a register, high while loading (one
//       beat per cycle, no back-pressure from the banks).
// Latency: chunk complete in cycle n -> kw_* / bias_* valid in n+1 (from
//       flops); kl_pass_done (level, cleared by pass_start) in n+2 after the
//       last beat. A 64-bit bus gives half a chunk per beat, low half first.
// CRC:  kl_kernel_crc = zlib CRC-32 of every blob byte since layer_start.
// ----------------------------------------------------------------------------
module lsn_kmem_loader #(
    parameter integer LCW    = 409,                     // LC_W of lsn_defs.vh
    parameter integer PCW    = 140,                     // PC_W of lsn_defs.vh
    parameter integer AXI_DW = `LSN_AXI_DW,
    parameter integer C      = `LSN_NUM_SLICES,
    parameter integer KB_AW  = $clog2(`LSN_KB_WORDS),
    parameter integer C_W    = (C > 1) ? $clog2(C) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    // sequencer
    input  wire              flush,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   LCW-1:0] layer_cfg,      // CLUSTER_LOG2, KHKW, NIN_M1
    input  wire [   PCW-1:0] pass_cfg,       // NP_M1, KBYTES
    // verilator lint_on UNUSEDSIGNAL
    input  wire              layer_start,
    input  wire              pass_start,
    // kernel stream from rdma
    input  wire              kd_valid,
    output wire              kd_ready,
    input  wire [AXI_DW-1:0] kd_data,
    // verilator lint_off UNUSEDSIGNAL
    input  wire              kd_last,        // the beat count ends the pass; checker only
    // verilator lint_on UNUSEDSIGNAL
    // kernel-bank write beat to one slice
    output wire              kw_valid,
    output wire [   C_W-1:0] kw_slice,
    output wire [      15:0] kw_be,          // MAC block enables in the slice
    output wire [ KB_AW-1:0] kw_addr,
    output wire [     255:0] kw_data,        // weight of block i in 16i+15:16i
    // biases to PRE
    output wire              bias_valid,
    output wire [       6:0] bias_base,      // map of bias 0
    output wire [       3:0] bias_be,
    output wire [     127:0] bias_data,      // four int32
    // status
    output wire              kl_pass_done,
    output wire [      31:0] kl_kernel_crc,
    output wire              kl_idle,
    output wire              stall_kernel
);

  `include "lsn_defs.vh"

  localparam integer CHUNK_W = 128;
  localparam integer HALVES = CHUNK_W / AXI_DW;  // beats per chunk: 1 or 2
  localparam integer BEAT_LSB = $clog2(AXI_DW / 8);
  localparam integer BEAT_CNT_W = 32 - BEAT_LSB;
  localparam integer BASE_W = 16;
  localparam integer BCH_W = 5;  // bias chunks 0..31
  localparam integer WCH_W = 4;  // weight chunks per tap 0..15
  localparam integer TAP_W = LC_KHKW_W;
  localparam integer CH_W = LC_NIN_M1_W;
  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_BIAS = 3'd1;
  localparam [2:0] ST_WGT = 3'd2;
  localparam [2:0] ST_TAIL = 3'd3;  // bytes past the structure
  localparam [2:0] ST_DONE = 3'd4;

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
  // bit 7 of Np' - 1: INT8 passes only (up to 2*M/K maps)
  wire [            6:0] cfg_np_m1 = pass_cfg[PC_NP_M1+:7];
  wire [ BEAT_CNT_W-1:0] cfg_beats = pass_cfg[PC_KBYTES+BEAT_LSB+:BEAT_CNT_W];
  reg  [            2:0] lane_mask;  // K - 1

  always @(*) begin
    case (cfg_clog2)
      2'd0:    lane_mask = 3'd0;
      2'd1:    lane_mask = 3'd1;
      2'd2:    lane_mask = 3'd3;
      default: lane_mask = 3'd7;
    endcase
  end

  // ------------------------------------------------------------ state
  reg  [           2:0] st_q;
  reg  [           2:0] st_d;
  reg  [BEAT_CNT_W-1:0] beats_q;  // beats left in the pass
  reg                   half_q;  // low half of a chunk held (64-bit bus)
  reg  [     BCH_W-1:0] bch_q;  // bias chunk
  reg  [     BCH_W-1:0] bch_last_q;
  reg  [     WCH_W-1:0] wch_q;  // weight chunk within a tap
  reg  [     WCH_W-1:0] wch_last_q;
  reg  [     TAP_W-1:0] tap_q;  // ky*kw + kx
  reg  [     TAP_W-1:0] tap_last_q;
  reg  [      CH_W-1:0] ch_q;  // input channel c
  reg  [    BASE_W-1:0] base_q;  // (c >> L) * kh*kw
  reg  [           3:0] bmask_last_q;  // valid biases of the last bias chunk
  reg  [           7:0] wmask_last_q;  // valid weights of the last chunk
  reg                   last_beat_q;  // the last beat was taken last cycle
  reg                   done_q;

  wire                  kd_fire = kd_valid & kd_ready;
  wire                  beat_last = (beats_q == {{(BEAT_CNT_W - 1) {1'b0}}, 1'b1});
  wire                  chunk_fire;
  wire [   CHUNK_W-1:0] chunk;
  wire                  bias_last = (bch_q == bch_last_q);
  wire                  wch_end = (wch_q == wch_last_q);
  wire                  tap_end = (tap_q == tap_last_q);
  wire                  ch_end = (ch_q == cfg_nin_m1);
  wire                  lane_end = ((ch_q[2:0] & lane_mask) == lane_mask);
  wire                  wgt_last = wch_end & tap_end & ch_end;

  generate
    if (HALVES == 1) begin : g_full
      assign chunk_fire = kd_fire;
      assign chunk      = kd_data;
    end else begin : g_half
      reg [AXI_DW-1:0] low_q;  // low half of the chunk

      always @(posedge clk) begin
        if (kd_fire && !half_q) begin
          low_q <= kd_data;
        end
      end

      assign chunk_fire = kd_fire & half_q;
      assign chunk      = {kd_data, low_q};
    end
  endgenerate

  // state machine
  always @(*) begin
    st_d = st_q;
    if (flush || layer_start) begin
      st_d = ST_IDLE;
    end else if (pass_start) begin
      st_d = ST_BIAS;
    end else if (kd_fire && beat_last) begin
      st_d = ST_DONE;
    end else if (chunk_fire && st_q == ST_BIAS && bias_last) begin
      st_d = ST_WGT;
    end else if (chunk_fire && st_q == ST_WGT && wgt_last) begin
      st_d = ST_TAIL;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q        <= ST_IDLE;
      half_q      <= 1'b0;
      last_beat_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      st_q        <= st_d;
      last_beat_q <= kd_fire & beat_last & ~flush & ~layer_start & ~pass_start;
      if (flush || layer_start || pass_start) begin
        half_q <= 1'b0;
        done_q <= 1'b0;
      end else begin
        if (kd_fire && HALVES != 1) begin
          half_q <= ~half_q;
        end
        if (last_beat_q) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // pass constants, sampled at pass_start (cfg is stable from then on)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q      <= {BEAT_CNT_W{1'b0}};
      bch_last_q   <= {BCH_W{1'b0}};
      wch_last_q   <= {WCH_W{1'b0}};
      tap_last_q   <= {TAP_W{1'b0}};
      bmask_last_q <= 4'd0;
      wmask_last_q <= 8'd0;
    end else if (pass_start) begin
      beats_q      <= cfg_beats;
      bch_last_q   <= cfg_np_m1[2+:BCH_W];  // INT16 passes: Np' <= 128
      wch_last_q   <= cfg_np_m1[3+:WCH_W];
      tap_last_q   <= cfg_khkw - 1'b1;
      bmask_last_q <= ~(4'b1110 << cfg_np_m1[1:0]);
      wmask_last_q <= ~(8'b1111_1110 << cfg_np_m1[2:0]);
    end else if (kd_fire) begin
      beats_q <= beats_q - 1'b1;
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
    end else if (pass_start || flush || layer_start) begin
      bch_q  <= {BCH_W{1'b0}};
      wch_q  <= {WCH_W{1'b0}};
      tap_q  <= {TAP_W{1'b0}};
      ch_q   <= {CH_W{1'b0}};
      base_q <= {BASE_W{1'b0}};
    end else if (chunk_fire && st_q == ST_BIAS) begin
      bch_q <= bch_q + 1'b1;
    end else if (chunk_fire && st_q == ST_WGT) begin
      wch_q <= wch_end ? {WCH_W{1'b0}} : wch_q + 1'b1;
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

  // ------------------------------------------------------------ output stage
  reg                kw_valid_q;
  reg  [    C_W-1:0] kw_slice_q;
  reg  [       15:0] kw_be_q;
  reg  [  KB_AW-1:0] kw_addr_q;
  reg                bias_valid_q;
  reg  [        6:0] bias_base_q;
  reg  [        3:0] bias_be_q;
  reg  [CHUNK_W-1:0] chunk_q;

  wire [        7:0] wmask = wch_end ? wmask_last_q : 8'hFF;
  wire [        3:0] bmask = bias_last ? bmask_last_q : 4'hF;
  // slice and address are below C and KB_WORDS by the descriptor check
  // verilator lint_off UNUSEDSIGNAL
  wire [        7:0] slice_full = {2'b00, wch_q[WCH_W-1:1], 3'b000} >> (3 - cfg_clog2);
  wire [        7:0] slice_sel = slice_full | {5'd0, ch_q[2:0] & lane_mask};
  wire [ BASE_W-1:0] addr_full = base_q + {{(BASE_W - TAP_W) {1'b0}}, tap_q};
  // verilator lint_on UNUSEDSIGNAL
  wire               wr_now = chunk_fire & (st_q == ST_WGT) & ~flush & ~layer_start;
  wire               bias_now = chunk_fire & (st_q == ST_BIAS) & ~flush & ~layer_start;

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
      kw_be_q    <= wch_q[0] ? {wmask, 8'd0} : {8'd0, wmask};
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

  // ------------------------------------------------------------ CRC
  lsn_crc32 #(
      .DATA_W(AXI_DW)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (layer_start),
      .en   (kd_fire),
      .data (kd_data),
      .be   ({(AXI_DW / 8) {1'b1}}),
      .crc  (kl_kernel_crc)
  );

  assign kd_ready = (st_q == ST_BIAS) | (st_q == ST_WGT) | (st_q == ST_TAIL);
  assign kw_valid = kw_valid_q;
  assign kw_slice = kw_slice_q;
  assign kw_be = kw_be_q;
  assign kw_addr = kw_addr_q;
  assign kw_data = {chunk_q, chunk_q};
  assign bias_valid = bias_valid_q;
  assign bias_base = bias_base_q;
  assign bias_be = bias_be_q;
  assign bias_data = chunk_q;
  assign kl_pass_done = done_q;
  assign kl_idle      = ((st_q == ST_IDLE) | (st_q == ST_DONE)) & ~kw_valid_q &
      ~bias_valid_q & ~last_beat_q;
  assign stall_kernel = kd_ready & ~kd_valid;

endmodule
