// ----------------------------------------------------------------------------
// lsn_part_wdma: the write DMA partition of the host side (partitions page,
// Host side).
//
// lsn_wdma, the receiving skid buffer of the word stream (from PRE) and of
// the write-back (from the sequencer partition), a sending skid buffer on W
// and a receiving one on B (AW leaves the write DMA's own flops), the
// write-buffer injection filter, the output registers of the timeout event,
// the output CRC and the idle level, and the MBIST bus copies of every
// partition with the MBIST read-data combiner (lsn_host_mbist).
// Latency: W, B, the word stream and the write-back add one cycle at this
// end; the timeout event reaches safety one cycle later than the other
// write-DMA events; MBIST reads return in LSN_MBIST_RD_LAT cycles.
// Handshakes: valid/ready through the skid buffers. Clear: the word-stream
// and write-back skid buffers take the window of seq's boundary-cell flush
// copy (bnd_flush); W and B are never cleared (AXI).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_wdma #(
    parameter integer LCW   = 409,              // LC_W of lsn_defs.vh
    parameter integer PCW   = 140,              // PC_W of lsn_defs.vh
    parameter integer DW    = `LSN_AXI_DW,
    parameter integer IDW   = `LSN_AXI_IDW,
    parameter integer C     = `LSN_NUM_SLICES,
    parameter integer N_INP = 1,                // MBIST copies for the input side
    parameter integer N_PRE = 1                 // MBIST copies for PRE
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // sequencer partition: control and configuration
    input  wire [          2:0] wr_ctl,             // LSN_HB_WRCTL_W
    input  wire                 bnd_flush,
    input  wire [      LCW-1:0] layer_cfg,
    input  wire [      PCW-1:0] pass_cfg,
    input  wire [         31:0] axi_timeout,        // register block
    // AW, W and B to the bus partition (payloads as lsn_bnd_defs.vh, Host side)
    output wire                 aw_valid,
    input  wire                 aw_ready,
    output wire [     IDW+43:0] aw_pl,              // LSN_HB_AX_W: {id, addr, len[3:0]}
    output wire                 w_valid,
    input  wire                 w_ready,
    output wire [    DW+DW/8:0] w_pl,               // LSN_HB_W_W: {data, strb, last}
    input  wire                 b_valid,
    output wire                 b_ready,
    input  wire [      IDW+1:0] b_pl,               // LSN_HB_B_W: {id, resp}
    // word stream from PRE
    input  wire                 wd_valid,
    output wire                 wd_ready,
    input  wire [        127:0] wd_words,
    input  wire [          3:0] wd_count,
    input  wire                 wd_last,
    // write-back and status (sequencer partition)
    input  wire                 wb_valid,
    output wire                 wb_ready,
    input  wire [        152:0] wb_pl,              // LSN_HB_WB_W
    output wire [         66:0] wd_stat,            // LSN_HB_WDST_W (some registered)
    // safety (bus partition): events, performance, injection
    output wire [        131:0] wr_err,             // LSN_HB_WRERR_W
    input  wire [          1:0] inj_ecc_wbuf,
    input  wire                 inj_once,
    output wire                 inj_done_wbuf,      // filter flop
    // MBIST port of the block, gated by MBIST_CTRL.PORT_ENABLE
    input  wire                 scan_en,
    input  wire                 mbist_en,
    input  wire                 mbist_port_enable,
    input  wire [          7:0] mbist_id,
    input  wire [         15:0] mbist_addr,
    input  wire                 mbist_we,
    input  wire [        143:0] mbist_wdata,
    output wire [        143:0] mbist_rdata,
    // MBIST bus copies (flops, LSN_HB_MB_W) and read data (from flops):
    // sequencer, read DMA
    output wire [        169:0] seq_mbist_cp,
    input  wire [        143:0] seq_mbist_rdata,
    output wire [        169:0] rd_mbist_cp,
    input  wire [        143:0] rd_mbist_rdata,
    // MBIST bus copies and read data: input side, slices, PRE
    output wire [    N_INP-1:0] inp_mbist_en,
    output wire [  N_INP*8-1:0] inp_mbist_id,
    output wire [ N_INP*16-1:0] inp_mbist_addr,
    output wire [    N_INP-1:0] inp_mbist_we,
    output wire [N_INP*144-1:0] inp_mbist_wdata,
    input  wire [N_INP*144-1:0] inp_mbist_rdata,
    output wire [        C-1:0] slc_mbist_en,
    output wire [      C*8-1:0] slc_mbist_id,
    output wire [     C*16-1:0] slc_mbist_addr,
    output wire [        C-1:0] slc_mbist_we,
    output wire [    C*144-1:0] slc_mbist_wdata,
    input  wire [    C*144-1:0] slc_mbist_rdata,
    output wire [    N_PRE-1:0] pre_mbist_en,
    output wire [  N_PRE*8-1:0] pre_mbist_id,
    output wire [ N_PRE*16-1:0] pre_mbist_addr,
    output wire [    N_PRE-1:0] pre_mbist_we,
    output wire [N_PRE*144-1:0] pre_mbist_wdata,
    input  wire [N_PRE*144-1:0] pre_mbist_rdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  // MBIST copies: 0 this partition, 1 sequencer, 2 read DMA, then the input
  // side's, the slices' and PRE's
  localparam integer NCOPY = 3 + N_INP + C + N_PRE;
  localparam integer CI = 3;  // first input-side copy
  localparam integer CS = 3 + N_INP;  // first slice copy
  localparam integer CP = 3 + N_INP + C;  // first PRE copy
  localparam integer WD_W = 128 + 4 + 1;  // {wd_last, wd_count, wd_words}

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || IDW != LSN_AXI_IDW || C != LSN_C)
    begin : g_bad_param
      $error("lsn_part_wdma: parameters differ from lsn_defs.vh");
    end
    if (N_INP < 1 || N_PRE < 1) begin : g_bad_copies
      $error("lsn_part_wdma: at least one MBIST copy per partition kind");
    end
    if (LSN_HB_WRCTL_W != 3 || LSN_HB_WRERR_W != 132 || LSN_HB_WDST_W != 67 ||
        LSN_HB_WB_W != 153 || LSN_HB_MB_W != 170 || LSN_HB_AX_W != IDW + 44 ||
        LSN_HB_W_W != DW + DW / 8 + 1 || LSN_HB_B_W != IDW + 2) begin : g_bad_links
      $error("lsn_part_wdma: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ write DMA
  wire [          7:0] u_aw_len;
  wire                 u_w_valid;
  wire                 u_w_ready;
  wire [       DW-1:0] u_w_data;
  wire [     DW/8-1:0] u_w_strb;
  wire                 u_w_last;
  wire                 u_b_valid;
  wire                 u_b_ready;
  wire [      IDW-1:0] u_b_id;
  wire [          1:0] u_b_resp;
  wire                 u_wd_valid;
  wire                 u_wd_ready;
  wire [        127:0] u_wd_words;
  wire [          3:0] u_wd_count;
  wire                 u_wd_last;
  wire                 u_wb_valid;
  wire                 u_wb_ready;
  wire [        152:0] u_wb_pl;
  wire                 u_wd_idle;
  wire [         31:0] u_wd_out_crc;
  wire                 u_tmo_ev;
  wire [         39:0] u_tmo_addr;
  wire [         39:0] u_wbuf_err_addr;
  wire [          1:0] u_inj_ecc;
  wire                 u_inj_done;
  wire [        143:0] u_mbist_rdata;
  wire [    NCOPY-1:0] mb_en;
  wire [  NCOPY*8-1:0] mb_id;
  wire [ NCOPY*16-1:0] mb_addr;
  wire [    NCOPY-1:0] mb_we;
  wire [NCOPY*144-1:0] mb_wdata;

  // ------------------------------------------------------------------ link fields
  // lsn_bnd_defs.vh, Host side: the same concatenations as at the other ends
  wire                 wr_flush;
  wire                 wr_layer_start;
  wire                 wr_pass_start;
  wire [      IDW-1:0] aw_id;
  wire [         39:0] aw_addr;
  wire                 wb_done;
  wire                 wd_pass_done;
  wire [         31:0] wd_out_bytes;
  wire                 wr_beat;
  wire                 berr_ev;
  wire [         39:0] berr_addr;
  wire                 bound_ev;
  wire [         39:0] bound_addr;
  wire                 wbuf_ce_ev;
  wire                 wbuf_ue_ev;
  reg                  tmo_q;
  reg  [         39:0] tmo_addr_q;
  reg  [         31:0] crc_q;
  reg                  idle_q;

  assign {wr_pass_start, wr_layer_start, wr_flush} = wr_ctl;
  // aw_len [7:4] and the write-buffer row's high address bits are zero:
  // they do not cross
  assign aw_pl = {aw_id, aw_addr, u_aw_len[3:0]};
  assign wd_stat = {crc_q, wd_out_bytes, idle_q, wd_pass_done, wb_done};
  assign wr_err = {
    u_wbuf_err_addr[5:0],
    wbuf_ue_ev,
    wbuf_ce_ev,
    bound_addr,
    bound_ev,
    tmo_addr_q,
    tmo_q,
    berr_addr,
    berr_ev,
    wr_beat
  };
  assign seq_mbist_cp = {mb_wdata[144+:144], mb_we[1], mb_addr[16+:16], mb_id[8+:8], mb_en[1]};
  assign rd_mbist_cp = {mb_wdata[288+:144], mb_we[2], mb_addr[32+:16], mb_id[16+:8], mb_en[2]};

  lsn_wdma #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW)
  ) u_wdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (wr_flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .layer_start  (wr_layer_start),
      .pass_start   (wr_pass_start),
      .axi_timeout  (axi_timeout),
      .wd_valid     (u_wd_valid),
      .wd_ready     (u_wd_ready),
      .wd_words     (u_wd_words),
      .wd_count     (u_wd_count),
      .wd_last      (u_wd_last),
      .wb_valid     (u_wb_valid),
      .wb_ready     (u_wb_ready),
      .wb_addr      ({u_wb_pl[152:120], LSN_DO_WB_STATUS[6:0]}),
      .wb_data      ({u_wb_pl[119:8], 8'd0, u_wb_pl[7:0]}),
      .wb_done      (wb_done),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_id        (aw_id),
      .aw_addr      (aw_addr),
      .aw_len       (u_aw_len),
      .w_valid      (u_w_valid),
      .w_ready      (u_w_ready),
      .w_data       (u_w_data),
      .w_strb       (u_w_strb),
      .w_last       (u_w_last),
      .b_valid      (u_b_valid),
      .b_ready      (u_b_ready),
      .b_id         (u_b_id),
      .b_resp       (u_b_resp),
      .wd_pass_done (wd_pass_done),
      .wd_idle      (u_wd_idle),
      .wr_beat      (wr_beat),
      .wd_out_bytes (wd_out_bytes),
      .wd_out_crc   (u_wd_out_crc),
      .berr_ev      (berr_ev),
      .berr_addr    (berr_addr),
      .tmo_ev       (u_tmo_ev),
      .tmo_addr     (u_tmo_addr),
      .bound_ev     (bound_ev),
      .bound_addr   (bound_addr),
      .wbuf_ce_ev   (wbuf_ce_ev),
      .wbuf_ue_ev   (wbuf_ue_ev),
      .wbuf_err_addr(u_wbuf_err_addr),
      .inj_ecc      (u_inj_ecc),
      .inj_done     (u_inj_done),
      .scan_en      (scan_en),
      .mbist_en     (mb_en[0]),
      .mbist_id     (mb_id[7:0]),
      .mbist_addr   (mb_addr[15:0]),
      .mbist_we     (mb_we[0]),
      .mbist_wdata  (mb_wdata[143:0]),
      .mbist_rdata  (u_mbist_rdata)
  );

  // aw_len [7:4] and the write-buffer row's high address bits are zero:
  // they do not cross
  wire unused_zero = ^{u_aw_len[7:4], u_wbuf_err_addr[39:6]};

  // ------------------------------------------------------------------ link skid buffers
  wire clr_win;
  wire w_tx_valid;
  wire b_rx_valid;
  wire wd_rx_valid;
  wire wb_rx_valid;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(bnd_flush),
      .clr_win  (clr_win)
  );

  lsn_skid_buf #(
      .WIDTH(LSN_HB_W_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (u_w_valid),
      .in_ready (u_w_ready),
      .in_data  ({u_w_data, u_w_strb, u_w_last}),
      .out_valid(w_tx_valid),
      .out_ready(w_ready),
      .out_data (w_pl)
  );

  assign w_valid = w_tx_valid;

  lsn_skid_buf #(
      .WIDTH(LSN_HB_B_W)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (b_valid),
      .in_ready (b_ready),
      .in_data  (b_pl),
      .out_valid(b_rx_valid),
      .out_ready(u_b_ready),
      .out_data ({u_b_id, u_b_resp})
  );

  assign u_b_valid = b_rx_valid;

  lsn_skid_buf #(
      .WIDTH(WD_W)
  ) u_wd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (wd_valid),
      .in_ready (wd_ready),
      .in_data  ({wd_last, wd_count, wd_words}),
      .out_valid(wd_rx_valid),
      .out_ready(u_wd_ready),
      .out_data ({u_wd_last, u_wd_count, u_wd_words})
  );

  assign u_wd_valid = wd_rx_valid;

  lsn_skid_buf #(
      .WIDTH(LSN_HB_WB_W)
  ) u_wb_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (wb_valid),
      .in_ready (wb_ready),
      .in_data  (wb_pl),
      .out_valid(wb_rx_valid),
      .out_ready(u_wb_ready),
      .out_data (u_wb_pl)
  );

  assign u_wb_valid = wb_rx_valid;

  // ------------------------------------------------------------------ injection filter
  lsn_bnd_inj #(
      .W        (2),
      .ONCE_TAKE(1)
  ) u_inj (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_wbuf),
      .once     (inj_once),
      .done_out (inj_done_wbuf),
      .req_unit (u_inj_ecc),
      .done_unit(u_inj_done)
  );

  // ------------------------------------------------------------------ output registers
  // The timeout address and the output CRC leave the write DMA from logic.
  // The CRC is read by seq at the layer's end, long after the last word.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_q  <= 1'b0;
      crc_q  <= 32'd0;
      idle_q <= 1'b0;
    end else begin
      tmo_q  <= u_tmo_ev;
      crc_q  <= u_wd_out_crc;
      // idle: the write DMA, and no beat on this partition's links
      idle_q <= u_wd_idle && !wd_rx_valid && !wb_rx_valid && !w_tx_valid && !b_rx_valid;
    end
  end

  always @(posedge clk) begin
    if (u_tmo_ev) tmo_addr_q <= u_tmo_addr;
  end


  // ------------------------------------------------------------------ MBIST
  lsn_host_mbist #(
      .NCOPY(NCOPY)
  ) u_mbist (
      .clk(clk),
      .rst_n(rst_n),
      .mbist_en(mbist_en),
      .mbist_port_enable(mbist_port_enable),
      .mbist_id(mbist_id),
      .mbist_addr(mbist_addr),
      .mbist_we(mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mbist_rdata),
      .cp_en(mb_en),
      .cp_id(mb_id),
      .cp_addr(mb_addr),
      .cp_we(mb_we),
      .cp_wdata(mb_wdata),
      .host_rdata(u_mbist_rdata),
      .part_rdata({
        pre_mbist_rdata, slc_mbist_rdata, inp_mbist_rdata, rd_mbist_rdata, seq_mbist_rdata
      })
  );

  assign inp_mbist_en    = mb_en[CI+:N_INP];
  assign inp_mbist_id    = mb_id[CI*8+:N_INP*8];
  assign inp_mbist_addr  = mb_addr[CI*16+:N_INP*16];
  assign inp_mbist_we    = mb_we[CI+:N_INP];
  assign inp_mbist_wdata = mb_wdata[CI*144+:N_INP*144];
  assign slc_mbist_en    = mb_en[CS+:C];
  assign slc_mbist_id    = mb_id[CS*8+:C*8];
  assign slc_mbist_addr  = mb_addr[CS*16+:C*16];
  assign slc_mbist_we    = mb_we[CS+:C];
  assign slc_mbist_wdata = mb_wdata[CS*144+:C*144];
  assign pre_mbist_en    = mb_en[CP+:N_PRE];
  assign pre_mbist_id    = mb_id[CP*8+:N_PRE*8];
  assign pre_mbist_addr  = mb_addr[CP*16+:N_PRE*16];
  assign pre_mbist_we    = mb_we[CP+:N_PRE];
  assign pre_mbist_wdata = mb_wdata[CP*144+:N_PRE*144];

endmodule
