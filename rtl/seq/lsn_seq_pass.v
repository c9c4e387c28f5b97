// ----------------------------------------------------------------------------
// lsn_seq_pass: pass loop of the layer sequencer; drives pass_cfg.
//
// init (layer start) sets pass 0; advance moves to the next pass. Either one
// starts the setup steps P1..P6, one cycle each; ready is high from the
// cycle after P6 until the next init or advance. Per pass: Np' = min(NP,
// NOUT - p*NP), LAST, OSEG = ceil(Np'*WO/16), KBYTES = ceil(Np'/4)*16 +
// NIN*KH*KW*ceil(Np'/R)*16 (R = 8 INT16, 16 INT8: the dense blob, also for
// WCOMP), KOFF accumulated, OUT_BASE + p*OUT_GROUP_STRIDE (low 32 bits with
// carry at advance, bits 39:32 in P1), RESID = p != 0 and trk_resident.
// Multiplies are at most 10x10 bits, each in its own step.
// Every pass_cfg bit is a register output with no logic after it (FIRST has
// its own flop); the registers change only at init, advance and in setup.
// ----------------------------------------------------------------------------
module lsn_seq_pass #(
    parameter integer LCW = 409,  // LC_W of lsn_defs.vh
    parameter integer PCW = 140   // PC_W of lsn_defs.vh
) (
    input  wire           clk,
    input  wire           rst_n,
    // control from the chain FSM
    input  wire           init,          // layer start: set up pass 0
    input  wire           advance,       // pass done: set up the next pass
    output wire           ready,         // pass_cfg complete
    // layer fields
    // verilator lint_off UNUSEDSIGNAL
    input  wire [LCW-1:0] layer_cfg,     // the pass loop uses a few fields
    // verilator lint_on UNUSEDSIGNAL
    input  wire           trk_resident,
    // pass configuration
    output wire [PCW-1:0] pass_cfg
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_seq_pass: LCW/PCW differ from LC_W/PC_W");
    end
    if (PC_OSEG_W != 14 || PC_NP_M1_W != 8) begin : g_bad_fields
      $error("lsn_seq_pass: PC_OSEG_W must be 14 and PC_NP_M1_W 8 (INT8 passes)");
    end
  endgenerate

  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_1 = 3'd1;
  localparam [2:0] P_2 = 3'd2;
  localparam [2:0] P_3 = 3'd3;
  localparam [2:0] P_4 = 3'd4;
  localparam [2:0] P_5 = 3'd5;
  localparam [2:0] P_6 = 3'd6;
  localparam [2:0] P_RDY = 3'd7;

  wire [ 9:0] nin_m1 = layer_cfg[LC_NIN_M1+:LC_NIN_M1_W];
  wire [ 9:0] nout_m1 = layer_cfg[LC_NOUT_M1+:LC_NOUT_M1_W];
  wire [ 7:0] np_m1 = layer_cfg[LC_NP_M1+:LC_NP_M1_W];  // INT8 passes: up to 256 maps
  wire        int8 = layer_cfg[LC_INT8];
  wire [ 9:0] wo_m1 = layer_cfg[LC_WO_M1+:LC_WO_M1_W];
  wire [ 5:0] khkw = layer_cfg[LC_KHKW+:LC_KHKW_W];
  wire [39:0] out_base = layer_cfg[LC_OUT_BASE+:LC_OUT_BASE_W];
  wire [31:0] out_str = layer_cfg[LC_OUT_STR+:LC_OUT_STR_W];

  reg  [ 2:0] pst_q;
  reg  [ 9:0] rem_m1_q;  // output maps not yet computed, minus one
  reg  [ 9:0] idx_q;  // pass index p
  reg         first_q;  // p == 0
  reg  [31:0] koff_q;
  reg  [39:0] obase_q;
  reg         ocarry_q;  // carry of the low 32 bits of the pass base
  reg         last_q;
  reg  [ 7:0] npp_m1_q;  // Np'-1
  reg  [ 4:0] rbeats_q;  // ceil(Np'/8) INT16, ceil(Np'/16) INT8: beats per weight row
  reg  [ 6:0] bbeats_q;  // ceil(Np'/4): 16-byte beats of biases
  reg  [17:0] owords_q;  // Np'*WO <= 256*518
  reg  [ 9:0] krow_q;  // KH*KW*rbeats
  reg  [13:0] oseg_q;  // up to 8,288 (INT8)
  reg  [19:0] kmul_q;  // (NIN-1)*KH*KW*rbeats
  reg  [20:0] kz_q;  // NIN*KH*KW*rbeats
  reg  [31:0] kbytes_q;
  reg         resid_q;

  // ------------------------------------------------------------ step counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pst_q <= P_IDLE;
    else if (init || advance) pst_q <= P_1;
    else if (pst_q != P_IDLE && pst_q != P_RDY) pst_q <= pst_q + 3'd1;
  end
  assign ready = (pst_q == P_RDY);

  // ------------------------------------------------------------ pass counters
  wire [32:0] obase_lo = {1'b0, obase_q[31:0]} + {1'b0, out_str};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_m1_q <= 10'd0;
      idx_q    <= 10'd0;
      first_q  <= 1'b1;
      koff_q   <= 32'd0;
      obase_q  <= 40'd0;
      ocarry_q <= 1'b0;
    end else if (init) begin
      rem_m1_q <= nout_m1;
      idx_q    <= 10'd0;
      first_q  <= 1'b1;
      koff_q   <= 32'd0;
      obase_q  <= out_base;
      ocarry_q <= 1'b0;
    end else if (advance) begin
      // not the last pass, so REM > NP and the subtraction does not wrap
      rem_m1_q      <= rem_m1_q - {2'd0, np_m1} - 10'd1;
      idx_q         <= idx_q + 10'd1;
      first_q       <= 1'b0;
      koff_q        <= koff_q + kbytes_q;
      obase_q[31:0] <= obase_lo[31:0];
      ocarry_q      <= obase_lo[32];
    end else if (pst_q == P_1) begin
      obase_q[39:32] <= obase_q[39:32] + {7'd0, ocarry_q};
      ocarry_q       <= 1'b0;
    end
  end

  // ------------------------------------------------------------ setup steps
  wire [17:0] npp18 = {9'd0, ({1'b0, npp_m1_q} + 9'd1)};
  wire [16:0] wo17 = {7'd0, (wo_m1 + 10'd1)};
  wire p1_last = (rem_m1_q <= {2'd0, np_m1});
  always @(posedge clk) begin
    case (pst_q)
      P_1: begin
        last_q   <= p1_last;
        npp_m1_q <= p1_last ? rem_m1_q[7:0] : np_m1;
      end
      P_2: begin
        // INT16 passes have Np' <= 128 (bit 7 of Np'-1 zero)
        rbeats_q <= (int8 ? {1'b0, npp_m1_q[7:4]} : npp_m1_q[7:3]) + 5'd1;
        bbeats_q <= {1'b0, npp_m1_q[7:2]} + 7'd1;
      end
      P_3: begin
        owords_q <= npp18 * {1'b0, wo17};
        krow_q   <= {4'd0, khkw} * {5'd0, rbeats_q};
      end
      P_4: begin
        oseg_q <= owords_q[17:4] + {13'd0, (owords_q[3:0] != 4'd0)};
        kmul_q <= {10'd0, nin_m1} * {10'd0, krow_q};
      end
      P_5: kz_q <= {1'b0, kmul_q} + {11'd0, krow_q};
      P_6: begin
        kbytes_q <= {7'd0, kz_q, 4'd0} + {21'd0, bbeats_q, 4'd0};
        resid_q  <= !first_q && trk_resident;
      end
      default: ;
    endcase
  end

  // ------------------------------------------------------------ pass_cfg
  assign pass_cfg[PC_IDX+:PC_IDX_W]           = idx_q;
  assign pass_cfg[PC_NP_M1+:PC_NP_M1_W]       = npp_m1_q;
  assign pass_cfg[PC_KHALF+:PC_KHALF_W]       = 1'b0;  // no next-pass prefetch in this loop
  assign pass_cfg[PC_OSEG+:PC_OSEG_W]         = oseg_q;  // 14 bits with INT8
  assign pass_cfg[PC_KOFF+:PC_KOFF_W]         = koff_q;
  assign pass_cfg[PC_KBYTES+:PC_KBYTES_W]     = kbytes_q;
  assign pass_cfg[PC_OUT_BASE+:PC_OUT_BASE_W] = obase_q;
  assign pass_cfg[PC_FIRST+:PC_FIRST_W]       = first_q;
  assign pass_cfg[PC_LAST+:PC_LAST_W]         = last_q;
  assign pass_cfg[PC_RESID+:PC_RESID_W]       = resid_q;

endmodule
