// ----------------------------------------------------------------------------
// lsn_idp_ctl: control of the IDP manager: setup, stripes, trk lookups,
//              writer position, pass done (lsn_idp composes it with the row
//              FSMs, their pixel FIFOs and the merge).
//
// Function: pass_start -> 16-cycle setup (channel bases g*CPG) -> per stripe:
//           row numbers, keep_row / stripe_bot_row, launch of the used row
//           FSMs, trk lookups of every (row, group) in order, then the next
//           stripe once every used FSM has ended its row.
// FSM_LAT:  0: the row-FSM outputs (f_*) are wires of the control state.
//           1: every f_* is a flop (partition boundary, partitions page,
//           Input side): clr, launch and s_we one copy per FSM; the FSMs'
//           done of the previous stripe is ignored for 2 cycles after a
//           launch; the pixel FIFOs are cleared for 2 cycles (fifo_clr).
// Handshake: trk lookup valid/ready, answers in order. See the IDP manager
//           page.
// ----------------------------------------------------------------------------
module lsn_idp_ctl #(
    parameter integer FSM_LAT = 0  // cycles from this control to the row FSMs and back
) (
    clk,
    rst_n,
    flush,
    layer_cfg,
    pass_cfg,
    pass_start,
    wr_row,
    wr_grp,
    wr_line,
    resident,
    keep_row,
    stripe_bot_row,
    trk_rd_valid,
    trk_rd_ready,
    trk_rd_row,
    trk_rd_grp,
    trk_rd_resp_valid,
    trk_rd_resp_line,
    f_clr,
    f_launch,
    f_pad,
    f_row_y,
    f_ngrp_m1,
    f_int8,
    f_n_full,
    f_n_last,
    f_seg_full,
    f_seg_last,
    f_chbase,
    f_s_we,
    f_s_grp,
    f_s_line,
    f_wpos,
    f_cur_started,
    f_wr_line,
    f_resident,
    f_done,
    f_idle,
    f_zero_skip,
    f_stall,
    fifo_clr,
    mg_clr,
    mg_used,
    mg_x_last,
    mg_nstr_m1,
    mg_en,
    mg_busy,
    eos_fire,
    idp_pass_done,
    idp_idle,
    zero_skip,
    stall_input
);
  `include "lsn_defs.vh"

  // ------------------------------------------------------------ ports
  // clock and reset
  input wire clk;
  input wire rst_n;
  // sequencer
  input wire flush;  // abort: drop everything
  input wire [LC_W-1:0] layer_cfg;
  input wire [PC_W-1:0] pass_cfg;
  input wire pass_start;
  // writer position from the unpacker
  input wire [9:0] wr_row;  // row being written; H when complete
  input wire [2:0] wr_grp;
  input wire [LSN_PM_LA_W-1:0] wr_line;  // next line to write
  input wire resident;  // every row of the pass is written
  // rows still needed (to trk and unpack)
  output wire [9:0] keep_row;
  output wire [9:0] stripe_bot_row;
  // trk lookup port
  output wire trk_rd_valid;
  input wire trk_rd_ready;
  output wire [8:0] trk_rd_row;
  output wire [2:0] trk_rd_grp;
  input wire trk_rd_resp_valid;  // answers in request order
  input wire [LSN_PM_LA_W-1:0] trk_rd_resp_line;
  // row FSMs: control and row starts
  output wire [LSN_NFSM-1:0] f_clr;  // flush or pass start
  output wire [LSN_NFSM-1:0] f_launch;  // start a stripe (used FSMs only)
  output wire [LSN_NFSM-1:0] f_pad;  // the FSM's row is outside the map
  output wire [LSN_NFSM*10-1:0] f_row_y;  // the FSM's input row
  output wire [2:0] f_ngrp_m1;
  output wire f_int8;
  output wire [7:0] f_n_full;  // CPG
  output wire [7:0] f_n_last;  // CPGL
  output wire [12:0] f_seg_full;
  output wire [12:0] f_seg_last;
  output wire [LSN_MAX_GROUPS*10-1:0] f_chbase;  // g*CPG per group
  output wire [LSN_NFSM-1:0] f_s_we;  // row start of (FSM, f_s_grp)
  output wire [2:0] f_s_grp;
  output wire [LSN_PM_LA_W-1:0] f_s_line;
  output wire [12:0] f_wpos;  // {wr_row, wr_grp}, registered
  output wire f_cur_started;  // the writer's row has its trk entry
  output wire [LSN_PM_LA_W-1:0] f_wr_line;
  output wire f_resident;
  // row FSMs: status
  input wire [LSN_NFSM-1:0] f_done;  // end of row pushed
  input wire [LSN_NFSM-1:0] f_idle;
  input wire [LSN_NFSM-1:0] f_zero_skip;
  input wire [LSN_NFSM-1:0] f_stall;
  // pixel FIFOs and merge
  output wire fifo_clr;  // clear of the pixel FIFOs
  output wire mg_clr;  // clear of the merge
  output wire [LSN_NFSM-1:0] mg_used;
  output wire [9:0] mg_x_last;  // W-1+PAD_RIGHT
  output wire [9:0] mg_nstr_m1;
  output wire mg_en;  // the pass is set up
  input wire mg_busy;
  input wire eos_fire;  // the eos bundle is taken
  // status and performance
  output wire idp_pass_done;  // level, cleared by pass_start
  output wire idp_idle;
  output wire zero_skip;  // a cycle that skipped zero segments
  output wire stall_input;  // a row FSM or a lookup waits on the writer

  localparam integer NFSM = LSN_NFSM;
  localparam integer LA_W = LSN_PM_LA_W;
  localparam integer NGRP = LSN_MAX_GROUPS;
  localparam integer TAGD = 4;  // trk lookups outstanding
  localparam integer SETUP_CYC = 16;
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_SETUP = 3'd1;
  localparam [2:0] T_PREP = 3'd2;
  localparam [2:0] T_LAUNCH = 3'd3;
  localparam [2:0] T_RUN = 3'd4;
  localparam [2:0] T_END = 3'd5;
  localparam integer Y_W = 11;  // signed row number

  generate
    if (NFSM != 8 || NGRP > 8) begin : g_bad_cfg
      $error("lsn_idp_ctl: 8 row FSMs and at most 8 groups");
    end
    if (FSM_LAT != 0 && FSM_LAT != 1) begin : g_bad_lat
      $error("lsn_idp_ctl: FSM_LAT must be 0 or 1");
    end
  endgenerate

  wire clr;
  assign clr = flush | pass_start;

  // ------------------------------------------------------------ layer constants
  reg [        9:0] h_m1_q;
  reg [        7:0] cpg_q;
  reg [        7:0] cpgl_q;
  reg [        2:0] ngrp_m1_q;
  reg [        2:0] nr_m1_q;  // stripe rows - 1
  reg [        9:0] x_last_q;  // W-1+PAD_RIGHT
  reg               pool_q;
  reg               int8_q;  // INT8 layer: the row FSMs take bytes apart
  reg [        9:0] nstr_m1_q;
  reg [       12:0] segf_q;
  reg [       12:0] segl_q;
  reg [NGRP*10-1:0] chbase_q;
  reg [        9:0] chacc_q;

  always @(posedge clk) begin
    if (pass_start) begin
      h_m1_q    <= layer_cfg[LC_H_M1+:LC_H_M1_W];
      cpg_q     <= {1'b0, layer_cfg[LC_CPG_M1+:LC_CPG_M1_W]} + 8'd1;
      cpgl_q    <= {1'b0, layer_cfg[LC_CPGL_M1+:LC_CPGL_M1_W]} + 8'd1;
      ngrp_m1_q <= layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W];
      nr_m1_q   <= layer_cfg[LC_KH_M1+:LC_KH_M1_W] + {2'b00, layer_cfg[LC_POOL]};
      x_last_q  <= layer_cfg[LC_W_M1+:LC_W_M1_W] + {7'd0, layer_cfg[LC_PADR+:LC_PADR_W]};
      pool_q    <= layer_cfg[LC_POOL];
      int8_q    <= layer_cfg[LC_INT8];
      nstr_m1_q <= layer_cfg[LC_NSTR_M1+:LC_NSTR_M1_W];
      segf_q    <= layer_cfg[LC_SEGF+:LC_SEGF_W];
      segl_q    <= layer_cfg[LC_SEGL+:LC_SEGL_W];
    end
  end

  // ------------------------------------------------------------ stripe control
  reg [2:0] tst_q;
  reg [4:0] setup_cnt_q;
  reg [9:0] sd_q;  // decode stripe
  reg [Y_W-1:0] ybase_q;  // first input row of the decode stripe (signed)
  reg [9:0] keep_q;
  reg [9:0] bot_q;
  reg [NFSM*10-1:0] row_y_q;
  reg [NFSM-1:0] pad_q;
  reg [NFSM-1:0] used_q;
  reg [2:0] tst_d;

  wire all_done;
  wire done_seen;
  wire lk_busy;

  assign all_done = &(f_done | ~used_q) & done_seen;

  always @(*) begin : p_tst
    tst_d = tst_q;
    case (tst_q)
      T_SETUP:  if (setup_cnt_q == SETUP_CYC[4:0] - 5'd1) tst_d = T_PREP;
      T_PREP:   tst_d = T_LAUNCH;
      T_LAUNCH: tst_d = T_RUN;
      T_RUN: begin
        if (all_done && !lk_busy) tst_d = (sd_q == nstr_m1_q) ? T_END : T_PREP;
      end
      default:  tst_d = tst_q;
    endcase
    if (flush) tst_d = T_IDLE;
    else if (pass_start) tst_d = T_SETUP;
  end

  // row numbers of the stripe (T_PREP)
  wire [Y_W-1:0] ylast;
  wire [Y_W-1:0] hm1_y;

  assign ylast = ybase_q + {{(Y_W - 3) {1'b0}}, nr_m1_q};
  assign hm1_y = {1'b0, h_m1_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tst_q       <= T_IDLE;
      setup_cnt_q <= 5'd0;
      sd_q        <= 10'd0;
      keep_q      <= 10'd0;
      bot_q       <= 10'd0;
      used_q      <= {NFSM{1'b0}};
    end else begin
      tst_q <= tst_d;
      if (pass_start) begin
        setup_cnt_q <= 5'd0;
        sd_q        <= 10'd0;
        used_q      <= {NFSM{1'b0}};
      end else if (tst_q == T_SETUP) begin
        setup_cnt_q <= setup_cnt_q + 5'd1;
      end
      if (tst_q == T_PREP) begin
        // keep_row and stripe_bot_row change together
        keep_q <= ybase_q[Y_W-1] ? 10'd0 : ybase_q[9:0];
        bot_q  <= ($signed(ylast) > $signed(hm1_y)) ? h_m1_q : ylast[9:0];
      end
      if (tst_q == T_SETUP) begin
        used_q <= ~({NFSM{1'b1}} << ({1'b0, nr_m1_q} + 4'd1));
      end
      if (tst_q == T_RUN && tst_d == T_PREP) sd_q <= sd_q + 10'd1;
    end
  end

  always @(posedge clk) begin : p_rows
    integer r;
    reg [Y_W-1:0] y;
    if (pass_start) begin
      ybase_q <= -{{(Y_W - 3) {1'b0}}, layer_cfg[LC_PADT+:LC_PADT_W]};
    end else if (tst_q == T_RUN && tst_d == T_PREP) begin
      ybase_q <= ybase_q + (pool_q ? 11'd2 : 11'd1);
    end
    if (tst_q == T_PREP) begin
      for (r = 0; r < NFSM; r = r + 1) begin
        y = ybase_q + r[Y_W-1:0];
        row_y_q[r*10+:10] <= y[9:0];
        pad_q[r] <= y[Y_W-1] | ($signed(y) > $signed(hm1_y));
      end
    end
  end

  // channel base g*CPG: one add per setup cycle
  always @(posedge clk) begin : p_chbase
    integer g;
    if (pass_start) begin
      chacc_q <= 10'd0;
    end else if (tst_q == T_SETUP && setup_cnt_q < NGRP[4:0]) begin
      for (g = 0; g < NGRP; g = g + 1) begin
        if (setup_cnt_q == g[4:0]) chbase_q[g*10+:10] <= chacc_q;
      end
      chacc_q <= chacc_q + {2'b00, cpg_q};
    end
  end

  assign keep_row       = keep_q;
  assign stripe_bot_row = bot_q;

  // ------------------------------------------------------------ writer position
  reg  [    12:0] wpos_q;
  reg  [    12:0] wpos_p_q;
  reg  [LA_W-1:0] wline_q;
  reg             seen_q;
  reg  [     1:0] age_q;
  wire            wchg;
  wire            cur_started;

  assign wchg        = (wpos_q != wpos_p_q);
  assign cur_started = seen_q & ~wchg & (age_q >= 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpos_q   <= 13'd0;
      wpos_p_q <= 13'd0;
      wline_q  <= {LA_W{1'b0}};
      seen_q   <= 1'b0;
      age_q    <= 2'd0;
    end else begin
      wpos_q   <= {wr_row, wr_grp};
      wpos_p_q <= wpos_q;
      wline_q  <= wr_line;
      if (clr || tst_q == T_SETUP || tst_q == T_IDLE) begin
        seen_q <= 1'b0;
        age_q  <= 2'd0;
      end else if (wchg) begin
        seen_q <= 1'b1;
        age_q  <= 2'd0;
      end else if (age_q != 2'd3) begin
        age_q <= age_q + 2'd1;
      end
    end
  end

  // ------------------------------------------------------------ trk lookups
  reg  [           2:0] lk_r_q;
  reg  [           2:0] lk_g_q;
  reg                   lk_on_q;
  reg                   trk_v_q;
  reg                   trk_keep_q;  // the pending lookup belongs to this pass
  reg  [           8:0] trk_row_q;
  reg  [           2:0] trk_grp_q;
  reg  [           2:0] trk_tag_q;

  wire [           9:0] lk_y;
  wire                  lk_pad;
  wire                  lk_last_g;
  wire                  lk_last_r;
  wire                  lk_allow;
  wire                  tag_rd_valid;
  wire [           5:0] tag_rd_data;
  wire [$clog2(TAGD):0] tag_count;
  wire                  trk_fire;
  wire                  lk_slot;
  wire                  lk_issue;
  wire                  lk_step;
  wire                  unused_tag_wr_ready;  // lk_slot keeps the FIFO from overflowing

  assign lk_y = row_y_q[lk_r_q*10+:10];
  assign lk_pad = pad_q[lk_r_q];
  assign lk_last_g = (lk_g_q == ngrp_m1_q);
  assign lk_last_r = (lk_r_q == nr_m1_q);
  assign lk_allow  = resident | ({lk_y, lk_g_q} < wpos_q) |
                     (({lk_y, lk_g_q} == wpos_q) & cur_started);
  assign trk_fire = trk_v_q & trk_rd_ready;
  assign lk_slot = ({1'b0, tag_count} + {{($clog2(
      TAGD
  )) {1'b0}}, trk_v_q}) < (TAGD[$clog2(
      TAGD
  )+1:0] - 1'b1);
  assign lk_issue = lk_on_q & ~lk_pad & lk_allow & lk_slot & (~trk_v_q | trk_rd_ready) & ~clr;
  assign lk_step = lk_issue | (lk_on_q & lk_pad & ~clr);
  assign lk_busy = lk_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_r_q     <= 3'd0;
      lk_g_q     <= 3'd0;
      lk_on_q    <= 1'b0;
      trk_v_q    <= 1'b0;
      trk_keep_q <= 1'b0;
    end else begin
      if (clr) begin
        lk_on_q <= 1'b0;
      end else if (tst_q == T_LAUNCH) begin
        lk_r_q  <= 3'd0;
        lk_g_q  <= 3'd0;
        lk_on_q <= 1'b1;
      end else if (lk_step) begin
        if (lk_pad || lk_last_g) begin
          lk_g_q <= 3'd0;
          lk_r_q <= lk_r_q + 3'd1;
          if (lk_last_r) lk_on_q <= 1'b0;
        end else begin
          lk_g_q <= lk_g_q + 3'd1;
        end
      end
      // a pending lookup stays until accepted (valid/ready), also across clr
      if (lk_issue) begin
        trk_v_q    <= 1'b1;
        trk_keep_q <= 1'b1;
      end else begin
        if (trk_fire) trk_v_q <= 1'b0;
        if (clr) trk_keep_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lk_issue) begin
      trk_row_q <= lk_y[8:0];
      trk_grp_q <= lk_g_q;
      trk_tag_q <= lk_r_q;
    end
  end

  assign trk_rd_valid = trk_v_q;
  assign trk_rd_row   = trk_row_q;
  assign trk_rd_grp   = trk_grp_q;

  lsn_sync_fifo #(
      .WIDTH(6),
      .DEPTH(TAGD)
  ) u_tag_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(trk_fire & trk_keep_q),
      .wr_ready(unused_tag_wr_ready),
      .wr_data ({trk_tag_q, trk_grp_q}),
      .rd_valid(tag_rd_valid),
      .rd_ready(trk_rd_resp_valid),
      .rd_data (tag_rd_data),
      .count   (tag_count)
  );


  // ------------------------------------------------------------ row-FSM outputs
  wire            launch;
  wire [NFSM-1:0] s_we;

  assign launch = (tst_q == T_LAUNCH);

  // answers: an answer with no tag (a lookup from before a flush) is dropped
  assign s_we = (trk_rd_resp_valid & tag_rd_valid & ~clr) ?
                ({{(NFSM - 1) {1'b0}}, 1'b1} << tag_rd_data[5:3]) : {NFSM{1'b0}};

  // The FSMs' done levels of the previous stripe are seen until the launch
  // has gone out and the FSMs' state has come back: run_age_q counts the
  // cycles of the run state since the launch.
  reg [1:0] run_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_age_q <= 2'd0;
    end else if (tst_q == T_LAUNCH) begin
      run_age_q <= 2'd0;
    end else if (run_age_q != 2'd3) begin
      run_age_q <= run_age_q + 2'd1;
    end
  end


  assign f_pad      = pad_q;
  assign f_row_y    = row_y_q;
  assign f_ngrp_m1  = ngrp_m1_q;
  assign f_int8     = int8_q;
  assign f_n_full   = cpg_q;
  assign f_n_last   = cpgl_q;
  assign f_seg_full = segf_q;
  assign f_seg_last = segl_q;
  assign f_chbase   = chbase_q;
  assign mg_clr     = clr;
  assign mg_used    = used_q;
  assign mg_x_last  = x_last_q;
  assign mg_nstr_m1 = nstr_m1_q;
  assign mg_en      = (tst_q != T_IDLE) & (tst_q != T_SETUP);

  generate
    if (FSM_LAT == 0) begin : g_direct
      assign done_seen     = 1'b1;
      assign f_clr         = {NFSM{clr}};
      assign f_launch      = {NFSM{launch}} & used_q;
      assign f_s_we        = s_we;
      assign f_s_grp       = tag_rd_data[2:0];
      assign f_s_line      = trk_rd_resp_line;
      assign f_wpos        = wpos_q;
      assign f_cur_started = cur_started;
      assign f_wr_line     = wline_q;
      assign f_resident    = resident;
      assign fifo_clr      = clr;
    end else begin : g_copy
      assign done_seen = run_age_q[1];  // two cycles of the run state since the launch
      // One flop per output and per FSM for the pulses, so that the
      // partition boundary is crossed from flops (partitions page).
      reg [NFSM-1:0] clr_cp_q;
      reg [NFSM-1:0] launch_cp_q;
      reg [NFSM-1:0] s_we_cp_q;
      reg            clr_win_q;  // the FSMs see clr now: their last entries are dropped
      reg [     2:0] s_grp_cp_q;
      reg [LA_W-1:0] s_line_cp_q;
      reg [    12:0] wpos_cp_q;
      reg            cur_started_cp_q;
      reg [LA_W-1:0] wline_cp_q;
      reg            resident_cp_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clr_cp_q         <= {NFSM{1'b0}};
          launch_cp_q      <= {NFSM{1'b0}};
          s_we_cp_q        <= {NFSM{1'b0}};
          clr_win_q        <= 1'b0;
          cur_started_cp_q <= 1'b0;
          resident_cp_q    <= 1'b0;
        end else begin
          clr_cp_q         <= {NFSM{clr}};
          launch_cp_q      <= {NFSM{launch}} & used_q;
          s_we_cp_q        <= s_we;
          clr_win_q        <= clr;
          cur_started_cp_q <= cur_started;
          resident_cp_q    <= resident;
        end
      end

      always @(posedge clk) begin
        s_grp_cp_q  <= tag_rd_data[2:0];
        s_line_cp_q <= trk_rd_resp_line;
        wpos_cp_q   <= wpos_q;
        wline_cp_q  <= wline_q;
      end

      assign f_clr         = clr_cp_q;
      assign f_launch      = launch_cp_q;
      assign f_s_we        = s_we_cp_q;
      assign f_s_grp       = s_grp_cp_q;
      assign f_s_line      = s_line_cp_q;
      assign f_wpos        = wpos_cp_q;
      assign f_cur_started = cur_started_cp_q;
      assign f_wr_line     = wline_cp_q;
      assign f_resident    = resident_cp_q;
      assign fifo_clr      = clr | clr_win_q;
    end
  endgenerate

  // ------------------------------------------------------------ pass done
  reg [9:0] ostr_q;  // stripe on the bus
  reg       pdone_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ostr_q  <= 10'd0;
      pdone_q <= 1'b0;
    end else if (clr) begin
      ostr_q  <= 10'd0;
      pdone_q <= 1'b0;
    end else if (eos_fire) begin
      if (ostr_q == nstr_m1_q) pdone_q <= 1'b1;
      else ostr_q <= ostr_q + 10'd1;
    end
  end

  assign idp_pass_done = pdone_q;
  assign idp_idle = ((tst_q == T_IDLE) | (tst_q == T_END)) & (&f_idle) & ~mg_busy &
                    ~trk_v_q & ~tag_rd_valid;
  assign zero_skip = |f_zero_skip;
  assign stall_input = (|f_stall) | (lk_on_q & ~lk_pad & ~lk_allow);

  // pass_cfg is not used: the resident input carries PC_RESID
  wire unused_pass_cfg;
  assign unused_pass_cfg = &{1'b0, pass_cfg};

endmodule
