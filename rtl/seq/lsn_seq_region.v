// ----------------------------------------------------------------------------
// lsn_seq_region: region-end checks of descriptor validation.
//
// Checks that the input groups (NGRP x IN_GROUP_STRIDE from IN_BASE), the
// kernel blob (KBLOB bytes, or KERNEL_BYTES with ksz_v2, from KERNEL_BASE)
// and the output passes (NPASS x OUT_GROUP_STRIDE from OUT_BASE) end at or
// below 2^40 (descriptor page, rules IN_REGION, KERNEL_REGION or
// KBYTES_REGION, OUT_REGION). NPASS - 1 and the last
// pass's map count come from a shift-and-subtract loop on NOUT - 1 and NP,
// one quotient bit per cycle (no divider); KBLOB from the closed form of the
// descriptor page. Each stage holds at most one multiply, one 32-bit add or
// one compare; 40-bit sums take two stages.
// Latency: start in cycle S (inputs stable from S until done), done high for
// one cycle in S + 19 with in_bad / kb_bad / out_bad valid until the next
// start.
// Handshakes: none (start pulse, done pulse).
// ----------------------------------------------------------------------------
module lsn_seq_region (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    // fields of the validated descriptor (stable from start to done)
    input  wire [ 9:0] nout_m1,
    input  wire [ 7:0] np_m1,     // up to 255 (INT8, VERSION 0x02)
    input  wire [ 9:0] nin_m1,
    input  wire [ 5:0] khkw,      // KH*KW
    input  wire [ 2:0] ngrp_m1,
    input  wire [39:0] in_base,
    input  wire [31:0] in_str,
    input  wire [39:0] kbase,
    input  wire [31:0] kbytes,    // KERNEL_BYTES
    input  wire        ksz_v2,    // VERSION 0x02: the kernel region is KERNEL_BYTES
    input  wire [39:0] out_base,
    input  wire [31:0] out_str,
    // result
    output wire        done,      // one cycle
    output reg         in_bad,    // IN_BASE + NGRP*IN_GROUP_STRIDE > 2^40
    output reg         kb_bad,    // KERNEL_BASE + KBLOB (or KERNEL_BYTES) > 2^40
    output reg         out_bad    // OUT_BASE + NPASS*OUT_GROUP_STRIDE > 2^40
);

  // ------------------------------------------------------------ step counter
  // Step 0: idle. Steps 1..10: quotient bits 9..0 (and the input region in
  // parallel). Steps 11..18: pass products, kernel blob, output and kernel
  // regions. Step 19: done.
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_DIV_LAST = 5'd10;
  localparam [4:0] ST_DONE = 5'd19;

  reg [4:0] step_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_q <= ST_IDLE;
    else if (start) step_q <= 5'd1;
    else if (step_q == ST_DONE) step_q <= ST_IDLE;
    else if (step_q != ST_IDLE) step_q <= step_q + 5'd1;
  end
  assign done = (step_q == ST_DONE);

  wire s1 = (step_q == 5'd1);
  wire s2 = (step_q == 5'd2);
  wire s3 = (step_q == 5'd3);
  wire s4 = (step_q == 5'd4);
  wire s5 = (step_q == 5'd5);
  wire s11 = (step_q == 5'd11);
  wire s12 = (step_q == 5'd12);
  wire s13 = (step_q == 5'd13);
  wire s14 = (step_q == 5'd14);
  wire s15 = (step_q == 5'd15);
  wire s16 = (step_q == 5'd16);
  wire s17 = (step_q == 5'd17);
  wire s18 = (step_q == 5'd18);
  wire in_div = (step_q != ST_IDLE) && (step_q <= ST_DIV_LAST);

  // X > 2^40 for a sum X of 44 bits: a bit above 40 set, or bit 40 with any
  // lower bit
  function past_limit;
    input [43:0] x;
    begin
      past_limit = (|x[43:41]) || (x[40] && (|x[39:0]));
    end
  endfunction

  // ------------------------------------------------------------ quotient loop
  // (NOUT-1) = Q*NP + R: trial NP << k for k = 9..0; R < NP <= 256.
  reg  [ 9:0] q_q;  // Q = NPASS - 1
  reg  [ 9:0] rem_q;  // remainder, R when the loop ends
  wire [ 3:0] kbit = 4'd10 - step_q[3:0];  // 9..0 in steps 1..10
  wire [17:0] trial = {9'd0, {1'b0, np_m1} + 9'd1} << kbit;
  wire [17:0] rem18 = {8'd0, rem_q};
  wire        take = (rem18 >= trial);

  always @(posedge clk) begin
    if (start) begin
      rem_q <= nout_m1;
      q_q   <= 10'd0;
    end else if (in_div) begin
      if (take) rem_q <= rem_q - trial[9:0];
      q_q[kbit] <= take;
    end
  end

  // ------------------------------------------------------------ input region
  // Steps 1..5, during the quotient loop (its inputs do not depend on it).
  reg [ 3:0] ngrp_q;  // NGRP, 1..8
  reg [34:0] isize_q;  // NGRP*IN_GROUP_STRIDE
  reg [32:0] ilo_q;  // low 32 bits of IN_BASE + size, with carry
  reg [43:0] iend_q;
  always @(posedge clk) begin
    if (s1) ngrp_q <= {1'b0, ngrp_m1} + 4'd1;
    if (s2) isize_q <= {31'd0, ngrp_q} * {3'd0, in_str};
    if (s3) ilo_q <= {1'b0, in_base[31:0]} + {1'b0, isize_q[31:0]};
    if (s4) begin
      iend_q[31:0]  <= ilo_q[31:0];
      iend_q[43:32] <= {4'd0, in_base[39:32]} + {9'd0, isize_q[34:32]} + {11'd0, ilo_q[32]};
    end
  end

  // ------------------------------------------------------------ pass counts
  // Also during the loop: NIN, ceil(NP/4), ceil(NP/8) and NIN*KH*KW. KBLOB
  // is the INT16 blob of a VERSION 0x01 descriptor (NP <= 128, NP-1 bit 7
  // zero); for VERSION 0x02 the kernel region is KERNEL_BYTES instead.
  reg [10:0] nin_q;
  reg [ 5:0] bq_q;  // ceil(NP/4), 1..32
  reg [ 4:0] rq_q;  // ceil(NP/8), 1..16
  reg [15:0] ninkk_q;  // NIN*KH*KW <= 1,024*49
  always @(posedge clk) begin
    if (s1) begin
      nin_q <= {1'b0, nin_m1} + 11'd1;
      bq_q  <= {1'b0, np_m1[6:2]} + 6'd1;
      rq_q  <= {1'b0, np_m1[6:3]} + 5'd1;
    end
    if (s5) ninkk_q <= {5'd0, nin_q} * {10'd0, khkw};
  end
  // R < NP <= 256 when the loop ends: bits 9:8 of the remainder are zero;
  // KBLOB reads R and NP-1 below bit 7 (VERSION 0x01: R < NP <= 128)
  wire unused_rem = ^{rem_q[9:7], np_m1[7]};

  // ------------------------------------------------------------ products after the loop
  reg [10:0] npass_q;  // Q + 1
  reg [5:0] bl_q;  // ceil(NPL/4) = (R >> 2) + 1
  reg [4:0] rl_q;  // ceil(NPL/8) = (R >> 3) + 1
  reg [15:0] bsp_q;  // Q*ceil(NP/4)
  reg [14:0] rsp_q;  // Q*ceil(NP/8)
  reg [26:0] olo_q;  // NPASS*OUT_GROUP_STRIDE[15:0]
  reg [26:0] ohi_q;  // NPASS*OUT_GROUP_STRIDE[31:16]
  reg [16:0] bsum_q;  // bias rows of all passes (16 bytes each)
  reg [15:0] rsum_q;  // weight-row beats per (c, ky, kx), all passes
  reg [43:0] osize_q;
  reg [31:0] wrow_q;  // NIN*KH*KW*rsum
  reg [32:0] oelo_q;
  reg [31:0] kb16_q;  // KBLOB / 16 (below 2^27 for a descriptor that passed rules 1-36)
  reg [43:0] oend_q;
  reg [32:0] kelo_q;
  reg [43:0] kend_q;
  wire [35:0] kblob = {kb16_q[31:0], 4'd0};
  wire [35:0] ksize = ksz_v2 ? {4'd0, kbytes} : kblob;  // inputs stable from start

  always @(posedge clk) begin
    if (s11) begin
      npass_q <= {1'b0, q_q} + 11'd1;
      bl_q    <= {1'b0, rem_q[6:2]} + 6'd1;
      rl_q    <= {1'b0, rem_q[6:3]} + 5'd1;
    end
    if (s12) begin
      bsp_q <= {6'd0, q_q} * {10'd0, bq_q};
      rsp_q <= {5'd0, q_q} * {10'd0, rq_q};
      olo_q <= {16'd0, npass_q} * {11'd0, out_str[15:0]};
      ohi_q <= {16'd0, npass_q} * {11'd0, out_str[31:16]};
    end
    if (s13) begin
      bsum_q  <= {1'b0, bsp_q} + {11'd0, bl_q};
      rsum_q  <= {1'b0, rsp_q} + {11'd0, rl_q};
      osize_q <= {1'b0, {ohi_q} + {16'd0, olo_q[26:16]}, olo_q[15:0]};
    end
    if (s14) begin
      wrow_q <= {16'd0, ninkk_q} * {16'd0, rsum_q};
      oelo_q <= {1'b0, out_base[31:0]} + {1'b0, osize_q[31:0]};
    end
    if (s15) begin
      kb16_q        <= wrow_q + {15'd0, bsum_q};
      oend_q[31:0]  <= oelo_q[31:0];
      oend_q[43:32] <= {4'd0, out_base[39:32]} + osize_q[43:32] + {11'd0, oelo_q[32]};
    end
    if (s16) kelo_q <= {1'b0, kbase[31:0]} + {1'b0, ksize[31:0]};
    if (s17) begin
      kend_q[31:0]  <= kelo_q[31:0];
      kend_q[43:32] <= {4'd0, kbase[39:32]} + {8'd0, ksize[35:32]} + {11'd0, kelo_q[32]};
    end
  end

  // ------------------------------------------------------------ results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_bad  <= 1'b0;
      kb_bad  <= 1'b0;
      out_bad <= 1'b0;
    end else begin
      if (start) begin
        in_bad  <= 1'b0;
        kb_bad  <= 1'b0;
        out_bad <= 1'b0;
      end
      if (s5) in_bad <= past_limit(iend_q);
      if (s16) out_bad <= past_limit(oend_q);
      if (s18) kb_bad <= past_limit(kend_q);
    end
  end

endmodule
