// ----------------------------------------------------------------------------
// lsn_pre_sched: PRE column and unit scheduler (stage s0).
//
// Function: walks the columns of the pass (col 0..WCV-1 within stripe
//           0..NSTR-1). A column starts when every active slice holds it
//           (col_ready); it then issues one unit per cycle, unit group
//           q = 0..q_last (16 maps each: the map group in INT16 mode, half
//           q & 1 of slice group q >> 1 in INT8 mode) and row r = 0 (and 1 in
//           row-pair mode when the stripe's second row exists), with the
//           pooling window flags of the unit. In the cycle
//           of its last unit the column is consumed. A column that feeds no
//           stored pixel is consumed in one cycle without units. POOL_CEIL
//           needs no term: the stored sizes HO and WO say whether a cut
//           window is kept.
// Slots:    a unit that ends a window writes one chunk into the chunk FIFO
//           LAT cycles later; it is issued only while a FIFO slot is free
//           (slots -1 at issue, +1 per FIFO pop), so no later stage stalls.
// Latency:  issue and consume in the cycle col_ready is seen.
// ----------------------------------------------------------------------------
module lsn_pre_sched #(
    parameter integer QW    = 3,   // unit-group index width
    parameter integer SLOTS = 16   // chunk FIFO depth
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          pass_start,
    // layer and pass configuration (stable during the pass)
    input  wire          pool,
    input  wire [   9:0] hcv_m1,        // conv rows - 1
    input  wire [   9:0] wcv_m1,        // conv columns - 1
    input  wire [   9:0] ho_m1,         // stored rows - 1
    input  wire [   9:0] wo_m1,         // stored columns - 1
    input  wire [   9:0] nstr_m1,       // stripes - 1
    input  wire [QW-1:0] q_last,        // unit groups of the pass - 1
    input  wire [   4:0] cnt_last,      // maps in group Q-1 (1..16)
    // column buffers
    input  wire          col_ready,
    output wire          consume,
    // chunk FIFO slots
    input  wire          chunk_pop,
    // unit issued this cycle
    output wire          iss_valid,
    output wire [QW-1:0] iss_q,
    output wire          iss_row,
    output wire          iss_first,     // starts a pooling window
    output wire          iss_last,      // ends a window: writes a chunk
    output wire [   4:0] iss_cnt,       // valid maps of the unit
    output wire          iss_row_end,   // last chunk of the stored row
    output wire          iss_pass_end,  // last chunk of the pass
    // status
    output wire          running,       // pass started, columns outstanding
    output wire          ending         // the pass's last column is consumed this cycle
);

  localparam integer SLOT_W = $clog2(SLOTS + 1);
  localparam integer SLOTS_I = SLOTS;
  localparam [SLOT_W-1:0] SLOTS_INIT = SLOTS_I[SLOT_W-1:0];
  localparam [4:0] CNT_FULL = 5'd16;

  generate
    if (SLOTS < 2) begin : g_bad_slots
      $error("lsn_pre_sched: SLOTS must be at least 2");
    end
  endgenerate

  reg  [       9:0] col_q;
  reg  [       9:0] str_q;
  reg  [    QW-1:0] q_q;
  reg               r_q;
  reg               run_q;
  reg  [SLOT_W-1:0] slots_q;

  reg               row1_ok;
  reg               r_last;
  reg  [       9:0] xp;
  reg               skip;
  reg               first;
  reg               last;
  reg               unit_end_col;
  reg               last_col;
  wire              issue;
  wire              slot_ok;

  // ------------------------------------------------------------ column flags
  // row 1 of stripe s is conv row 2s+1; it exists when 2s+1 <= HCV-1
  always @(*) begin
    row1_ok = pool && ({1'b0, str_q, 1'b1} <= {2'b00, hcv_m1});
    r_last  = row1_ok;
    xp      = pool ? {1'b0, col_q[9:1]} : col_q;
    // stripes past the stored rows and the odd right column without
    // POOL_CEIL feed no stored pixel
    skip    = (str_q > ho_m1) || (xp > wo_m1);
  end

  // ------------------------------------------------------------ unit flags
  always @(*) begin
    first        = !pool || (!col_q[0] && !r_q);
    last         = !pool || ((col_q[0] || (col_q == wcv_m1)) && (r_q == r_last));
    unit_end_col = (r_q == r_last) && (q_q == q_last);
    last_col     = (col_q == wcv_m1) && (str_q == nstr_m1);
  end

  assign slot_ok = !last || (slots_q != {SLOT_W{1'b0}});
  assign issue   = run_q && col_ready && !skip && slot_ok;
  assign consume = run_q && col_ready && (skip || (issue && unit_end_col));

  // ------------------------------------------------------------ position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q <= 10'd0;
      str_q <= 10'd0;
      q_q   <= {QW{1'b0}};
      r_q   <= 1'b0;
      run_q <= 1'b0;
    end else if (flush || pass_start) begin
      col_q <= 10'd0;
      str_q <= 10'd0;
      q_q   <= {QW{1'b0}};
      r_q   <= 1'b0;
      run_q <= pass_start && !flush;
    end else if (consume) begin
      q_q <= {QW{1'b0}};
      r_q <= 1'b0;
      if (last_col) begin
        run_q <= 1'b0;
      end
      if (col_q == wcv_m1) begin
        col_q <= 10'd0;
        str_q <= str_q + 10'd1;
      end else begin
        col_q <= col_q + 10'd1;
      end
    end else if (issue) begin
      if (r_q != r_last) begin
        r_q <= 1'b1;
      end else begin
        r_q <= 1'b0;
        q_q <= q_q + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ FIFO slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= SLOTS_INIT;
    end else if (flush) begin
      slots_q <= SLOTS_INIT;
    end else begin
      slots_q <= slots_q - {{(SLOT_W - 1) {1'b0}}, issue && last}
                         + {{(SLOT_W - 1) {1'b0}}, chunk_pop};
    end
  end

  // ------------------------------------------------------------ outputs
  assign iss_valid    = issue;
  assign iss_q        = q_q;
  assign iss_row      = r_q;
  assign iss_first    = first;
  assign iss_last     = last;
  assign iss_cnt      = (q_q == q_last) ? cnt_last : CNT_FULL;
  assign iss_row_end  = last && (xp == wo_m1) && (q_q == q_last);
  assign iss_pass_end = last && (xp == wo_m1) && (q_q == q_last) && (str_q == ho_m1);
  assign running      = run_q;
  assign ending       = consume && last_col;

endmodule
