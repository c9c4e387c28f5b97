// ----------------------------------------------------------------------------
// lsn_seq_kpass: kernel-pass sequence of the layer sequencer (next-pass
// kernel prefetch) and the PC_KHALF bit of pass_cfg.
//
// Kernel pass k loads the blob part of pass k. u_kpass (an lsn_seq_pass)
// gives its dense Np'-1, LAST, KOFF and KBYTES; the command registers
// (kp_*) hold the region, the pass, its half and LAST from kp_go until the
// next one. PF = ceil(NIN/K)*KH*KW <= KB_WORDS/2: pass p reads half p & 1
// and kernel pass p+1 starts while pass p runs, once the kernel of pass p is
// loaded; without PF each kernel pass starts with its pass_start.
// Region: dense: (KOFF, KBYTES), KBYTES cut at KERNEL_BYTES - KOFF for a
// VERSION 0x02 descriptor; WCOMP: (0 or kl_kend, KERNEL_BYTES - offset).
// Latency: init -> PF after 3 cycles; the region pipeline takes 3 cycles
// with stable inputs (kp_rdy); kp_go is a decode for the caller's flops.
// Every output is a register except kp_go and kp_rdy.
// ----------------------------------------------------------------------------
module lsn_seq_kpass #(
    parameter integer KB_WORDS = `LSN_KB_WORDS,
    parameter integer LCW      = 409,            // LC_W of lsn_defs.vh
    parameter integer PCW      = 140,            // PC_W of lsn_defs.vh
    parameter integer PREFETCH = 1               // 0: every kernel pass with its pass_start
) (
    input  wire           clk,
    input  wire           rst_n,
    // chain FSM
    input  wire           init,       // layer start (LSTART)
    input  wire           clear,      // flush
    input  wire           in_setup,   // PSET or FENCE: the next pass is being set up
    input  wire           pstart_d,   // the next state is PSTART
    input  wire           in_prun,    // PRUN
    input  wire           prun_stay,  // PRUN, staying in PRUN (no end, abort or error)
    input  wire           pass_adv,   // pass advance (PRUN of a pass that was not the last)
    input  wire           pc_last,    // the running pass is the last
    input  wire           kl_done,    // kernel of the running pass loaded (after the blank)
    input  wire [   31:0] kl_kend,    // loader: blob offset after its last part
    // verilator lint_off UNUSEDSIGNAL
    input  wire [LCW-1:0] layer_cfg,  // NIN, KHKW, CLUSTER_LOG2, WCOMP, KBYTES
    // verilator lint_on UNUSEDSIGNAL
    // kernel-pass command
    output wire           kp_rdy,     // a kernel pass can start with pass_start
    output wire           kp_go,      // decode: kp_start in the next cycle
    output reg  [   31:0] kp_koff,
    output reg  [   31:0] kp_kbytes,
    output reg  [    7:0] kp_np_m1,
    output reg            kp_half,
    output reg            kp_last,
    // the half of the running pass
    output reg            khalf
);
  `include "lsn_defs.vh"

  localparam integer HALF_WORDS = KB_WORDS / 2;
  localparam [16:0] HALF_W17 = HALF_WORDS[16:0];

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_seq_kpass: LCW/PCW differ from LC_W/PC_W");
    end
    if (PREFETCH != 0 && PREFETCH != 1) begin : g_bad_pf
      $error("lsn_seq_kpass: PREFETCH must be 0 or 1");
    end
    if (KB_WORDS != LSN_KB_WORDS || KB_WORDS > 65536) begin : g_bad_kb
      $error("lsn_seq_kpass: KB_WORDS differs from the configuration");
    end
  endgenerate

  wire [ 9:0] nin_m1 = layer_cfg[LC_NIN_M1+:LC_NIN_M1_W];
  wire [ 5:0] khkw = layer_cfg[LC_KHKW+:LC_KHKW_W];
  wire [ 1:0] clog2 = layer_cfg[LC_CLOG2+:LC_CLOG2_W];
  wire        wcomp = layer_cfg[LC_WCOMP];
  wire [31:0] kbytes = layer_cfg[LC_KBYTES+:LC_KBYTES_W];
  wire        v2 = (kbytes != 32'd0);

  // ------------------------------------------------------------ PF
  reg  [ 2:0] pf_st_q;
  reg  [10:0] pf_q_q;  // ceil(NIN/K)
  reg  [16:0] pf_cap_q;  // ceil(NIN/K)*KH*KW
  reg         pf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pf_st_q <= 3'd0;
    else pf_st_q <= {pf_st_q[1:0], init};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_q <= 1'b0;
    end else if (init || clear) begin
      pf_q <= 1'b0;
    end else if (pf_st_q[2]) begin
      pf_q <= (PREFETCH != 0) && (pf_cap_q <= HALF_W17);
    end
  end

  always @(posedge clk) begin
    if (pf_st_q[0]) pf_q_q <= {1'b0, nin_m1 >> clog2} + 11'd1;
    if (pf_st_q[1]) pf_cap_q <= {6'd0, pf_q_q} * {11'd0, khkw};
  end

  // ------------------------------------------------------------ kernel-pass sizes
  reg            kp_q;  // kp_start (the cycle after kp_go)
  wire           kready;
  wire [PCW-1:0] kcfg;

  lsn_seq_pass #(
      .LCW(LCW),
      .PCW(PCW)
  ) u_kpass (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .advance     (kp_q && !kp_last),
      .ready       (kready),
      .layer_cfg   (layer_cfg),
      .trk_resident(1'b0),
      .pass_cfg    (kcfg)
  );

  wire [9:0] k_idx = kcfg[PC_IDX+:PC_IDX_W];
  wire [7:0] k_np_m1 = kcfg[PC_NP_M1+:PC_NP_M1_W];
  wire [31:0] k_koff = kcfg[PC_KOFF+:PC_KOFF_W];
  wire [31:0] k_kbytes = kcfg[PC_KBYTES+:PC_KBYTES_W];
  wire k_last = kcfg[PC_LAST];
  wire k_first = kcfg[PC_FIRST];
  // u_kpass's other fields (output size and base, residency) are the pass's
  wire        unused_k = ^{kcfg[PC_OSEG+:PC_OSEG_W], kcfg[PC_OUT_BASE+:PC_OUT_BASE_W],
                           kcfg[PC_RESID], kcfg[PC_KHALF], k_idx[9:1]};

  // ------------------------------------------------------------ region pipeline
  // Inputs are stable: sizes ready, and the offset known (kernel pass 0, or
  // the previous kernel pass is loaded: during a pass's set-up, or in PRUN
  // with the running pass's kernel loaded). Three stages: offset, rest of
  // the blob, region bytes.
  reg ahead_q;  // the next pass's kernel pass has started
  wire rg_in = kready && !kp_q && !ahead_q && (k_first || in_setup || (in_prun && kl_done));
  reg [2:0] rg_v_q;
  reg [31:0] rg_off_q;
  reg [31:0] rg_dense_q;
  reg [32:0] rg_rest_q;  // KERNEL_BYTES - offset, signed
  reg [31:0] rg_bytes_q;
  wire rg_ok = rg_v_q[2] && rg_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_v_q <= 3'd0;
    end else if (init || clear || !rg_in) begin
      rg_v_q <= 3'd0;
    end else begin
      rg_v_q <= {rg_v_q[1:0], 1'b1};
    end
  end

  wire [31:0] off_sel = !wcomp ? k_koff : k_first ? 32'd0 : kl_kend;

  always @(posedge clk) begin
    if (rg_in) begin
      rg_off_q   <= off_sel;
      rg_dense_q <= k_kbytes;
      rg_rest_q  <= {1'b0, kbytes} - {1'b0, rg_off_q};
      if (wcomp) begin
        rg_bytes_q <= rg_rest_q[32] ? 32'd0 : rg_rest_q[31:0];
      end else if (v2 && (rg_rest_q[32] || (rg_rest_q[31:0] < rg_dense_q))) begin
        rg_bytes_q <= rg_rest_q[32] ? 32'd0 : rg_rest_q[31:0];
      end else begin
        rg_bytes_q <= rg_dense_q;
      end
    end
  end

  // ------------------------------------------------------------ start decision
  // With pass_start: the running pass's kernel was not prefetched. In PRUN:
  // the next pass's kernel, with PF, once this pass's kernel is loaded.
  wire go_ps = pstart_d && !ahead_q && rg_ok;
  wire go_pf = prun_stay && pf_q && !pc_last && !ahead_q && kl_done && rg_ok;

  assign kp_go  = (go_ps || go_pf) && !clear && !init;
  assign kp_rdy = ahead_q || rg_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp_q    <= 1'b0;
      ahead_q <= 1'b0;
      khalf   <= 1'b0;
    end else if (init || clear) begin
      kp_q    <= 1'b0;
      ahead_q <= 1'b0;
      khalf   <= 1'b0;
    end else begin
      kp_q <= kp_go;
      if (go_pf) ahead_q <= 1'b1;
      else if (pstart_d) ahead_q <= 1'b0;
      // PC_KHALF of the next pass
      if (pass_adv) khalf <= pf_q && !khalf;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp_koff   <= 32'd0;
      kp_kbytes <= 32'd0;
      kp_np_m1  <= 8'd0;
      kp_half   <= 1'b0;
      kp_last   <= 1'b0;
    end else if (kp_go) begin
      kp_koff   <= rg_off_q;
      kp_kbytes <= rg_bytes_q;
      kp_np_m1  <= k_np_m1;
      kp_half   <= pf_q && k_idx[0];
      kp_last   <= k_last;
    end
  end

endmodule
