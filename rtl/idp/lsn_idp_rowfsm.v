// ----------------------------------------------------------------------------
// lsn_idp_rowfsm: one row FSM of the IDP manager (one input row of a stripe).
//
// Function: decodes the compressed row of every group of its input row in
//           column order: for column xc, group 0 .. NGRP-1, then xc+1. The
//           state (IDLE, PADEOR, RUN, DONE, POISON), the row starts, the
//           writer relations, the lane roles and the pixel-FIFO credits are
//           here; the two fetch lanes (lsn_idp_fetch: active group, next
//           group), their read port (lsn_idp_rdport), stage F with the
//           cursors and the window (lsn_idp_fstage), the channel pipeline
//           (lsn_idp_coord) are instances. The pixel FIFO is outside (in
//           lsn_idp, or across the partition boundary); its credits are
//           here. See the IDP manager page.
// Latency:  F -> S2 -> S3 -> ent_valid (from the S3 flops) 2 cycles after F.
// Handshake: ent_valid/ent_data write the pixel FIFO; every entry taken from
//           it returns as one ent_pop pulse; F issues only while entries
//           sent and not returned < PXD (credits). launch: one-cycle start
//           of a stripe with row_y and pad stable until the next launch.
// ----------------------------------------------------------------------------
module lsn_idp_rowfsm #(
    parameter integer NGRP = 8,   // groups (cursors)
    parameter integer LA_W = 15,  // line address width
    parameter integer LBD  = 3,   // line FIFO depth per lane
    parameter integer PXD  = 4,   // pixel FIFO depth (credits)
    parameter integer LAT  = 3    // pixel-memory latency
) (
    input  wire               clk,
    input  wire               rst_n,
    // control
    input  wire               clr,          // flush or pass start
    input  wire               launch,       // start a stripe
    input  wire               pad,          // the row is outside the map
    input  wire [        9:0] row_y,        // input row
    // layer constants
    input  wire [        2:0] ngrp_m1,
    input  wire               int8,         // INT8 layer: values are bytes
    input  wire [        7:0] n_full,       // CPG
    input  wire [        7:0] n_last,       // CPGL
    input  wire [       12:0] seg_full,     // segments per row, groups 0..NGRP-2
    input  wire [       12:0] seg_last,     // segments per row, last group
    input  wire [NGRP*10-1:0] chbase,       // g*CPG per group
    // row starts from the lookup sequencer
    input  wire               s_we,
    input  wire [        2:0] s_grp,
    input  wire [   LA_W-1:0] s_line,
    // writer position (registered in the top)
    input  wire [       12:0] wpos_q,       // {wr_row, wr_grp}
    input  wire               cur_started,  // the writer's current row has its trk entry
    input  wire [   LA_W-1:0] wr_line_q,
    input  wire               resident,
    // pixel-memory read port
    output wire               pm_rd_req,
    input  wire               pm_rd_gnt,
    output wire [   LA_W-1:0] pm_rd_addr,
    input  wire               pm_rd_valid,
    input  wire [      127:0] pm_rd_data,
    input  wire               pm_rd_ue,
    // pixel FIFO write port and its credit return
    output wire               ent_valid,    // from the S3 flops
    output wire [       55:0] ent_data,
    input  wire               ent_pop,      // an entry left the pixel FIFO
    // status
    output wire               done,         // end of row pushed for this stripe
    output wire               idle,
    output wire               zero_skip,
    output wire               stall_input
);

  localparam integer NF_W = 15;  // line index within a row (>= LA_W)
  localparam integer LB_W = 17;
  localparam integer ENT_W = 56;
  localparam integer PXC_W = $clog2(PXD) + 1;
  localparam [PXC_W-1:0] PXD_V = PXD[PXC_W-1:0];
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PADEOR = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_DONE = 3'd3;
  localparam [2:0] ST_POISON = 3'd4;

  generate
    if (NGRP < 1 || NGRP > 8) begin : g_bad_ngrp
      $error("lsn_idp_rowfsm: NGRP must be 1..8");
    end
    if (PXD < 2) begin : g_bad_pxd
      $error("lsn_idp_rowfsm: PXD must be at least 2");
    end
  endgenerate

  // ------------------------------------------------------------ state
  reg  [     2:0] state_q;
  // row starts
  reg  [LA_W-1:0] s_arr     [0:NGRP-1];
  reg  [NGRP-1:0] s_v;
  // lane roles: act_q is the lane of the active group (0: lane A)
  reg             act_q;
  // writer relation of each lane's (row, group), one cycle old
  reg  [     1:0] before_q;
  reg  [     1:0] eq_q;
  reg  [     1:0] rel_ok_q;

  wire            running;
  wire            launch_go;
  wire [     2:0] grp;
  wire [     2:0] grp_nx;
  wire            grp_sw;
  wire            row_end;
  wire            credit;

  // clr takes priority over launch_go wherever both act (state, cursors,
  // fetch), so launch_go does not wait for the clr decode
  assign running   = (state_q == ST_RUN);
  assign launch_go = launch & ((state_q == ST_IDLE) | (state_q == ST_DONE));

  // pixel-FIFO credits: entries sent and not yet returned
  reg  [PXC_W-1:0] ent_count;
  wire [      1:0] co_busy;
  wire [PXC_W+1:0] committed;

  assign committed = {2'b00, ent_count} + {{(PXC_W + 1) {1'b0}}, co_busy[0]} +
                     {{(PXC_W + 1) {1'b0}}, co_busy[1]};
  assign credit = (committed < {2'b00, PXD_V});

  // ------------------------------------------------------------ fetch lanes
  // Lane L serves the active group when act_q == L, else the group after it.
  // The next lane restarts in the cycle after a switch (nx_restart, a flop)
  // from the saved cursor of its new group; both restart at a launch.
  wire            multi;
  wire            nx_restart;
  wire [NF_W-1:0] nx_lw;
  wire [LB_W-1:0] nx_lb;
  wire [LB_W-1:0] fs_lb;
  wire            fs_w0v;
  wire [LB_W-1:0] seg_nx;  // segments of the next group's row
  wire [LB_W-1:0] seg_g0;
  wire [LB_W-1:0] seg_g1;
  wire            fs_hd_pop;
  wire            fs_nx_hd_pop;

  assign multi  = (ngrp_m1 != 3'd0);
  assign seg_nx = {{(LB_W - 13) {1'b0}}, ((grp_nx == ngrp_m1) ? seg_last : seg_full)};
  assign seg_g0 = {{(LB_W - 13) {1'b0}}, (multi ? seg_full : seg_last)};
  assign seg_g1 = {{(LB_W - 13) {1'b0}}, ((ngrp_m1 == 3'd1) ? seg_last : seg_full)};

  wire [       1:0] ln_is_nx;  // the lane serves the next group
  wire [       1:0] ln_restart;
  wire [       1:0] ln_restart_issue;
  wire [       1:0] ln_cur_chg;
  wire [       1:0] ln_active;
  wire [       1:0] ln_allow_all;
  wire [       1:0] ln_allow_cur;
  wire [       1:0] ln_want;
  wire [       1:0] ln_take;
  wire [       1:0] ln_pend;
  wire [       1:0] ln_fire_kept;
  wire [       1:0] ln_drop;
  wire [       1:0] ln_ue;
  wire [       1:0] ln_wr_block;
  wire [       1:0] ln_hd_valid;
  wire [       1:0] ln_hd_pop;
  wire [     255:0] ln_hd_data;
  wire [      15:0] ln_hd_zero;
  wire [2*LA_W-1:0] ln_rq_line;
  wire [       5:0] ln_grp;
  wire              port_busy;

  assign ln_is_nx = {~act_q, act_q};
  assign ln_grp = {(act_q ? grp : grp_nx), (act_q ? grp_nx : grp)};
  assign ln_active = {running & multi, running};
  assign ln_hd_pop = act_q ? {fs_hd_pop, fs_nx_hd_pop} : {fs_nx_hd_pop, fs_hd_pop};

  genvar li;
  generate
    for (li = 0; li < 2; li = li + 1) begin : g_lane
      wire [     2:0] lg;
      wire [NF_W-1:0] nf_init;
      wire [LB_W-1:0] segs_init;
      wire [LB_W-1:0] lb;

      assign lg = ln_grp[li*3+:3];
      assign ln_restart[li] = launch_go | (nx_restart & ln_is_nx[li]);
      assign ln_restart_issue[li] = nx_restart & ln_is_nx[li];
      // at a switch the lane that was active takes the group after the new one
      assign ln_cur_chg[li] = launch_go | (grp_sw & ~ln_is_nx[li]);
      assign ln_drop[li] = clr | ln_restart[li];
      assign ln_allow_all[li] = resident | (rel_ok_q[li] & before_q[li]);
      assign ln_allow_cur[li] = rel_ok_q[li] & eq_q[li] & cur_started;
      // used in restart cycles only
      assign nf_init = ln_restart_issue[li] ? nx_lw : {NF_W{1'b0}};
      assign segs_init = ln_restart_issue[li] ? seg_nx : ((li == 0) ? seg_g0 : seg_g1);
      assign lb = ln_is_nx[li] ? nx_lb : fs_lb;

      lsn_idp_fetch #(
          .LA_W(LA_W),
          .NF_W(NF_W),
          .LB_W(LB_W),
          .LBD (LBD),
          .LAT (LAT)
      ) u_fetch (
          .clk          (clk),
          .rst_n        (rst_n),
          .clr          (clr),
          .int8         (int8),
          .restart      (ln_restart[li]),
          .restart_issue(ln_restart_issue[li]),
          .nf_init      (nf_init),
          .cur_chg      (ln_cur_chg[li]),
          .active       (ln_active[li]),
          .s_line       (s_arr[lg]),
          .s_valid      (s_v[lg]),
          .lb           (lb),
          .segs_init    (segs_init),
          .allow_all    (ln_allow_all[li]),
          .allow_cur    (ln_allow_cur[li]),
          .wr_line_q    (wr_line_q),
          .want         (ln_want[li]),
          .rq_line      (ln_rq_line[li*LA_W+:LA_W]),
          .take         (ln_take[li]),
          .pend         (ln_pend[li]),
          .fire_kept    (ln_fire_kept[li]),
          .pm_rd_valid  (pm_rd_valid),
          .pm_rd_data   (pm_rd_data),
          .pm_rd_ue     (pm_rd_ue),
          .hd_valid     (ln_hd_valid[li]),
          .hd_data      (ln_hd_data[li*128+:128]),
          .hd_zero      (ln_hd_zero[li*8+:8]),
          .hd_pop       (ln_hd_pop[li]),
          .ue_ev        (ln_ue[li]),
          .wr_block     (ln_wr_block[li])
      );
    end
  endgenerate

  lsn_idp_rdport #(
      .LA_W(LA_W),
      .LAT (LAT)
  ) u_rdport (
      .clk       (clk),
      .rst_n     (rst_n),
      .want      (ln_want),
      .rq_line   (ln_rq_line),
      .drop      (ln_drop),
      .take      (ln_take),
      .pend      (ln_pend),
      .fire_kept (ln_fire_kept),
      .pm_rd_req (pm_rd_req),
      .pm_rd_gnt (pm_rd_gnt),
      .pm_rd_addr(pm_rd_addr),
      .busy      (port_busy)
  );

  // window sources: the active lane's head, and the next lane's at a switch
  wire         fx_ue;
  wire         fx_wr_block;
  wire         hd_valid;
  wire [127:0] hd_data;
  wire [  7:0] hd_zero;
  wire         nx_hd_valid;
  wire [127:0] nx_hd_data;
  wire [  7:0] nx_hd_zero;
  wire         nx_hd_ok;

  assign hd_valid    = act_q ? ln_hd_valid[1] : ln_hd_valid[0];
  assign hd_data     = act_q ? ln_hd_data[255:128] : ln_hd_data[127:0];
  assign hd_zero     = act_q ? ln_hd_zero[15:8] : ln_hd_zero[7:0];
  assign nx_hd_valid = act_q ? ln_hd_valid[0] : ln_hd_valid[1];
  assign nx_hd_data  = act_q ? ln_hd_data[127:0] : ln_hd_data[255:128];
  assign nx_hd_zero  = act_q ? ln_hd_zero[7:0] : ln_hd_zero[15:8];
  assign nx_hd_ok    = ~nx_restart & ~clr;

  wire         an0_valid;
  wire         an1_valid;
  wire [127:0] an0_data;
  wire [127:0] an1_data;
  wire [  7:0] an0_zero;
  wire [  7:0] an1_zero;

  lsn_idp_nxwin u_nxwin (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (clr | launch_go),
      .sw         (grp_sw),
      .nx_hd_valid(nx_hd_valid),
      .nx_hd_data (nx_hd_data),
      .nx_hd_zero (nx_hd_zero),
      .nx_hd_ok   (nx_hd_ok),
      .nx_hd_pop  (fs_nx_hd_pop),
      .an0_valid  (an0_valid),
      .an1_valid  (an1_valid),
      .an0_data   (an0_data),
      .an1_data   (an1_data),
      .an0_zero   (an0_zero),
      .an1_zero   (an1_zero)
  );
  assign fx_ue       = |ln_ue;
  assign fx_wr_block = act_q ? ln_wr_block[1] : ln_wr_block[0];

  // ------------------------------------------------------------ stage F
  wire        fs_push;
  wire [ 1:0] fs_pv;
  wire        fs_eoc;
  wire        fs_eor;
  wire [ 3:0] fs_b0;
  wire [ 3:0] fs_b1;
  wire [15:0] fs_v0;
  wire [15:0] fs_v1;
  wire [ 8:0] fs_e;
  wire        fs_zero_skip;

  lsn_idp_fstage #(
      .NGRP(NGRP),
      .NF_W(NF_W),
      .LB_W(LB_W)
  ) u_fstage (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr),
      .launch_go (launch_go),
      .running   (running),
      .credit    (credit),
      .int8      (int8),
      .ngrp_m1   (ngrp_m1),
      .n_full    (n_full),
      .n_last    (n_last),
      .seg_full  (seg_full),
      .seg_last  (seg_last),
      .hd_valid  (hd_valid),
      .hd_data   (hd_data),
      .hd_zero   (hd_zero),
      .hd_pop    (fs_hd_pop),
      .an0_valid (an0_valid),
      .an1_valid (an1_valid),
      .an0_data  (an0_data),
      .an1_data  (an1_data),
      .an0_zero  (an0_zero),
      .an1_zero  (an1_zero),
      .nx_restart(nx_restart),
      .nx_lw     (nx_lw),
      .nx_lb     (nx_lb),
      .lb        (fs_lb),
      .grp       (grp),
      .grp_nx    (grp_nx),
      .grp_sw    (grp_sw),
      .w0_valid  (fs_w0v),
      .co_push   (fs_push),
      .co_pv     (fs_pv),
      .co_eoc    (fs_eoc),
      .co_eor    (fs_eor),
      .co_b0     (fs_b0),
      .co_b1     (fs_b1),
      .co_v0     (fs_v0),
      .co_v1     (fs_v1),
      .co_e      (fs_e),
      .row_end   (row_end),
      .zero_skip (fs_zero_skip)
  );

  // ------------------------------------------------------------ FSM
  reg [2:0] state_d;

  always @(*) begin : p_state
    state_d = state_q;
    case (state_q)
      ST_IDLE, ST_DONE: begin
        if (launch) state_d = pad ? ST_PADEOR : ST_RUN;
      end
      ST_PADEOR: begin
        if (credit) state_d = ST_DONE;
      end
      ST_RUN: begin
        if (fx_ue) state_d = ST_POISON;
        else if (row_end) state_d = ST_DONE;
      end
      default: state_d = state_q;  // ST_POISON: until clr
    endcase
    if (clr) state_d = ST_IDLE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      s_v      <= {NGRP{1'b0}};
      rel_ok_q <= 2'b00;
      act_q    <= 1'b0;
    end else begin
      state_q  <= state_d;
      rel_ok_q <= ~(ln_cur_chg |{2{clr}});
      if (clr || launch_go) begin
        act_q <= 1'b0;
      end else if (grp_sw) begin
        act_q <= ~act_q;
      end
      if (clr || launch_go) begin
        s_v <= {NGRP{1'b0}};
      end else if (s_we) begin
        s_v[s_grp] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_we) s_arr[s_grp] <= s_line;
  end

  // writer relation of each lane's (row, group), registered
  always @(posedge clk) begin : p_rel
    integer l;
    for (l = 0; l < 2; l = l + 1) begin
      before_q[l] <= ({row_y, ln_grp[l*3+:3]} < wpos_q);
      eq_q[l]     <= ({row_y, ln_grp[l*3+:3]} == wpos_q);
    end
  end

  // ------------------------------------------------------------ S2, S3
  wire             co_in_valid;
  wire             co_out_valid;
  wire [ENT_W-1:0] co_out_ent;
  wire             pad_push;

  assign pad_push    = (state_q == ST_PADEOR) & credit & ~clr;
  assign co_in_valid = (fs_push | pad_push) & ~clr;

  lsn_idp_coord u_coord (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (co_in_valid),
      .in_pv    (fs_pv),
      .in_eoc   (fs_eoc),
      .in_eor   (fs_eor | pad_push),
      .in_b0    (fs_b0),
      .in_b1    (fs_b1),
      .in_v0    (fs_v0),
      .in_v1    (fs_v1),
      .in_e     (fs_e),
      .in_chbase(chbase[grp*10+:10]),
      .out_valid(co_out_valid),
      .out_ent  (co_out_ent),
      .busy     (co_busy)
  );

  // occupancy of the pixel FIFO as seen here: a pop may be seen later than
  // it happened (across a boundary), never earlier, so the count only errs
  // on the full side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_count <= {PXC_W{1'b0}};
    end else if (clr) begin
      ent_count <= {PXC_W{1'b0}};
    end else begin
      ent_count <= ent_count + {{(PXC_W - 1) {1'b0}}, co_out_valid} -
                   {{(PXC_W - 1) {1'b0}}, ent_pop};
    end
  end

  assign ent_valid = co_out_valid;
  assign ent_data = co_out_ent;

  // ------------------------------------------------------------ status
  assign done = (state_q == ST_DONE);
  assign idle        = ((state_q == ST_IDLE) | (state_q == ST_DONE)) & ~port_busy &
                       (co_busy == 2'b00) & (ent_count == {PXC_W{1'b0}});
  assign zero_skip = fs_zero_skip;
  assign stall_input = running & ~fs_w0v & fx_wr_block;

endmodule
