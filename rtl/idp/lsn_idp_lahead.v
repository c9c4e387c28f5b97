// ----------------------------------------------------------------------------
// lsn_idp_lahead: look-ahead of a fetch lane: a lower bound on the row length.
//
// Function: reads the segments of the lane's row from the kept answers, which
//           arrive in line order (one line per cycle at most), one whole line
//           per cycle: stage A (the answer's cycle) registers per word j the
//           next-segment offset nx[j] = j + 1 + v[j], v = popcount (INT16) or
//           ceil(popcount/2) (INT8); stage B (the cycle after) walks the
//           segments of that line from the offset of the next unread segment
//           (a chain of one-hot AND-OR levels over the registered nx), up to
//           the row's last segment. pos is the word of the next unread
//           segment, left the segments not read; the bound is pos + left
//           (every unread segment is at least one word), registered a cycle
//           later, so it only lags the truth and stays a lower bound.
// Start:    a restart from line 0 (launch, or a cursor still on line 0) sets
//           pos = 0, left = segments of the row; another restart or clr
//           leaves the bound invalid until the next restart from line 0.
// Latency:  an answer in cycle n moves pos and left at edge n+2 and the bound
//           at edge n+3. No handshake (the answers are not back-pressured).
// ----------------------------------------------------------------------------
module lsn_idp_lahead #(
    parameter integer NF_W = 14,  // line index within a row
    parameter integer LB_W = 17   // words of a row
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            clr,        // flush or pass start
    input  wire            restart,    // the lane restarts at line nf_init
    input  wire [NF_W-1:0] nf_init,
    input  wire [LB_W-1:0] segs_init,  // segments of the new cursor's row
    input  wire            int8,       // INT8 layer: a list is ceil(k/2) words
    input  wire            ans,        // a kept answer without error, not dropped
    input  wire [   127:0] ans_data,
    output wire            lb_valid,   // the bound belongs to the lane's row
    output wire [LB_W-1:0] lb          // lower bound on the row length in words
);

  localparam integer LW = 8;  // words per line
  localparam integer NX_W = 5;
  localparam integer LL_W = ((NF_W > LB_W - 3) ? NF_W : LB_W - 3) + 1;  // line compare

  generate
    if (LB_W < 8 || NF_W < 4) begin : g_bad_w
      $error("lsn_idp_lahead: LB_W must be at least 8 and NF_W at least 4");
    end
  endgenerate

  // ------------------------------------------------------------ stage A
  reg [   NF_W-1:0] arr_q;  // line index of the next kept answer
  reg               a_v_q;
  reg [   NF_W-1:0] a_line_q;
  reg [LW*NX_W-1:0] a_nx_q;
  reg [LW*NX_W-1:0] nx_d;

  always @(*) begin : p_nx
    integer j;
    integer b;
    reg [NX_W-1:0] pc;
    reg [NX_W-1:0] vl;
    for (j = 0; j < LW; j = j + 1) begin
      pc = {NX_W{1'b0}};
      for (b = 0; b < 16; b = b + 1) pc = pc + {{(NX_W - 1) {1'b0}}, ans_data[16*j+b]};
      // INT8: j + 1 + (pc >> 1) + pc[0], pc[0] as a carry
      vl = int8 ? {1'b0, pc[NX_W-1:1]} : pc;
      nx_d[NX_W*j+:NX_W] = vl + j[NX_W-1:0] + 1'b1 + {{(NX_W - 1) {1'b0}}, int8 & pc[0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_q <= {NF_W{1'b0}};
      a_v_q <= 1'b0;
    end else if (clr) begin
      arr_q <= {NF_W{1'b0}};
      a_v_q <= 1'b0;
    end else if (restart) begin
      arr_q <= nf_init;
      a_v_q <= 1'b0;
    end else begin
      if (ans) arr_q <= arr_q + 1'b1;
      a_v_q <= ans;
    end
  end

  always @(posedge clk) begin
    if (ans) begin
      a_line_q <= arr_q;
      a_nx_q   <= nx_d;
    end
  end

  // ------------------------------------------------------------ stage B
  reg                on_q;  // segments of the row still to be read
  reg                lbv_q;
  reg  [   LB_W-1:0] pos_q;
  reg  [   LB_W-1:0] left_q;
  reg  [   LB_W-1:0] lb_q;

  wire [   LL_W-1:0] pos_line = {{(LL_W - LB_W + 3) {1'b0}}, pos_q[LB_W-1:3]};
  wire [   LL_W-1:0] ans_line = {{(LL_W - NF_W) {1'b0}}, a_line_q};
  wire               in_line = on_q & a_v_q & (pos_line == ans_line);
  wire               passed = on_q & a_v_q & (pos_line < ans_line);  // a line was missed

  // chain: oh[k][t] = the (k+1)-th segment from the entry word lies at word t
  reg  [     LW-1:0] oh                                                                  [0:LW-1];
  reg  [     LW-1:0] pres;  // the (k+1)-th segment is in the line
  reg  [     LW-1:0] lkoh;  // left == k + 1
  reg  [LW*LB_W-1:0] left_m;  // left - (k + 1)
  reg                hit;  // the row's last segment is in the line
  reg  [   NX_W-1:0] nx_exit;  // offset of the segment after the last one read
  reg  [   LB_W-1:0] left_n;

  always @(*) begin : p_chain
    integer k;
    integer t;
    integer j;
    // the walk does not wait for the line compare: in_line only enables the
    // registers below
    for (t = 0; t < LW; t = t + 1) oh[0][t] = (pos_q[2:0] == t[2:0]);
    for (k = 1; k < LW; k = k + 1) begin
      for (t = 0; t < LW; t = t + 1) begin
        oh[k][t] = 1'b0;
        for (j = 0; j < t; j = j + 1) begin
          oh[k][t] = oh[k][t] | (oh[k-1][j] & (a_nx_q[NX_W*j+:NX_W] == t[NX_W-1:0]));
        end
      end
    end
    for (k = 0; k < LW; k = k + 1) begin
      pres[k] = |oh[k];
      lkoh[k] = (left_q == (k[LB_W-1:0] + 1'b1));
      left_m[k*LB_W+:LB_W] = left_q - (k[LB_W-1:0] + 1'b1);
    end
  end

  // the line of the exit (nx_exit <= 24: up to three lines on), formed from
  // flops in parallel with the walk
  reg [LB_W-4:0] line_up[0:3];
  always @(*) begin : p_line_up
    integer u;
    for (u = 0; u < 4; u = u + 1) line_up[u] = pos_q[LB_W-1:3] + u[LB_W-4:0];
  end

  // the segment whose successor is the exit: the row's last segment when it
  // is in the line, else the line's last segment
  reg  [LW-1:0] sel;
  wire [LW-1:0] pres_up = {1'b0, pres[LW-1:1]};  // the next segment is in the line
  always @(*) begin : p_exit
    integer k;
    integer t;
    hit = |(lkoh & pres);
    sel = hit ? (lkoh & pres) : (pres & ~pres_up);
    nx_exit = {NX_W{1'b0}};
    left_n = {LB_W{1'b0}};
    for (k = 0; k < LW; k = k + 1) begin
      if (sel[k]) begin
        for (t = 0; t < LW; t = t + 1) begin
          if (oh[k][t]) nx_exit = nx_exit | a_nx_q[NX_W*t+:NX_W];
        end
        left_n = left_n | left_m[k*LB_W+:LB_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_q  <= 1'b0;
      lbv_q <= 1'b0;
    end else if (clr) begin
      on_q  <= 1'b0;
      lbv_q <= 1'b0;
    end else if (restart) begin
      on_q  <= (nf_init == {NF_W{1'b0}}) & (segs_init != {LB_W{1'b0}});
      lbv_q <= (nf_init == {NF_W{1'b0}});
    end else if ((in_line && hit) || passed) begin
      on_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (restart) begin
      pos_q  <= {LB_W{1'b0}};
      left_q <= segs_init;
      lb_q   <= segs_init;
    end else begin
      if (in_line) begin
        pos_q  <= {line_up[nx_exit[4:3]], nx_exit[2:0]};
        left_q <= left_n;
      end
      lb_q <= pos_q + left_q;
    end
  end

  assign lb_valid = lbv_q;
  assign lb       = lb_q;

endmodule
