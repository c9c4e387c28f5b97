// ----------------------------------------------------------------------------
// lsn_trk: input tracker: row-start lines, ring tail, residency.
//
// Function: lsn_ram_1r1w_ecc of ROWS*8 x LA_W, entry {row[8:0], group[2:0]}
//           = start line of that (row, group) pair, written by the unpacker
//           (no back-pressure). The read port serves tail lookups first and
//           the idp second. tail_line = start of (keep_row, 0); while that
//           pair is not yet written the tail follows the writer's row starts.
// Handshake: idp rd_valid/rd_ready (rd_ready from flops, low only in a cycle
//           with a tail lookup); rd_resp_valid exactly 3 cycles after an
//           accepted read (address register, RAM, decode register), in
//           order, no back-pressure; RAM ports driven from registers.
// Latency:  keep_row change in cycle n -> new tail_line in n+5; tail_stable
//           (flop) is low from n+1 until then.
// Residency: trk_resident = last pair's start written and no wr_wrap_ev since
//           the last streamed pass_start.
// Errors:   ce_ev / ue_ev from flops, err_addr = entry address; rd_busy
//           while a tail lookup is due or a read (also one a flush cancelled)
//           is in a RAM stage: its event comes by the first cycle it is low.
// ----------------------------------------------------------------------------
module lsn_trk #(
    parameter integer LINES = `LSN_PM_LINES,
    parameter integer ROWS  = `LSN_TRK_ROWS,
    parameter integer LCW   = 409,            // LC_W of lsn_defs.vh
    parameter integer PCW   = 140             // PC_W of lsn_defs.vh
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // control
    input  wire                     flush,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [          LCW-1:0] layer_cfg,      // H_M1 and NGRP_M1 are used
    input  wire [          PCW-1:0] pass_cfg,       // RESID is used
    // verilator lint_on UNUSEDSIGNAL
    input  wire                     pass_start,
    // row starts from the unpacker
    input  wire                     trk_wr_valid,
    input  wire [              8:0] trk_wr_row,
    input  wire [              2:0] trk_wr_grp,
    input  wire [$clog2(LINES)-1:0] trk_wr_line,
    input  wire                     wr_wrap_ev,
    // ring tail
    input  wire [              9:0] keep_row,       // first row still needed (idp)
    output wire [$clog2(LINES)-1:0] tail_line,
    output wire                     tail_stable,
    // idp read port
    input  wire                     rd_valid,
    output wire                     rd_ready,
    input  wire [              8:0] rd_row,
    input  wire [              2:0] rd_grp,
    output wire                     rd_resp_valid,
    output wire [$clog2(LINES)-1:0] rd_resp_line,
    // residency
    output wire                     trk_resident,
    // ECC errors and injection
    output wire                     ce_ev,
    output wire                     ue_ev,
    output wire [             39:0] err_addr,
    output wire                     rd_busy,        // a lookup due or a RAM read in flight
    input  wire [              1:0] inj_ecc,
    output wire                     inj_done,
    // test
    input  wire                     scan_en,
    input  wire                     mbist_en,
    input  wire [              7:0] mbist_id,
    input  wire [             15:0] mbist_addr,
    input  wire                     mbist_we,
    input  wire [            143:0] mbist_wdata,
    output wire [            143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer LA_W = $clog2(LINES);
  localparam integer DEPTH = ROWS * LSN_MAX_GROUPS;
  localparam integer EA_W = $clog2(DEPTH);  // entry address
  localparam integer ROW_W = 10;  // keep_row, started count
  localparam integer RAM_CP = 8;  // RAM port register copies (32 macro tiles)

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_trk: LCW/PCW differ from LC_W/PC_W");
    end
    if (ROWS != 512 || LSN_MAX_GROUPS != 8) begin : g_bad_rows
      $error("lsn_trk: the ports carry row[8:0] and group[2:0]: ROWS = 512, 8 groups");
    end
    if ((1 << LA_W) != LINES) begin : g_bad_lines
      $error("lsn_trk: LINES must be a power of two");
    end
  endgenerate

  wire [8:0] h_m1 = layer_cfg[LC_H_M1+:9];  // H <= 512
  wire [2:0] ngrp_m1 = layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W];
  wire resid = pass_cfg[PC_RESID];
  wire clr = flush | (pass_start & ~resid);  // streamed pass start or flush

  // ---------------------------------------------------------------- state
  reg [ROW_W-1:0] keep_q;  // last keep_row seen
  reg [ROW_W-1:0] started_q;  // rows whose group-0 start is written
  reg [LA_W-1:0] last_start_q;  // line of the most recent write
  reg [LA_W-1:0] tail_q;
  reg follow_q;  // keep row not started: tail follows writes
  reg need_q;  // a tail lookup of {keep_q, 0} is due
  reg [2:0] tl_pipe_q;  // tail lookup in address / RAM / decode stage
  reg [2:0] id_pipe_q;  // idp read in address / RAM / decode stage
  reg [2:0] rd_pipe_q;  // any read in address / RAM / decode stage, not cleared
  reg stable_q;
  reg mapped_q;  // start of (H-1, NGRP-1) written
  reg wrapped_q;
  reg ce_q;
  reg ue_q;
  reg [EA_W-1:0] err_ea_q;

  reg [ROW_W-1:0] started_d;
  reg [LA_W-1:0] tail_d;
  reg follow_d;
  reg need_d;
  reg stable_d;

  // ---------------------------------------------------------------- RAM
  // The RAM ports are registers: a read accepted in cycle n (idp read or
  // tail lookup) is in rd_en_q / rd_addr_q in n+1, the RAM access, and its
  // decoded word in n+3. Writes go through the same one-cycle register, so
  // reads and writes keep their order at the RAM: a read accepted after a
  // write reaches the RAM after it, and a read never meets the write of its
  // entry in the same cycle (the idp does not read an entry in the cycle it
  // is written, and a tail lookup only follows the entry's write).
  // The port registers have RAM_CP identical copies, each driving the macro
  // tiles of one eighth of the entries (lsn_ram_1r1w, Copies), so that no
  // register drives all 32 tiles; they are kept apart in synthesis.
  wire issue;  // tail lookup this cycle
  wire id_rd;  // idp read accepted this cycle
  wire rd_en_d;
  wire [EA_W-1:0] rd_addr_d;
  wire [RAM_CP-1:0] rd_en_q;  // RAM port registers, RAM_CP copies
  wire [RAM_CP*EA_W-1:0] rd_addr_q;
  wire [RAM_CP-1:0] wr_en_q;
  wire [RAM_CP*EA_W-1:0] wr_addr_q;
  wire [RAM_CP*LA_W-1:0] wr_data_q;
  wire ram_rvalid;
  wire [LA_W-1:0] ram_rdata;
  wire ram_ce;
  wire ram_ue;
  wire [EA_W-1:0] ram_raddr;

  wire keep_chg = (keep_row != keep_q);
  wire wr_g0 = trk_wr_valid & (trk_wr_grp == 3'd0);
  wire wr_is_keep = wr_g0 & ~keep_row[9] & (trk_wr_row == keep_row[8:0]);
  wire wr_is_keep_q = wr_g0 & ~keep_q[9] & (trk_wr_row == keep_q[8:0]);
  wire             resp_tail = tl_pipe_q[2] & ram_rvalid & ~need_q & ~follow_q &
                               (ram_raddr[EA_W-1:3] == keep_q[8:0]) & ~keep_q[9];

  assign issue     = need_q & ~keep_chg & ~clr;
  assign rd_ready  = ~need_q;
  assign id_rd     = rd_valid & ~need_q & ~clr;
  assign rd_en_d   = issue | id_rd;
  assign rd_addr_d = issue ? {keep_q[8:0], 3'd0} : {rd_row, rd_grp};

  // keep: identical copies, one per group of tiles, each in its own block;
  // synthesis must not merge them
  genvar gk;
  generate
    for (gk = 0; gk < RAM_CP; gk = gk + 1) begin : g_port
      reg            rd_en_k_q;
      reg            wr_en_k_q;
      reg [EA_W-1:0] rd_addr_k_q;
      reg [EA_W-1:0] wr_addr_k_q;
      reg [LA_W-1:0] wr_data_k_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_k_q <= 1'b0;
          wr_en_k_q <= 1'b0;
        end else begin
          rd_en_k_q <= rd_en_d;
          wr_en_k_q <= trk_wr_valid;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (rd_en_d) begin
          rd_addr_k_q <= rd_addr_d;
        end
        if (trk_wr_valid) begin
          wr_addr_k_q <= {trk_wr_row, trk_wr_grp};
          wr_data_k_q <= trk_wr_line;
        end
      end

      assign rd_en_q[gk]              = rd_en_k_q;
      assign wr_en_q[gk]              = wr_en_k_q;
      assign rd_addr_q[gk*EA_W+:EA_W] = rd_addr_k_q;
      assign wr_addr_q[gk*EA_W+:EA_W] = wr_addr_k_q;
      assign wr_data_q[gk*LA_W+:LA_W] = wr_data_k_q;
    end
  endgenerate

  lsn_ram_1r1w_ecc #(
      .DEPTH (DEPTH),
      .DATA_W(LA_W),
      .MB_ID (LSN_MB_ID_TRK),
      .NCP   (RAM_CP)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (rd_en_q),
      .rd_addr    (rd_addr_q),
      .rvalid     (ram_rvalid),
      .rdata      (ram_rdata),
      .ce         (ram_ce),
      .ue         (ram_ue),
      .raddr      (ram_raddr),
      .wr_en      (wr_en_q),
      .wr_addr    (wr_addr_q),
      .wdata      (wr_data_q),
      .inj_ecc    (inj_ecc),
      .inj_done   (inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mbist_rdata)
  );

  // ---------------------------------------------------------------- next state: rows started
  always @(*) begin
    started_d = started_q;
    if (clr) begin
      started_d = {ROW_W{1'b0}};
    end else if (wr_g0) begin
      started_d = started_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- next state: tail
  // A keep_row change chooses lookup (row started) or follow (not started).
  // In follow mode every write moves the tail to that pair's start: it is a
  // pair of a row below keep_row, or the exact tail, which ends follow mode.
  always @(*) begin
    tail_d   = tail_q;
    follow_d = follow_q;
    need_d   = need_q;
    if (clr) begin
      tail_d   = {LA_W{1'b0}};
      follow_d = 1'b1;
      need_d   = 1'b0;
    end else if (keep_chg) begin
      if (keep_row < started_q) begin
        need_d   = 1'b1;
        follow_d = 1'b0;
      end else begin
        need_d   = 1'b0;
        follow_d = ~wr_is_keep;
        tail_d   = trk_wr_valid ? trk_wr_line : last_start_q;
      end
    end else begin
      if (issue) begin
        need_d = 1'b0;
      end
      if (follow_q && trk_wr_valid) begin
        tail_d = trk_wr_line;
        if (wr_is_keep_q) begin
          follow_d = 1'b0;
        end
      end
      if (resp_tail) begin
        tail_d = ram_rdata;
      end
    end
  end

  always @(*) begin
    stable_d = ~keep_chg & ~need_d & ~issue & ~tl_pipe_q[0] & ~tl_pipe_q[1] &
               ~(follow_q & trk_wr_valid);
    if (clr) begin
      stable_d = 1'b1;
    end
  end

  // ---------------------------------------------------------------- registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q       <= {ROW_W{1'b0}};
      started_q    <= {ROW_W{1'b0}};
      last_start_q <= {LA_W{1'b0}};
      tail_q       <= {LA_W{1'b0}};
      follow_q     <= 1'b1;
      need_q       <= 1'b0;
      tl_pipe_q    <= 3'b000;
      id_pipe_q    <= 3'b000;
      rd_pipe_q    <= 3'b000;
      stable_q     <= 1'b1;
      mapped_q     <= 1'b0;
      wrapped_q    <= 1'b0;
      ce_q         <= 1'b0;
      ue_q         <= 1'b0;
    end else begin
      keep_q    <= keep_row;
      started_q <= started_d;
      tail_q    <= tail_d;
      follow_q  <= follow_d;
      need_q    <= need_d;
      stable_q  <= stable_d;
      rd_pipe_q <= {rd_pipe_q[1:0], rd_en_d};
      ce_q      <= ram_ce;
      ue_q      <= ram_ue;
      if (clr) begin
        last_start_q <= {LA_W{1'b0}};
        tl_pipe_q    <= 3'b000;
        id_pipe_q    <= 3'b000;
        mapped_q     <= 1'b0;
        wrapped_q    <= 1'b0;
      end else begin
        if (trk_wr_valid) begin
          last_start_q <= trk_wr_line;
        end
        tl_pipe_q <= {tl_pipe_q[1:0], issue};
        id_pipe_q <= {id_pipe_q[1:0], id_rd};
        if (trk_wr_valid && (trk_wr_row == h_m1[8:0]) && (trk_wr_grp == ngrp_m1)) begin
          mapped_q <= 1'b1;
        end
        if (wr_wrap_ev) begin
          wrapped_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ram_ce || ram_ue) begin
      err_ea_q <= ram_raddr;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign tail_line     = tail_q;
  assign tail_stable   = stable_q;
  assign rd_resp_valid = id_pipe_q[2] & ram_rvalid;
  assign rd_resp_line  = ram_rdata;
  assign trk_resident  = mapped_q & ~wrapped_q;
  assign ce_ev         = ce_q;
  assign ue_ev         = ue_q;
  assign err_addr      = {{(40 - EA_W) {1'b0}}, err_ea_q};
  assign rd_busy       = need_q | (|rd_pipe_q);

endmodule
