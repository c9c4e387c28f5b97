// ----------------------------------------------------------------------------
// lsn_idp_fetch: one fetch lane of a row FSM (two per FSM: active, next).
//
// Function: requests the lines of the lane's (row, group) through the FSM's
//           read port (lsn_idp_rdport), start line + index (ring wrap by
//           truncation), while (a) lines requested + lines in the FIFO < LBD
//           (credits), (b) 8 * index < lb or < the look-ahead bound (never
//           past the row), (c) the writer allows it. Kept answers go to a
//           line FIFO (head with a zero flag per word). The look-ahead reads
//           the row's segments from the answers (one per 2 cycles) to raise
//           the row-length bound early. restart empties the FIFO, drops every
//           answer still due and sets the next line to nf_init; with
//           restart_issue that line may be requested in the same cycle.
// Latency:  take -> port request register -> gnt -> LAT cycles -> FIFO; the
//           head is readable the cycle after the answer.
// Handshake: want/take with the read port (take only with want); fire_kept
//           marks the grant of a kept request of this lane; answers at a
//           fixed LAT after the grant, no back-pressure (credits).
// ----------------------------------------------------------------------------
module lsn_idp_fetch #(
    parameter integer LA_W = 15,  // line address width
    parameter integer NF_W = 14,  // line index within a row
    parameter integer LB_W = 17,  // words of a row
    parameter integer LBD  = 3,   // line FIFO depth (credits)
    parameter integer LAT  = 3    // pixel-memory grant to data
) (
    input  wire            clk,
    input  wire            rst_n,
    // control from the row FSM (all from flops or shallow decodes)
    input  wire            clr,            // flush or pass start
    input  wire            int8,           // INT8 layer: a list is ceil(k/2) words
    input  wire            restart,        // new cursor: fetch from line nf_init
    input  wire            restart_issue,  // the new cursor may fetch in the restart cycle
    input  wire [NF_W-1:0] nf_init,        // line index of the cursor's window line W0
    input  wire            cur_chg,        // the active (row, group) changes at this edge
    input  wire            active,         // the lane may fetch
    input  wire [LA_W-1:0] s_line,         // start line of the lane's (row, group)
    input  wire            s_valid,
    input  wire [LB_W-1:0] lb,             // lower bound on the row length in words
    input  wire [LB_W-1:0] segs_init,      // segments of the new cursor's row (restart)
    input  wire            allow_all,      // row before the writer, or resident
    input  wire            allow_cur,      // row is the writer's current row
    input  wire [LA_W-1:0] wr_line_q,      // writer's next line (registered)
    // read port (lsn_idp_rdport) and pixel-memory answers
    output wire            want,           // a request may be issued this cycle
    output wire [LA_W-1:0] rq_line,        // its line address
    input  wire            take,           // the port takes the request
    input  wire            pend,           // a request of the lane waits for its grant
    input  wire            fire_kept,      // a kept request of the lane is granted
    input  wire            pm_rd_valid,
    input  wire [   127:0] pm_rd_data,
    input  wire            pm_rd_ue,
    // line FIFO head
    output wire            hd_valid,
    output wire [   127:0] hd_data,        // word k in bits 16k+15:16k
    output wire [     7:0] hd_zero,        // word k of the head is zero
    input  wire            hd_pop,         // taken (never in a restart or clr cycle)
    // status
    output wire            ue_ev,          // a kept answer has an uncorrectable error
    output wire            wr_block        // the next fetch waits only on the writer
);

  localparam integer OCC_W = $clog2(LBD) + 1;
  localparam [OCC_W-1:0] OCC_MAX = LBD[OCC_W-1:0];
  localparam integer LINE_W = 128;
  localparam integer LWORDS = 8;
  localparam integer WC_W = ((NF_W > LA_W) ? NF_W : LA_W) + 1;  // writer compare
  localparam integer LC_W2 = ((LB_W > NF_W + 3) ? LB_W : NF_W + 3) + 1;  // row-end compare

  generate
    if (LAT < 2 || LAT > 8) begin : g_bad_lat
      $error("lsn_idp_fetch: LAT must be 2..8");
    end
    if (LBD < 2) begin : g_bad_lbd
      $error("lsn_idp_fetch: LBD must be at least 2");
    end
  endgenerate

  // ------------------------------------------------------------ request side
  reg  [     NF_W-1:0] nf_q;  // index of the next line to request
  reg  [    OCC_W-1:0] occ_q;  // lines requested (kept) + lines in the FIFO
  reg  [      LAT-1:0] kv_q;  // kept answer due, per cycle since grant
  reg  [     LA_W-1:0] wdist_q;  // wr_line - s_line, one cycle old
  reg                  wdist_ok_q;  // wdist_q belongs to the current s_line

  // look-ahead on the answers (lsn_idp_lahead): la_lb_q is a lower bound on
  // the row length while la_lbv_q (both flop outputs of the look-ahead)
  wire                 la_lbv_q;
  wire [     LB_W-1:0] la_lb_q;

  wire                 drop_all;
  wire [     NF_W-1:0] nf_cur;  // line index a request of this cycle asks for
  wire                 lb_fsm_ok;  // below the FSM's bound
  wire                 lb_la_ok;  // below the look-ahead bound
  wire                 lb_ok;
  wire                 occ_ok;
  wire                 wr_ok;
  wire                 can_issue;
  wire                 issue;
  wire [    OCC_W-1:0] occ_up;  // occ_q with this cycle's request
  wire                 ans_kept;  // a kept answer arrives (before restart and clr)
  wire                 fifo_wr;
  wire                 fifo_rd_valid;
  wire [   LINE_W-1:0] fifo_rd_data;
  wire                 unused_fifo_wr_ready;  // credits keep the FIFO from overflowing
  wire [$clog2(LBD):0] unused_fifo_count;  // occ_q counts the FIFO and requests

  // In a restart cycle with restart_issue (a flop) the look-ahead and the
  // credit count still belong to the old cursor: only the FSM's bound is
  // used and the credits are all free. clr and a launch restart (decodes
  // that arrive later) only block the request, as the last gate.
  assign drop_all = clr | restart;
  assign nf_cur = restart_issue ? nf_init : nf_q;
  assign lb_fsm_ok = ({{(LC_W2 - NF_W - 3) {1'b0}}, nf_cur, 3'b000} <
                      {{(LC_W2 - LB_W) {1'b0}}, lb});
  assign lb_la_ok = la_lbv_q & ~restart_issue & ({{(LC_W2 - NF_W - 3) {1'b0}}, nf_q, 3'b000} <
                                                 {{(LC_W2 - LB_W) {1'b0}}, la_lb_q});
  assign lb_ok = lb_fsm_ok | lb_la_ok;
  assign occ_ok = restart_issue | (occ_q < OCC_MAX);
  assign wr_ok = allow_all | (allow_cur & wdist_ok_q &
                 ({{(WC_W - LA_W) {1'b0}}, wdist_q} > {{(WC_W - NF_W) {1'b0}}, nf_cur}));
  assign can_issue = active & s_valid & lb_ok & occ_ok & wr_ok;
  assign want = can_issue & ~clr & ~(restart & ~restart_issue);
  assign issue = take;
  assign occ_up = issue ? occ_q + 1'b1 : occ_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nf_q       <= {NF_W{1'b0}};
      occ_q      <= {OCC_W{1'b0}};
      kv_q       <= {LAT{1'b0}};
      wdist_ok_q <= 1'b0;
    end else begin
      if (drop_all && !restart_issue) begin
        nf_q <= nf_init;
      end else if (issue) begin
        nf_q <= nf_cur + 1'b1;
      end else begin
        nf_q <= nf_cur;
      end
      if (clr) begin
        occ_q <= {OCC_W{1'b0}};
      end else if (restart_issue) begin
        occ_q <= {{(OCC_W - 1) {1'b0}}, issue};
      end else if (restart) begin
        occ_q <= {OCC_W{1'b0}};
      end else begin
        occ_q <= occ_up - {{(OCC_W - 1) {1'b0}}, hd_pop};
      end
      kv_q       <= drop_all ? {LAT{1'b0}} : {kv_q[LAT-2:0], fire_kept};
      wdist_ok_q <= ~(clr | cur_chg) & s_valid;
    end
  end

  always @(posedge clk) begin
    wdist_q <= wr_line_q - s_line;
  end

  assign rq_line = s_line + nf_cur[LA_W-1:0];

  // ------------------------------------------------------------ answers
  assign ans_kept = kv_q[LAT-1] & pm_rd_valid;
  assign fifo_wr = ans_kept & ~pm_rd_ue & ~drop_all;
  assign ue_ev = ans_kept & pm_rd_ue & ~drop_all;

  // ------------------------------------------------------------ look-ahead
  // One line per cycle, the answers in line order (lsn_idp_lahead); it starts
  // with a cursor that fetches from line 0.
  lsn_idp_lahead #(
      .NF_W(NF_W),
      .LB_W(LB_W)
  ) u_lahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .restart  (restart),
      .nf_init  (nf_init),
      .segs_init(segs_init),
      .int8     (int8),
      .ans      (fifo_wr),
      .ans_data (pm_rd_data),
      .lb_valid (la_lbv_q),
      .lb       (la_lb_q)
  );

  lsn_sync_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(LBD)
  ) u_line_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (drop_all),
      .wr_valid(fifo_wr),
      .wr_ready(unused_fifo_wr_ready),
      .wr_data (pm_rd_data),
      .rd_valid(fifo_rd_valid),
      .rd_ready(hd_pop),
      .rd_data (fifo_rd_data),
      .count   (unused_fifo_count)
  );

  // ------------------------------------------------------------ FIFO head
  reg [LWORDS-1:0] head_zero;

  always @(*) begin : p_head_zero
    integer k;
    for (k = 0; k < LWORDS; k = k + 1) begin
      head_zero[k] = (fifo_rd_data[16*k+:16] == 16'h0000);
    end
  end

  assign hd_valid = fifo_rd_valid;
  assign hd_data  = fifo_rd_data;
  assign hd_zero  = head_zero;
  assign wr_block = active & s_valid & lb_ok & occ_ok & ~wr_ok & ~pend;

endmodule
