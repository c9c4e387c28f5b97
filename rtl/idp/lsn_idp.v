// ----------------------------------------------------------------------------
// lsn_idp: IDP manager. Decodes the compressed input rows of each stripe from
//          the pixel memory and sends their pixels column by column.
//
// Function: pass_start -> 16-cycle setup (channel bases g*CPG, writer
//           position not used) -> per stripe: row numbers and keep_row /
//           stripe_bot_row, launch of the row FSMs, trk lookups of every
//           (row, group) in order, then the next stripe once every FSM has
//           ended its row. The merge puts the FSM outputs on the pixel bus in
//           column order. idp_pass_done after the last stripe's eos bundle.
// Latency:  first pixel >= 24 cycles after pass_start (setup, lookup, fetch).
// Handshake: trk lookup valid/ready, answers in order; pixel-memory req/gnt
//           per FSM with data LSN_PM_RD_LAT after the grant; pixel bus
//           valid/ready from flops. See the IDP manager page.
// ----------------------------------------------------------------------------
module lsn_idp (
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
    pm_rd_req,
    pm_rd_gnt,
    pm_rd_addr,
    pm_rd_valid,
    pm_rd_data,
    pm_rd_ue,
    px_valid,
    px_ready,
    px_pix,
    px_value,
    px_chan,
    px_row,
    px_col,
    px_eoc,
    px_eos,
    idp_pass_done,
    idp_idle,
    zero_skip,
    stall_input
);
  `include "lsn_defs.vh"

  parameter integer LBD = 3;  // line FIFO depth per fetch lane (two per row FSM)
  parameter integer PXD = 4;  // pixel FIFO depth per row FSM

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
  input wire [9:0] wr_row;  // row being written; H when the map is complete
  input wire [2:0] wr_grp;
  input wire [LA_W-1:0] wr_line;  // next line to write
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
  input wire [LA_W-1:0] trk_rd_resp_line;
  // pixel-memory read ports, one per row FSM
  output wire [NFSM-1:0] pm_rd_req;
  input wire [NFSM-1:0] pm_rd_gnt;
  output wire [NFSM*LA_W-1:0] pm_rd_addr;
  input wire [NFSM-1:0] pm_rd_valid;  // LSN_PM_RD_LAT after the grant
  input wire [NFSM*128-1:0] pm_rd_data;  // corrected
  input wire [NFSM-1:0] pm_rd_ue;  // uncorrectable line
  // pixel bus
  output wire px_valid;
  input wire px_ready;
  output wire [3:0] px_pix;  // slot k holds a pixel
  output wire [4*16-1:0] px_value;
  output wire [4*10-1:0] px_chan;  // g*CPG + local channel
  output wire [4*3-1:0] px_row;  // stripe row r
  output wire [9:0] px_col;  // input column 0..W-1+PAD_RIGHT
  output wire px_eoc;  // column ends with this bundle
  output wire px_eos;  // stripe ends with this bundle
  // status and performance
  output wire idp_pass_done;  // level, cleared by pass_start
  output wire idp_idle;
  output wire zero_skip;  // a cycle that skipped zero segments
  output wire stall_input;  // a row FSM or a lookup waits on the writer

  generate
    if (NFSM != 8 || NGRP > 8) begin : g_bad_cfg
      $error("lsn_idp: 8 row FSMs and at most 8 groups");
    end
    if (LBD < 2 || PXD < 2) begin : g_bad_depth
      $error("lsn_idp: LBD and PXD must be at least 2");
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

  wire [NFSM-1:0] f_done;
  wire [NFSM-1:0] f_idle;
  wire all_done;
  wire lk_busy;

  assign all_done = &(f_done | ~used_q);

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

  // answers: an answer with no tag (a lookup from before a flush) is dropped
  wire [NFSM-1:0] s_we;
  assign s_we = (trk_rd_resp_valid & tag_rd_valid & ~clr) ?
                ({{(NFSM - 1) {1'b0}}, 1'b1} << tag_rd_data[5:3]) : {NFSM{1'b0}};

  // ------------------------------------------------------------ row FSMs
  wire [   NFSM-1:0] ent_valid;
  wire [   NFSM-1:0] ent_pop;
  wire [NFSM*56-1:0] ent_data;
  wire [   NFSM-1:0] f_zero_skip;
  wire [   NFSM-1:0] f_stall;
  wire               launch;

  assign launch = (tst_q == T_LAUNCH);

  genvar gi;
  generate
    for (gi = 0; gi < NFSM; gi = gi + 1) begin : g_fsm
      lsn_idp_rowfsm #(
          .NGRP(NGRP),
          .LA_W(LA_W),
          .LBD (LBD),
          .PXD (PXD),
          .LAT (LSN_PM_RD_LAT)
      ) u_rowfsm (
          .clk        (clk),
          .rst_n      (rst_n),
          .clr        (clr),
          .launch     (launch & used_q[gi]),
          .pad        (pad_q[gi]),
          .row_y      (row_y_q[gi*10+:10]),
          .ngrp_m1    (ngrp_m1_q),
          .int8       (int8_q),
          .n_full     (cpg_q),
          .n_last     (cpgl_q),
          .seg_full   (segf_q),
          .seg_last   (segl_q),
          .chbase     (chbase_q),
          .s_we       (s_we[gi]),
          .s_grp      (tag_rd_data[2:0]),
          .s_line     (trk_rd_resp_line),
          .wpos_q     (wpos_q),
          .cur_started(cur_started),
          .wr_line_q  (wline_q),
          .resident   (resident),
          .pm_rd_req  (pm_rd_req[gi]),
          .pm_rd_gnt  (pm_rd_gnt[gi]),
          .pm_rd_addr (pm_rd_addr[gi*LA_W+:LA_W]),
          .pm_rd_valid(pm_rd_valid[gi]),
          .pm_rd_data (pm_rd_data[gi*128+:128]),
          .pm_rd_ue   (pm_rd_ue[gi]),
          .ent_valid  (ent_valid[gi]),
          .ent_ready  (ent_pop[gi]),
          .ent_data   (ent_data[gi*56+:56]),
          .done       (f_done[gi]),
          .idle       (f_idle[gi]),
          .zero_skip  (f_zero_skip[gi]),
          .stall_input(f_stall[gi])
      );
    end
  endgenerate

  // ------------------------------------------------------------ merge
  wire mg_busy;
  wire mg_en;

  assign mg_en = (tst_q != T_IDLE) & (tst_q != T_SETUP);

  lsn_idp_merge #(
      .NFSM(NFSM)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .used     (used_q),
      .x_last   (x_last_q),
      .nstr_m1  (nstr_m1_q),
      .en       (mg_en),
      .ent_valid(ent_valid),
      .ent_pop  (ent_pop),
      .ent_data (ent_data),
      .px_valid (px_valid),
      .px_ready (px_ready),
      .px_pix   (px_pix),
      .px_value (px_value),
      .px_chan  (px_chan),
      .px_row   (px_row),
      .px_col   (px_col),
      .px_eoc   (px_eoc),
      .px_eos   (px_eos),
      .busy     (mg_busy)
  );

  // ------------------------------------------------------------ pass done
  reg  [9:0] ostr_q;  // stripe on the bus
  reg        pdone_q;
  wire       eos_fire;

  assign eos_fire = px_valid & px_ready & px_eos;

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
