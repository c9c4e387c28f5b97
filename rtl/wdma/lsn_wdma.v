// ----------------------------------------------------------------------------
// lsn_wdma: write DMA. AXI4 write manager for the output streams of PRE and
//   the status write-back of seq.
//
// Function: packs word bundles into beats (lsn_wdma_pack), checks the output
//   bound and forms bursts of one 16-beat window (lsn_wdma_burst) into a
//   64-beat SEC-DED write buffer; issues AW only for bursts whose beats are
//   all buffered (burst queue), up to 16 IDs (lsn_wdma_ids); sends W in AW
//   order (lsn_wdma_wr); counts bytes and CRC-32 per layer. On flush, issued
//   bursts complete with zero strobes and their B responses are collected.
// Latency: bundle -> beat in the buffer after 2 cycles; a burst's AW at the
//   earliest 2 cycles after its last beat is buffered; W from the buffer at
//   one beat per cycle.
// Handshakes: valid/ready on wd, wb, AW, W, B; wd_ready from registers.
// ----------------------------------------------------------------------------
module lsn_wdma #(
    parameter integer LCW = 409,          // LC_W of lsn_defs.vh
    parameter integer PCW = 140,          // PC_W of lsn_defs.vh
    parameter integer DW  = `LSN_AXI_DW,  // AXI data width
    parameter integer IDW = `LSN_AXI_IDW  // AXI ID width
) (
    input  wire            clk,
    input  wire            rst_n,
    // sequencer
    input  wire            flush,
    input  wire [ LCW-1:0] layer_cfg,
    input  wire [ PCW-1:0] pass_cfg,
    input  wire            layer_start,
    input  wire            pass_start,
    input  wire [    31:0] axi_timeout,    // cycles; 0 disables
    // output words from PRE
    input  wire            wd_valid,
    output wire            wd_ready,
    input  wire [   127:0] wd_words,       // word 0 in bits 15:0, first
    input  wire [     3:0] wd_count,       // 1..8
    input  wire            wd_last,        // last words of the pass stream
    // status write-back from seq
    input  wire            wb_valid,
    output wire            wb_ready,
    input  wire [    39:0] wb_addr,        // 16-byte aligned
    input  wire [   127:0] wb_data,
    output wire            wb_done,        // B received for the write-back
    // AXI write channels (core side of the crossing)
    output wire            aw_valid,
    input  wire            aw_ready,
    output wire [ IDW-1:0] aw_id,
    output wire [    39:0] aw_addr,
    output wire [     7:0] aw_len,
    output wire            w_valid,
    input  wire            w_ready,
    output wire [  DW-1:0] w_data,
    output wire [DW/8-1:0] w_strb,
    output wire            w_last,
    input  wire            b_valid,
    output wire            b_ready,
    input  wire [ IDW-1:0] b_id,
    input  wire [     1:0] b_resp,
    // status
    output wire            wd_pass_done,   // level, cleared by pass_start
    output wire            wd_idle,
    output wire            wr_beat,        // W handshake (performance counter)
    output wire [    31:0] wd_out_bytes,
    output wire [    31:0] wd_out_crc,
    // errors
    output wire            berr_ev,
    output wire [    39:0] berr_addr,
    output wire            tmo_ev,
    output wire [    39:0] tmo_addr,
    output wire            bound_ev,
    output wire [    39:0] bound_addr,
    output wire            wbuf_ce_ev,
    output wire            wbuf_ue_ev,
    output wire [    39:0] wbuf_err_addr,
    input  wire [     1:0] inj_ecc,
    output wire            inj_done,
    // MBIST and scan
    input  wire            scan_en,
    input  wire            mbist_en,
    input  wire [     7:0] mbist_id,
    input  wire [    15:0] mbist_addr,
    input  wire            mbist_we,
    input  wire [   143:0] mbist_wdata,
    output wire [   143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer BW = DW / 16;
  localparam integer NW_W = $clog2(BW + 1);
  localparam integer BUF_DEPTH = 64;  // write buffer beats (4 bursts)
  localparam integer BUF_AW = 6;
  localparam integer BQ_DEPTH = 8;  // burst queue entries
  localparam integer BQ_W = 40 + 4 + NW_W + 1;  // {wb, lnw, len, addr}
  localparam integer WO_DEPTH = 16;  // W order entries (one per ID)
  localparam integer WO_W = 4 + NW_W + 1;  // {wb, lnw, len}
  localparam [NW_W-1:0] NW_FULL = BW[NW_W-1:0];
  localparam [3:0] WB_LEN = (DW == 64) ? 4'd1 : 4'd0;
  // write-back states
  localparam [1:0] WB_IDLE = 2'd0;
  localparam [1:0] WB_HELD = 2'd1;  // taken, not yet in the burst queue
  localparam [1:0] WB_QUEUED = 2'd2;  // in the burst queue
  localparam [1:0] WB_ISSUED = 2'd3;  // AW issued, waiting for its B

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_wdma: LCW/PCW differ from LC_W/PC_W");
    end
    if ((DW != 64 && DW != 128) || IDW != 4) begin : g_bad_param
      $error("lsn_wdma: DW must be 64 or 128 and IDW 4");
    end
  endgenerate

  // ---------------------------------------------------------------- configuration
  wire [ PC_OUT_BASE_W-1:0] cfg_out_base = pass_cfg[PC_OUT_BASE+:PC_OUT_BASE_W];
  wire [  LC_OUT_STR_W-1:0] cfg_out_str = layer_cfg[LC_OUT_STR+:LC_OUT_STR_W];

  // ---------------------------------------------------------------- buffer pointers
  reg  [          BUF_AW:0] wptr_q;  // next beat written
  reg  [          BUF_AW:0] iptr_q;  // end of the last issued data burst
  wire [          BUF_AW:0] rptr;  // next beat read (W reader)
  wire [          BUF_AW:0] buf_used = wptr_q - rptr;

  // ---------------------------------------------------------------- packer (P1)
  wire                      bt_valid;
  wire [            DW-1:0] bt_data;
  wire [          NW_W-1:0] bt_nw;
  wire                      bt_plast;
  wire                      pk_empty;
  wire [$clog2(BQ_DEPTH):0] bq_count;
  // a beat may be emitted when the buffer has room for it beyond the beat in
  // P2 and the burst queue for three more entries (P2, this beat, write-back)
  localparam [BUF_AW+1:0] BUF_FULL = BUF_DEPTH[BUF_AW+1:0];
  localparam integer BQ_ROOM_I = BQ_DEPTH - 3;
  localparam [$clog2(BQ_DEPTH):0] BQ_ROOM = BQ_ROOM_I[$clog2(BQ_DEPTH):0];
  wire [BUF_AW+1:0] buf_need = {1'b0, buf_used} + {{(BUF_AW + 1) {1'b0}}, bt_valid};
  wire              em_ok = (buf_need < BUF_FULL) & (bq_count <= BQ_ROOM);

  lsn_wdma_pack #(
      .DW(DW)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush),
      .pass_start(pass_start),
      .wd_valid  (wd_valid),
      .wd_ready  (wd_ready),
      .wd_words  (wd_words),
      .wd_count  (wd_count),
      .wd_last   (wd_last),
      .em_ok     (em_ok),
      .bt_valid  (bt_valid),
      .bt_data   (bt_data),
      .bt_nw     (bt_nw),
      .bt_plast  (bt_plast),
      .pk_empty  (pk_empty)
  );

  // ---------------------------------------------------------------- beat stage (P2)
  wire            buf_wr;
  wire            dq_push;
  wire [    39:0] dq_addr;
  wire [     3:0] dq_len;
  wire [NW_W-1:0] dq_lnw;
  wire            pass_end_seen;

  lsn_wdma_burst #(
      .DW(DW)
  ) u_burst (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_start  (layer_start),
      .pass_start   (pass_start),
      .out_base     (cfg_out_base),
      .out_stride   (cfg_out_str),
      .bt_valid     (bt_valid),
      .bt_data      (bt_data),
      .bt_nw        (bt_nw),
      .bt_plast     (bt_plast),
      .buf_wr       (buf_wr),
      .bq_push      (dq_push),
      .bq_addr      (dq_addr),
      .bq_len       (dq_len),
      .bq_lnw       (dq_lnw),
      .pass_end_seen(pass_end_seen),
      .out_bytes    (wd_out_bytes),
      .out_crc      (wd_out_crc),
      .bound_ev     (bound_ev),
      .bound_addr   (bound_addr)
  );

  // ---------------------------------------------------------------- write-back request
  reg  [  1:0] wb_st_q;
  reg  [ 39:0] wb_addr_q;
  reg  [127:0] wb_data_q;
  reg          wb_done_q;
  wire         bq_wr_ready;
  wire         wb_take = wb_valid & wb_ready;
  // the write-back enters the burst queue in a cycle without a data burst
  wire         wb_push = (wb_st_q == WB_HELD) & ~dq_push & bq_wr_ready & ~flush;

  assign wb_ready = (wb_st_q == WB_IDLE) & ~flush;

  // ---------------------------------------------------------------- burst queue
  wire bq_valid;
  wire bq_pop;
  wire [BQ_W-1:0] bq_head;
  wire [39:0] bq_head_addr = bq_head[39:0];
  wire [3:0] bq_head_len = bq_head[43:40];
  wire [NW_W-1:0] bq_head_lnw = bq_head[44+:NW_W];
  wire bq_head_wb = bq_head[44+NW_W];
  wire [BQ_W-1:0] bq_in = dq_push ? {1'b0, dq_lnw, dq_len, dq_addr} :
                                    {1'b1, NW_FULL, WB_LEN, wb_addr_q};

  lsn_sync_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(BQ_DEPTH)
  ) u_bq (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (flush),
      .wr_valid(dq_push | wb_push),
      .wr_ready(bq_wr_ready),
      .wr_data (bq_in),
      .rd_valid(bq_valid),
      .rd_ready(bq_pop),
      .rd_data (bq_head),
      .count   (bq_count)
  );

  // ---------------------------------------------------------------- AW issue and B
  wire bd_valid;
  wire bd_wb;
  wire ids_idle;

  lsn_wdma_ids #(
      .IDW(IDW)
  ) u_ids (
      .clk        (clk),
      .rst_n      (rst_n),
      .block      (flush),
      .iq_valid   (bq_valid),
      .iq_pop     (bq_pop),
      .iq_addr    (bq_head_addr),
      .iq_len     (bq_head_len),
      .iq_wb      (bq_head_wb),
      .aw_valid   (aw_valid),
      .aw_ready   (aw_ready),
      .aw_id      (aw_id),
      .aw_addr    (aw_addr),
      .aw_len     (aw_len),
      .b_valid    (b_valid),
      .b_ready    (b_ready),
      .b_id       (b_id),
      .b_resp     (b_resp),
      .wl_hs      (w_valid & w_ready & w_last),
      .bd_valid   (bd_valid),
      .bd_wb      (bd_wb),
      .ids_idle   (ids_idle),
      .axi_timeout(axi_timeout),
      .berr_ev    (berr_ev),
      .berr_addr  (berr_addr),
      .tmo_ev     (tmo_ev),
      .tmo_addr   (tmo_addr)
  );

  // ---------------------------------------------------------------- W order and reader
  wire                      wo_valid;
  wire                      wo_pop;
  wire                      wo_wr_ready;
  wire [          WO_W-1:0] wo_head;
  wire [$clog2(WO_DEPTH):0] wo_count;
  wire                      buf_rd_en;
  wire [        BUF_AW-1:0] buf_rd_addr;
  wire                      buf_rvalid;
  wire [            DW-1:0] buf_rdata;
  wire                      buf_ce;
  wire                      buf_ue;
  wire [        BUF_AW-1:0] buf_raddr;
  wire                      wr_idle;
  reg                       wzero_q;  // zero strobes after a flush

  lsn_sync_fifo #(
      .WIDTH(WO_W),
      .DEPTH(WO_DEPTH)
  ) u_wo (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (1'b0),
      .wr_valid(bq_pop),
      .wr_ready(wo_wr_ready),
      .wr_data ({bq_head_wb, bq_head_lnw, bq_head_len}),
      .rd_valid(wo_valid),
      .rd_ready(wo_pop),
      .rd_data (wo_head),
      .count   (wo_count)
  );

  lsn_wdma_wr #(
      .DW    (DW),
      .BUF_AW(BUF_AW)
  ) u_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .wo_valid(wo_valid),
      .wo_pop  (wo_pop),
      .wo_len  (wo_head[3:0]),
      .wo_lnw  (wo_head[4+:NW_W]),
      .wo_wb   (wo_head[4+NW_W]),
      .wzero   (wzero_q),
      .rd_en   (buf_rd_en),
      .rd_addr (buf_rd_addr),
      .rvalid  (buf_rvalid),
      .rdata   (buf_rdata),
      .rptr    (rptr),
      .wb_data (wb_data_q),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w_data  (w_data),
      .w_strb  (w_strb),
      .w_last  (w_last),
      .wr_idle (wr_idle)
  );

  // ---------------------------------------------------------------- write buffer RAM
  lsn_ram_1r1w_ecc #(
      .DEPTH (BUF_DEPTH),
      .DATA_W(DW),
      .MB_ID (LSN_MB_ID_WBUF)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (buf_rd_en),
      .rd_addr    (buf_rd_addr),
      .rvalid     (buf_rvalid),
      .rdata      (buf_rdata),
      .ce         (buf_ce),
      .ue         (buf_ue),
      .raddr      (buf_raddr),
      .wr_en      (buf_wr),
      .wr_addr    (wptr_q[BUF_AW-1:0]),
      .wdata      (bt_data),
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

  // ---------------------------------------------------------------- pointers
  wire data_pop = bq_pop & ~bq_head_wb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q <= {(BUF_AW + 1) {1'b0}};
      iptr_q <= {(BUF_AW + 1) {1'b0}};
    end else begin
      if (flush) begin
        wptr_q <= iptr_q;  // unissued data are dropped
      end else if (buf_wr) begin
        wptr_q <= wptr_q + {{BUF_AW{1'b0}}, 1'b1};
      end
      if (data_pop) begin
        iptr_q <= iptr_q + {{(BUF_AW - 4) {1'b0}}, bq_head_len} + {{BUF_AW{1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------- pass and write-back accounting
  reg  [3:0] dq_cnt_q;  // data bursts in the burst queue
  reg  [4:0] do_cnt_q;  // data bursts issued, B outstanding
  reg        pass_done_q;
  reg        idle_q;
  reg        wr_beat_q;
  wire       data_b = bd_valid & ~bd_wb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_cnt_q <= 4'd0;
    end else if (flush) begin
      dq_cnt_q <= 4'd0;
    end else begin
      case ({
        dq_push, data_pop
      })
        2'b10:   dq_cnt_q <= dq_cnt_q + 4'd1;
        2'b01:   dq_cnt_q <= dq_cnt_q - 4'd1;
        default: dq_cnt_q <= dq_cnt_q;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      do_cnt_q <= 5'd0;
    end else begin
      case ({
        data_pop, data_b
      })
        2'b10:   do_cnt_q <= do_cnt_q + 5'd1;
        2'b01:   do_cnt_q <= do_cnt_q - 5'd1;
        default: do_cnt_q <= do_cnt_q;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_st_q   <= WB_IDLE;
      wb_done_q <= 1'b0;
    end else begin
      wb_done_q <= bd_valid & bd_wb;
      case (wb_st_q)
        WB_IDLE: begin
          if (wb_take) wb_st_q <= WB_HELD;
        end
        WB_HELD: begin
          if (flush) wb_st_q <= WB_IDLE;
          else if (wb_push) wb_st_q <= WB_QUEUED;
        end
        WB_QUEUED: begin
          if (flush) wb_st_q <= WB_IDLE;
          else if (bq_pop && bq_head_wb) wb_st_q <= WB_ISSUED;
        end
        default: begin
          if (bd_valid && bd_wb) wb_st_q <= WB_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (wb_take) begin
      wb_addr_q <= wb_addr;
      wb_data_q <= wb_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_q <= 1'b0;
      idle_q      <= 1'b0;
      wzero_q     <= 1'b0;
      wr_beat_q   <= 1'b0;
    end else begin
      pass_done_q <= ~pass_start & ~flush & pass_end_seen & (dq_cnt_q == 4'd0) &
                     (do_cnt_q == 5'd0) & ~dq_push;
      idle_q <= pk_empty & (wptr_q == rptr) & ~bq_valid & ~wo_valid & wr_idle & ids_idle &
                (wb_st_q == WB_IDLE) & ~flush;
      if (flush) begin
        wzero_q <= 1'b1;
      end else if (idle_q) begin
        wzero_q <= 1'b0;
      end
      wr_beat_q <= w_valid & w_ready;
    end
  end

  // ---------------------------------------------------------------- ECC events
  reg              ce_ev_q;
  reg              ue_ev_q;
  reg [BUF_AW-1:0] err_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_ev_q <= 1'b0;
      ue_ev_q <= 1'b0;
    end else begin
      ce_ev_q <= buf_rvalid & buf_ce;
      ue_ev_q <= buf_rvalid & buf_ue;
    end
  end

  always @(posedge clk) begin
    if (buf_rvalid) begin
      err_addr_q <= buf_raddr;
    end
  end

  assign wbuf_ce_ev    = ce_ev_q;
  assign wbuf_ue_ev    = ue_ev_q;
  assign wbuf_err_addr = {{(40 - BUF_AW) {1'b0}}, err_addr_q};
  assign wb_done       = wb_done_q;
  assign wd_pass_done  = pass_done_q;
  assign wd_idle       = idle_q;
  assign wr_beat       = wr_beat_q;

  // the configuration buses carry fields of other units; queue fill levels
  // are bounded by the credits and the ID count (observed by the checker)
  wire unused_ok = ^{layer_cfg, pass_cfg, wo_wr_ready, wo_count};

endmodule
