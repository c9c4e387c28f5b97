// ----------------------------------------------------------------------------
// tb_bnd_inj: lsn_bnd_inj against the partitions page, sections "Events,
// injection, performance and MBIST" and "Boundary cell ports", and the
// injection routing of the safety page.
//
// Per instance (W = 1, a parity request; W = 2, an inj_ecc pair):
//  * safety model: raises a request (a non-zero pattern) and holds it;
//    req_in is that level through the boundary flop (one cycle). It sees
//    done_out 0..2 cycles late (inj_done reaches it 1..3 cycles after the
//    unit's pulse). With once set it clears the request at the end of the
//    cycle it sees the done (safety page); without once it holds the
//    request for 5..60 cycles whatever the dones. Between requests the level
//    stays low for 1..10 cycles at safety. once is changed between requests,
//    and in one more case: a request held without once (a late request)
//    gets once set over it while it is still held, after the unit has
//    taken it without once. The unit stops writing for 4 cycles before, so
//    that no done of the injections without once is on its way to safety,
//    and writes again from the cycle once reaches the cell; from there the
//    request is a once request.
//  * unit model: writes every cycle or at a random rate; a write with
//    req_unit non-zero injects req_unit and pulses done_unit in that cycle
//    (as lsn_ram_1p_ecc: write enable AND the request).
// Checked every cycle: done_out is done_unit of the cycle before; req_unit
// equals req_in except while masked, where the mask is set by a done_unit
// with once and cleared by req_in low (so with once exactly one injection
// per request, with the requested pattern, and without once an injection on
// every write while the request is held); with once, each request is
// injected exactly once, a late request exactly once after once is set over
// it; reset clears the mask.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_bnd_inj_env #(
    parameter int W = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  int   wr_pct,    // unit write probability
    input  int   once_pct,  // probability that a request is a once request
    input  int   late_pct,  // probability that a request without once gets it while held
    output int   errs,
    output int   n_req,
    output int   n_inj,
    output int   n_once,
    output int   n_late
);
  logic [W-1:0] req_in;
  logic         once;
  wire          done_out;
  wire  [W-1:0] req_unit;
  wire          done_unit;
  logic         wr;

  lsn_bnd_inj #(
      .W(W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (req_in),
      .once     (once),
      .done_out (done_out),
      .req_unit (req_unit),
      .done_unit(done_unit)
  );

  assign done_unit = wr && (req_unit != '0);

  // safety model
  logic [W-1:0] s_req;  // safety's register
  logic s_once = 1'b0;  // safety's once level, changed only when a request is raised
  int s_low;  // cycles left low before the next request
  int s_hold;  // once clear: cycles left holding the request
  int d_late;  // extra cycles from done_out to safety
  logic [3:0] done_hist;  // done_out of the last cycles, bit i = i cycles ago
  bit req_late;  // the current request gets once set over it while held
  int late_st;  // 0: none, 1: unit quiet before once, 2: once set, not yet at the cell
  int q_left;  // quiet cycles left
  bit wr_off;  // the unit does not write
  // checks
  bit mask;  // model of the cell's mask
  int inj_this;  // injections of the current request
  bit req_once;  // the current request is a once request
  bit pending;  // a request is held at safety
  longint cyc = 0;
  logic done_q;

  initial begin
    errs   = 0;
    n_req  = 0;
    n_inj  = 0;
    n_once = 0;
    n_late = 0;
  end

  task automatic err(input string what);
    errs++;
    if (errs <= 10) $display("[%0t] W %0d cycle %0d: %s", $time, W, cyc, what);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_req = '0;
      s_low = 2;
      pending = 1'b0;
      mask = 1'b0;
      done_hist = '0;
      done_q = 1'b0;
      inj_this = 0;
      req_once = 1'b0;  // a request cut by the reset is not counted
      req_late = 1'b0;
      late_st = 0;
      wr_off = 1'b0;
    end else begin
      cyc++;
      // cell outputs of this cycle
      if (done_out !== done_q)
        err($sformatf("done_out %b, done_unit one cycle before %b", done_out, done_q));
      if (req_unit !== (mask ? '0 : req_in))
        err($sformatf("req_unit %b with req_in %b, once %b, mask %b", req_unit, req_in, once, mask
            ));
      if (done_unit) begin
        n_inj++;
        inj_this++;
        if (req_unit !== req_in) err($sformatf("injected %b, requested %b", req_unit, req_in));
      end
      if (!once && wr && req_in != '0 && !done_unit)
        err("write without injection while a request is held without once");
      // mask model: set by a done with once, cleared by the request seen low
      if (done_unit && once) mask = 1'b1;
      else if (req_in == '0) mask = 1'b0;
      done_q = done_unit;
      // safety: sees done_out d_late cycles late
      done_hist = {done_hist[2:0], done_out};
      if (pending) begin
        if (late_st == 1) begin
          // unit quiet: every done of the injections without once has reached safety
          if (--q_left == 0) begin
            s_once    = 1'b1;
            req_once  = 1'b1;
            late_st   = 2;
            inj_this  = 0;
            done_hist = '0;
            n_late++;
          end
        end else if (late_st == 2) begin
          // once set over the held request: the unit writes again once the cell sees it
          if (once) begin
            late_st = 0;
            wr_off  = 1'b0;
          end
        end else if (req_once) begin
          if (done_hist[d_late]) begin
            s_req   = '0;
            pending = 1'b0;
            s_low   = $urandom_range(1, 10);
          end
        end else if (--s_hold == 0) begin
          if (req_late) begin
            req_late = 1'b0;
            late_st  = 1;
            q_left   = 4;
            wr_off   = 1'b1;
          end else begin
            s_req   = '0;
            pending = 1'b0;
            s_low   = $urandom_range(1, 10);
          end
        end
      end else if (s_low > 0) begin
        s_low--;
      end else if (req_in == '0) begin
        // new request once the last one is gone at the cell (req_in low)
        if (n_req > 0 && req_once && inj_this != 1)
          err($sformatf("once request injected %0d times", inj_this));
        inj_this = 0;
        req_once = ($urandom_range(99) < once_pct);
        req_late = !req_once && ($urandom_range(99) < late_pct);
        n_once += req_once;
        d_late = $urandom_range(0, 2);
        s_hold = $urandom_range(5, 60);
        s_req = W'($urandom_range(1, (1 << W) - 1));
        s_once = req_once;
        done_hist = '0;  // dones of the last request are not this one's
        pending = 1'b1;
        n_req++;
      end
    end
  end

  // drive at the falling edge: req_in and once are safety's registers one cycle late (the
  // boundary flops)
  logic [W-1:0] s_req_q;
  logic s_once_q;
  always @(negedge clk) begin
    if (!rst_n) begin
      req_in   <= '0;
      once     <= 1'b0;
      wr       <= 1'b0;
      s_req_q  <= '0;
      s_once_q <= 1'b0;
    end else begin
      req_in   <= s_req_q;
      s_req_q  <= s_req;
      once     <= s_once_q;
      s_once_q <= s_once;
      wr       <= !wr_off && ($urandom_range(99) < wr_pct);
    end
  end
endmodule

module tb_bnd_inj;
  localparam string NAME = "tb_bnd_inj";
  int unsigned seed = 32'h0B4D_0031;  // +seed=N overrides it

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  int wr_pct = 100;
  int once_pct = 100;
  int late_pct = 0;
  int errs[2];
  int n_req[2];
  int n_inj[2];
  int n_once[2];
  int n_late[2];

  tb_bnd_inj_env #(
      .W(1)
  ) u_w1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_pct  (wr_pct),
      .once_pct(once_pct),
      .late_pct(late_pct),
      .errs    (errs[0]),
      .n_req   (n_req[0]),
      .n_inj   (n_inj[0]),
      .n_once  (n_once[0]),
      .n_late  (n_late[0])
  );
  tb_bnd_inj_env #(
      .W(2)
  ) u_w2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_pct  (wr_pct),
      .once_pct(once_pct),
      .late_pct(late_pct),
      .errs    (errs[1]),
      .n_req   (n_req[1]),
      .n_inj   (n_inj[1]),
      .n_once  (n_once[1]),
      .n_late  (n_late[1])
  );

  initial begin
    int total;
    if ($value$plusargs("seed=%d", seed)) $display("%s: seed %0d", NAME, seed);
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // once requests, unit writing every cycle (the request is still seen after the done)
    wr_pct = 100;
    once_pct = 100;
    repeat (2000) @(negedge clk);
    // once requests, random writes
    wr_pct = 30;
    repeat (2000) @(negedge clk);
    // requests held without once, then mixed
    once_pct = 0;
    wr_pct   = 70;
    repeat (2000) @(negedge clk);
    // once set over held requests, unit writing every cycle, then at random
    once_pct = 0;
    late_pct = 100;
    wr_pct   = 100;
    repeat (2000) @(negedge clk);
    wr_pct = 40;
    repeat (2000) @(negedge clk);
    once_pct = 50;
    late_pct = 40;
    for (int ph = 0; ph < 4; ph++) begin
      wr_pct = (ph % 2 == 0) ? 100 : $urandom_range(5, 90);
      repeat (1500) @(negedge clk);
      if (ph == 1) begin
        // reset between clock edges, requests possibly masked
        #0.3 rst_n = 1'b0;
        repeat (3) @(negedge clk);
        #0.3 rst_n = 1'b1;
      end
    end
    repeat (10) @(negedge clk);
    total = 0;
    for (int i = 0; i < 2; i++) begin
      $display("%s: W %0d: %0d requests (%0d once, %0d with once set while held), %0d injections",
               NAME, i + 1, n_req[i], n_once[i], n_late[i], n_inj[i]);
      total += errs[i];
      if (n_req[i] < 100 || n_once[i] < 50 || n_late[i] < 50) total++;
    end
    if (total == 0) $display("TEST PASSED %s", NAME);
    else $display("TEST FAILED %s: %0d errors", NAME, total);
    $finish;
  end
endmodule
