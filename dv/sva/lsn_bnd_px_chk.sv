// ----------------------------------------------------------------------------
// lsn_bnd_px_chk: bound checker of the pixel-FIFO boundary of the input side,
// bound to lsn_part_idp (the pixel FIFOs and the merge): the row FSMs' entry
// links into the pixel FIFOs, the pops returned to the row FSMs, and the
// merge's pixel bus to the allocator.
//
// Written from the partitions page (section Input side: Row FSM boundary,
// Pixel FIFO; IDP-control partition) and the IDP page (Pipeline, stage MG;
// Row FSM; Errors); it sees the crossing signals only. Entry fields {eor, eoc,
// pix[1:0], chan1, chan0, value1, value0} as the entry port carries them.
// Clear: clr (flush or pass start as the partition sees it, cycle T) opens
// a window of CLR_LEN cycles (T, T+1); an entry sent in the window is dropped
// and every FIFO is empty after it.
// Links: a shadow occupancy per FIFO (+1 per entry sent, -1 per pop of the
// merge, HAVE_POP, else per pop returned one cycle later) stays within DEPTH
// and a pop takes only an entry written before; a shadow of the row FSM's
// credit count (entries sent, pops not yet returned: the row FSM keeps the
// FIFO's credits, as many as its depth) stays within CRED; a pop returned to
// a row FSM only for an entry it sent; each returned pop is the merge's pop
// of the cycle before (HAVE_POP).
// Pixel bus: payload held until ready; empty in the two cycles after clr.
// Scoreboard: every pixel on the bus is the next pixel entry of its row FSM
// (stripe row = FSM index) in that FSM's send order, of the stripe and column
// on the bus; at most two FSMs and one entry per FSM in a bundle; a bundle
// with px_eoc only once every used FSM has sent its end of the column (eoc,
// or eor for this and every later column; the last column only by eor), with
// no pixel of the column left behind; px_eos only when every used FSM has
// ended its row; a pass starts with nothing left of the last one.
// ----------------------------------------------------------------------------
module lsn_bnd_px_chk #(
    parameter int NFSM     = 8,
    parameter int LCW      = 409,
    parameter int DEPTH    = 5,    // LSN_BND_PX_DEPTH
    parameter int CRED     = 5,    // the row FSM's credits: the FIFO's depth
    parameter int CLR_LEN  = 2,    // pixel-FIFO clear window
    parameter bit HAVE_POP = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               pass_start,
    input logic [    LCW-1:0] layer_cfg,
    // entry links (row FSM -> pixel FIFO) and returned pops
    input logic [   NFSM-1:0] ent_valid,
    input logic [NFSM*56-1:0] ent_data,
    input logic [   NFSM-1:0] ent_pop,      // merge pops (HAVE_POP)
    input logic [   NFSM-1:0] ent_pop_ret,  // pops at the row FSMs
    // pixel bus
    input logic               px_valid,
    input logic               px_ready,
    input logic [        3:0] px_pix,
    input logic [   4*16-1:0] px_value,
    input logic [   4*10-1:0] px_chan,
    input logic [    4*3-1:0] px_row,
    input logic [        9:0] px_col,
    input logic               px_eoc,
    input logic               px_eos
);
  `include "lsn_defs.vh"

  localparam int EW = 56;
  localparam int E_V0 = 0;
  localparam int E_V1 = 16;
  localparam int E_C0 = 32;
  localparam int E_C1 = 42;
  localparam int E_PV = 52;
  localparam int E_EOC = 54;
  localparam int E_EOR = 55;

  // ------------------------------------------------------------ layer constants
  logic [3:0] nr;  // stripe rows: kh, or kh+1 with pooling
  logic [NFSM-1:0] used;
  logic [9:0] x_last;
  assign nr = 4'(layer_cfg[LC_KH_M1+:LC_KH_M1_W]) + 4'd1 + 4'(layer_cfg[LC_POOL]);
  assign x_last = 10'(layer_cfg[LC_W_M1+:LC_W_M1_W]) + 10'(layer_cfg[LC_PADR+:LC_PADR_W]);
  for (genvar r = 0; r < NFSM; r++) begin : g_used
    assign used[r] = (r < int'(nr));
  end

  // ------------------------------------------------------------ clear window
  logic clr;
  int   clr_left;
  logic win;
  logic clr_q;
  logic clr_qq;
  assign clr = flush || pass_start;
  assign win = clr || (clr_left > 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_left <= 0;
      clr_q    <= 1'b0;
      clr_qq   <= 1'b0;
    end else begin
      clr_left <= clr ? CLR_LEN - 1 : ((clr_left > 0) ? clr_left - 1 : 0);
      clr_q    <= clr;
      clr_qq   <= clr_q;
    end
  end

  // ------------------------------------------------------------ links
  int   occ   [NFSM];  // FIFO entries at the start of the cycle
  int   cnt   [NFSM];  // the row FSM's count: entries sent, pops not yet returned
  logic push_q[NFSM];
  logic pop_now[NFSM];  // the FIFO's pop of this cycle (the merge's, or seen returned)

  for (genvar r = 0; r < NFSM; r++) begin : g_link
    // Without the merge's pop, a pop is seen one cycle late: occ is then
    // the row FSM's count, an upper bound of the FIFO's occupancy.
    assign pop_now[r] = HAVE_POP ? ent_pop[r] : (ent_pop_ret[r] && !clr_qq);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occ[r]    <= 0;
        cnt[r]    <= 0;
        push_q[r] <= 1'b0;
      end else begin
        push_q[r] <= ent_valid[r] && !win;
        if (win) begin
          occ[r] <= 0;
          cnt[r] <= 0;
        end else begin
          occ[r] <= occ[r] + int'(ent_valid[r]) - int'(pop_now[r]);
          cnt[r] <= cnt[r] + int'(ent_valid[r]) - int'(ent_pop_ret[r] && !clr_qq);
        end
      end
    end

    // no entry into a full FIFO (its write port has no ready)
    a_fifo_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        !win && ent_valid[r] |-> (occ[r] + 1 <= DEPTH))
    else
      $error(
          "lsn_bnd_px: pixel FIFO %0d: entry sent with %0d entries held (depth %0d)",
          r,
          occ[r],
          DEPTH
      );

    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !win && ent_valid[r] |-> (cnt[r] + 1 <= CRED))
    else
      $error("lsn_bnd_px: row FSM %0d sent an entry without a credit (%0d outstanding)", r, cnt[r]);

    if (HAVE_POP) begin : g_pop
      a_pop_nonempty :
      assert property (@(posedge clk) disable iff (!rst_n) ent_pop[r] && !win |-> (occ[r] >= 1))
      else $error("lsn_bnd_px: pop of the empty pixel FIFO %0d", r);

      a_pop_lat :
      assert property (@(posedge clk) disable iff (!rst_n) 1 |=> ent_pop_ret[r] == $past(
          ent_pop[r]
      ))
      else $error("lsn_bnd_px: pop of FIFO %0d not returned in the next cycle", r);
    end

    // a pop returned in this cycle was taken in the last one from a FIFO
    // that held an entry written before that cycle
    a_pop_ret_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_pop_ret[r] && !win && !clr_qq |-> (cnt[r] - int'(push_q[r]) >= 1))
    else $error("lsn_bnd_px: pop returned to row FSM %0d without an entry sent", r);

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {ent_valid[r], ent_pop_ret[r]}
    ) && (!ent_valid[r] || !$isunknown(
        ent_data[r*EW+:EW]
    )))
    else $error("lsn_bnd_px: unknown entry link %0d", r);

    a_unused_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !win && !used[r] |-> !ent_valid[r])
    else $error("lsn_bnd_px: row FSM %0d is not a stripe row of the layer but sent an entry", r);
  end

  // ------------------------------------------------------------ pixel bus
  logic [131:0] px_payload;
  logic px_fire;
  assign px_payload = {px_pix, px_value, px_chan, px_row, px_col, px_eoc, px_eos};
  assign px_fire = px_valid && px_ready;

  a_px_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      px_valid && !px_ready && !clr |=> px_valid && $stable(
      px_payload
  ))
  else $error("lsn_bnd_px: pixel bus changed before px_ready");

  a_px_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {px_valid, px_ready}
  ) && (!px_valid || !$isunknown(
      px_payload
  )))
  else $error("lsn_bnd_px: unknown pixel bus");

  a_clr_bus_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clr_q || clr_qq |-> !px_valid)
  else $error("lsn_bnd_px: a bundle on the pixel bus within two cycles after a clear");

  a_px_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) px_valid |-> (px_pix != 4'd0) || px_eoc)
  else $error("lsn_bnd_px: bundle with neither pixels nor eoc");

  a_px_eos_eoc :
  assert property (@(posedge clk) disable iff (!rst_n) px_valid && px_eos |-> px_eoc)
  else $error("lsn_bnd_px: px_eos without px_eoc");

  // ------------------------------------------------------------ scoreboard
  typedef struct packed {
    logic [1:0]  pix;
    logic [15:0] v0;
    logic [15:0] v1;
    logic [9:0]  c0;
    logic [9:0]  c1;
    logic        eoc;
    logic        eor;
    logic [15:0] stripe;
    logic [9:0]  col;
  } ent_t;

  ent_t q[NFSM][$];
  logic [15:0] ps_stripe[NFSM];  // send side: stripe and column of the next entry
  logic [9:0] ps_col[NFSM];
  logic [15:0] bs_stripe;  // bus side: stripe and column on the bus
  logic [9:0] bs_col;
  logic [NFSM-1:0] ended_col;  // FSM has ended column bs_col
  logic [NFSM-1:0] ended_row;  // FSM has ended its row in stripe bs_stripe
  int n_pix = 0;
  int n_bundle = 0;
  int n_two = 0;
  int n_inflight = 0;
  int n_stall = 0;
  int n_full = 0;
  int n_push_pop = 0;
  int q_total;  // entries sent and not yet on the bus

  always_comb begin
    q_total = 0;
    for (int r = 0; r < NFSM; r++) q_total += q[r].size();
  end

  function automatic ent_t decode(input logic [EW-1:0] d, input logic [15:0] s,
                                  input logic [9:0] c);
    ent_t e;
    e.pix    = d[E_PV+:2];
    e.v0     = d[E_V0+:16];
    e.v1     = d[E_V1+:16];
    e.c0     = d[E_C0+:10];
    e.c1     = d[E_C1+:10];
    e.eoc    = d[E_EOC];
    e.eor    = d[E_EOR];
    e.stripe = s;
    e.col    = c;
    return e;
  endfunction

  function automatic string ent_str(input ent_t e);
    return $sformatf(
        "{stripe %0d col %0d pix %b v %04h/%04h c %0d/%0d eoc %b eor %b}",
        e.stripe,
        e.col,
        e.pix,
        e.v0,
        e.v1,
        e.c0,
        e.c1,
        e.eoc,
        e.eor
    );
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin : p_sb
    if (!rst_n) begin
      for (int r = 0; r < NFSM; r++) begin
        q[r].delete();
        ps_stripe[r] <= '0;
        ps_col[r]    <= '0;
      end
      bs_stripe <= '0;
      bs_col    <= '0;
      ended_col <= '0;
      ended_row <= '0;
    end else if (win) begin
      // pass start: every entry of the last pass has left on the bus
      if (clr && !flush && clr_left == 0) begin
        for (int r = 0; r < NFSM; r++) begin
          a_pass_clean :
          assert (q[r].size() == 0)
          else
            $error(
                "lsn_bnd_px: pass start with %0d entries of row FSM %0d not on the bus%s",
                q[r].size(),
                r,
                (q[r].size() != 0) ? {": ", ent_str(
                    q[r][0]
                )} : ""
            );
        end
      end
      if (clr && flush && (q_total != 0 || px_valid)) n_inflight <= n_inflight + 1;
      for (int r = 0; r < NFSM; r++) begin
        q[r].delete();
        ps_stripe[r] <= '0;
        ps_col[r]    <= '0;
      end
      bs_stripe <= '0;
      bs_col    <= '0;
      ended_col <= '0;
      ended_row <= '0;
    end else begin
      logic [NFSM-1:0] ec;
      logic [NFSM-1:0] er;
      // ---- send side
      for (int r = 0; r < NFSM; r++) begin
        if (ent_valid[r]) begin
          ent_t e;
          e = decode(ent_data[r*EW+:EW], ps_stripe[r], ps_col[r]);
          a_ent_content :
          assert (e.pix != 2'b00 || e.eoc || e.eor)
          else $error("lsn_bnd_px: row FSM %0d sent an entry with neither pixels nor a marker", r);
          a_ent_eoc_last :
          assert (!(e.eoc && !e.eor && ps_col[r] >= x_last))
          else
            $error(
                "lsn_bnd_px: row FSM %0d ended column %0d (last %0d) without end of row",
                r,
                ps_col[r],
                x_last
            );
          q[r].push_back(e);
          if (e.eor) begin
            ps_stripe[r] <= ps_stripe[r] + 16'd1;
            ps_col[r]    <= '0;
          end else if (e.eoc) begin
            ps_col[r] <= ps_col[r] + 10'd1;
          end
        end
      end
      // ---- bus side
      ec = ended_col;
      er = ended_row;
      if (px_fire) begin
        int nf;
        int npx;
        nf  = 0;
        npx = 0;
        n_bundle <= n_bundle + 1;
        a_bus_col :
        assert (px_col == bs_col)
        else $error("lsn_bnd_px: bundle of column %0d while column %0d is open", px_col, bs_col);
        for (int r = 0; r < NFSM; r++) begin
          logic [15:0] v [2];
          logic [ 9:0] c [2];
          int          k;
          k = 0;
          for (int s = 0; s < 4; s++) begin
            if (px_pix[s] && px_row[s*3+:3] == 3'(r)) begin
              if (k < 2) begin
                v[k] = px_value[s*16+:16];
                c[k] = px_chan[s*10+:10];
              end
              k++;
            end
          end
          if (k != 0) begin
            nf++;
            npx += k;
            a_bus_one_entry :
            assert (k <= 2)
            else $error("lsn_bnd_px: %0d pixels of row FSM %0d in one bundle", k, r);
            a_bus_used :
            assert (used[r])
            else $error("lsn_bnd_px: pixel of row FSM %0d, not a stripe row of the layer", r);
            if (q[r].size() == 0) begin
              a_bus_sent :
              assert (0)
              else
                $error(
                    "lsn_bnd_px: pixel of row FSM %0d (col %0d chan %0d value %04h) %s",
                    r,
                    px_col,
                    c[0],
                    v[0],
                    "that the FSM never sent"
                );
            end else begin
              ent_t e;
              int   ne;
              e  = q[r].pop_front();
              ne = int'(e.pix[0]) + int'(e.pix[1]);
              a_bus_order :
              assert (e.stripe == bs_stripe && e.col == bs_col && !er[r] && !ec[r])
              else
                $error(
                    "lsn_bnd_px: row FSM %0d: bundle of stripe %0d column %0d %s %s",
                    r,
                    bs_stripe,
                    bs_col,
                    "carries its entry",
                    ent_str(
                        e
                    )
                );
              // the pixels of the entry, in either slot order
              a_bus_pixels :
              assert (ne == k && ((k == 1 && v[0] == (e.pix[0] ? e.v0 : e.v1) &&
                                   c[0] == (e.pix[0] ? e.c0 : e.c1)) ||
                                  (k == 2 && ((v[0] == e.v0 && c[0] == e.c0 &&
                                               v[1] == e.v1 && c[1] == e.c1) ||
                                              (v[0] == e.v1 && c[0] == e.c1 &&
                                               v[1] == e.v0 && c[1] == e.c0)))))
              else
                $error(
                    "lsn_bnd_px: row FSM %0d: bundle pixels (%0d: %04h@%0d %04h@%0d) %s %s",
                    r,
                    k,
                    v[0],
                    c[0],
                    v[1],
                    c[1],
                    "are not its next entry",
                    ent_str(
                        e
                    )
                );
              if (e.eor) er[r] = 1'b1;
              if (e.eoc || e.eor) ec[r] = 1'b1;
            end
          end
        end
        if (nf == 2) n_two <= n_two + 1;
        n_pix <= n_pix + npx;
        a_bus_two_fsm :
        assert (nf <= 2)
        else $error("lsn_bnd_px: pixels of %0d row FSMs in one bundle", nf);
        if (px_eoc) begin
          // every used FSM ends the column: its markers of the column are taken
          for (int r = 0; r < NFSM; r++) begin
            if (used[r]) begin
              while (!ec[r] && !er[r] && q[r].size() != 0 &&
                     q[r][0].stripe == bs_stripe && q[r][0].col == bs_col) begin
                ent_t e;
                e = q[r].pop_front();
                a_bus_lost :
                assert (e.pix == 2'b00)
                else
                  $error(
                      "lsn_bnd_px: column %0d ended without the pixels of row FSM %0d %s",
                      bs_col,
                      r,
                      ent_str(
                          e
                      )
                  );
                if (e.eor) er[r] = 1'b1;
                if (e.eoc || e.eor) ec[r] = 1'b1;
              end
              a_bus_eoc :
              assert (er[r] || (ec[r] && bs_col != x_last))
              else
                $error(
                    "lsn_bnd_px: column %0d ended before row FSM %0d ended it (%s)",
                    bs_col,
                    r,
                    (bs_col == x_last) ? "no end of row" : "no marker sent"
                );
            end
          end
          a_bus_eos :
          assert (px_eos == (bs_col == x_last))
          else $error("lsn_bnd_px: px_eos %b on column %0d (last %0d)", px_eos, bs_col, x_last);
          if (px_eos) begin
            bs_stripe <= bs_stripe + 16'd1;
            bs_col    <= '0;
            ec = '0;
            er = '0;
          end else begin
            bs_col <= bs_col + 10'd1;
            ec = er;
          end
        end
      end
      ended_col <= ec;
      ended_row <= er;
    end
  end

  // corner cases, any row FSM: its FIFO without credit, a push and a pop in
  // one cycle (the pop returned one cycle later)
  logic [NFSM-1:0] full_now;
  logic [NFSM-1:0] nocred_now;
  logic [NFSM-1:0] push_pop_now;
  for (genvar r = 0; r < NFSM; r++) begin : g_cov
    assign full_now[r] = !win && (occ[r] == DEPTH);
    assign nocred_now[r] = !win && (cnt[r] == CRED);
    assign push_pop_now[r] = !win && ent_valid[r] && pop_now[r] && (occ[r] >= 1);
  end

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_now != '0);
  c_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) nocred_now != '0);
  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push_pop_now != '0);
  c_bus_stall :
  cover property (@(posedge clk) disable iff (!rst_n) px_valid && !px_ready);

  always_ff @(posedge clk) begin
    if (rst_n && px_valid && !px_ready) n_stall <= n_stall + 1;
    if (rst_n && full_now != '0) n_full <= n_full + 1;
    if (rst_n && push_pop_now != '0) n_push_pop <= n_push_pop + 1;
  end

  c_flush_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) flush && ((q_total != 0) || px_valid));

  final begin
    if (n_bundle != 0 || n_inflight != 0) begin
      $display("[lsn_bnd_px_chk] %m: %0d bundles, %0d pixels, %0d with two FSMs,", n_bundle, n_pix,
               n_two);
      $display("[lsn_bnd_px_chk]   %0d stalled cycles, %0d FIFO-full cycles, %0d %s, %0d %s",
               n_stall, n_full, n_push_pop, "push-and-pop cycles", n_inflight,
               "flushes with entries in flight");
    end
  end

endmodule

bind lsn_part_idp lsn_bnd_px_chk #(
    .NFSM    (NFSM),
    .LCW     (LCW),
    .DEPTH   (LSN_BND_PX_DEPTH),
    .HAVE_POP(1'b1)
) u_lsn_bnd_px_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .pass_start (pass_start),
    .layer_cfg  (layer_cfg),
    .ent_valid  (f_ent_valid),
    .ent_data   (f_ent_data),
    .ent_pop    (ent_pop),
    .ent_pop_ret(f_ent_pop),
    .px_valid   (px_valid),
    .px_ready   (px_ready),
    .px_pix     (px_pix),
    .px_value   (px_value),
    .px_chan    (px_chan),
    .px_row     (px_row),
    .px_col     (px_col),
    .px_eoc     (px_eoc),
    .px_eos     (px_eos)
);
