// ----------------------------------------------------------------------------
// lsn_seq_dfetch: descriptor fetch engine and four descriptor slots in a RAM.
//
// Fetches one 128-byte descriptor at a time through the rdma descriptor
// client and follows NEXT until LAST, while a slot is free. A slot holds 19
// words, word w in entry w/WPB, lane w mod WPB (lsn_ram_1r1w, MBIST ID
// LSN_MB_ID_DESC, even parity per word): bytes 0x00-0x3F (one entry per
// beat), the flag word (CRC_BAD, RSVD_NZ, FETCH_ERR, address 31:7), the
// address word and KERNEL_BYTES. The CRC of bytes 0x00-0x6B is computed on
// the fly; RSVD_NZ covers the reserved bytes of the descriptor's VERSION.
// Handshakes: dsc_req valid/ready (valid held until ready); dsc beats with
// dsc_ready always high. Head slot: h_valid; h_load (any cycle with h_valid)
// reads its NE entries in NE cycles, ld_valid/ld_idx/ld_entry one cycle after
// each read, ld_last with the last; the slot is free after its last read.
// Latency: F_REQ the cycle after start; slot valid two cycles after
// dsc_last. clear (flush) empties the slots and stops fetching and any copy;
// beats still arriving are dropped.
// ----------------------------------------------------------------------------
module lsn_seq_dfetch #(
    parameter integer AXI_DW = `LSN_AXI_DW
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // control from the chain FSM
    input  wire                      start,          // chain start: fetch start_addr
    input  wire [              39:7] start_addr,
    input  wire                      clear,          // flush: drop everything
    // head slot and its copy to the validation registers
    output wire                      h_valid,
    output wire [               1:0] h_slot,         // slot of the head
    input  wire                      h_load,         // start the copy of the head
    output reg                       ld_valid,       // ld_entry holds entry ld_idx
    output reg  [               3:0] ld_idx,
    output reg                       ld_last,        // ... the last one of the slot
    output wire [(AXI_DW/32)*33-1:0] ld_entry,       // {parity, word} per lane
    // rdma descriptor client
    output wire                      dsc_req_valid,
    input  wire                      dsc_req_ready,
    output wire [              39:0] dsc_req_addr,
    input  wire                      dsc_valid,
    output wire                      dsc_ready,
    input  wire [        AXI_DW-1:0] dsc_data,
    input  wire                      dsc_last,
    input  wire                      dsc_err,
    // parity injection
    input  wire                      inj_par,
    output wire                      inj_par_done,
    // test
    input  wire                      scan_en,
    input  wire                      mbist_en,
    input  wire [               7:0] mbist_id,
    input  wire [              15:0] mbist_addr,
    input  wire                      mbist_we,
    input  wire [             143:0] mbist_wdata,
    output wire [             143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  // ------------------------------------------------------------ parameters
  localparam integer BB = AXI_DW / 8;  // bytes per beat
  localparam integer BB_LOG2 = $clog2(BB);
  localparam integer WPB = AXI_DW / 32;  // 32-bit words per beat
  localparam integer NSTORE = 16;  // stored descriptor words (0x00-0x3F)
  localparam integer NWORDS = 19;  // words of a slot: 16, flag, address, KERNEL_BYTES
  localparam integer EW = WPB * 33;  // RAM entry: {parity, word} per lane
  localparam integer CRCW_IDX = LSN_DO_DESC_CRC / 4;  // word index of DESC_CRC
  localparam integer NSLOT = 4;
  localparam integer CRC_BEAT_I = CRCW_IDX / WPB;
  localparam integer STORE_BEATS_I = NSTORE / WPB;
  localparam [3:0] CRC_BEAT = CRC_BEAT_I[3:0];  // beat holding DESC_CRC
  localparam [3:0] STORE_BEATS = STORE_BEATS_I[3:0];  // beats of bytes 0x00-0x3F
  // entries per slot: word w in entry w / WPB, lane w mod WPB; the stored
  // beats, then the flag entry (flag word in lane 0, address word in lane 1,
  // KERNEL_BYTES in lane 2 with WPB = 4), then with WPB = 2 the KERNEL_BYTES
  // entry; slot s, entry e at RAM address {s, e}
  localparam integer NE_I = (NWORDS + WPB - 1) / WPB;
  localparam integer KB_WORD = LSN_DO_KBYTES / 4;  // 16: word index of KERNEL_BYTES
  localparam integer KBE_I = (NSTORE + 2) / WPB;  // entry of KERNEL_BYTES (word 18)
  localparam integer KB_BEAT_I = LSN_DO_KBYTES / BB;  // beat of byte 0x40
  localparam [3:0] FLAG_ENT = STORE_BEATS_I[3:0];  // index of the flag entry
  localparam [3:0] NE_LAST = NE_I[3:0] - 4'd1;  // index of the last entry
  localparam [3:0] KB_ENT = KBE_I[3:0];
  localparam [3:0] KB_BEAT = KB_BEAT_I[3:0];
  localparam integer VER_BEAT_I = (LSN_DO_MAGIC + 2) / BB;  // beat of the VERSION byte
  localparam integer VER_BYTE = (LSN_DO_MAGIC + 2) % BB;
  localparam [3:0] VER_BEAT = VER_BEAT_I[3:0];
  localparam integer ENT_AW = $clog2(NE_I);
  localparam integer RAM_DEPTH = NSLOT << ENT_AW;
  localparam integer RAM_AW = 2 + ENT_AW;

  generate
    if (AXI_DW != 64 && AXI_DW != 128) begin : g_bad_dw
      $error("lsn_seq_dfetch: AXI_DW must be 64 or 128");
    end
    // KERNEL_BYTES is lane 0 of its beat, which comes after the VERSION beat
    if (KB_WORD != NSTORE || (LSN_DO_KBYTES % BB) != 0 || VER_BEAT_I >= KB_BEAT_I) begin : g_bad_kb
      $error("lsn_seq_dfetch: KERNEL_BYTES must start a beat after the VERSION byte");
    end
  endgenerate

  // ------------------------------------------------------------ fetch FSM
  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_REQ = 2'd1;
  localparam [1:0] F_DATA = 2'd2;
  localparam [1:0] F_PUSH = 2'd3;

  reg [1:0] fst_q;
  reg [1:0] fst_d;
  reg more_q;  // the chain continues: fetch addr_q when room
  reg [39:7] addr_q;  // address of the descriptor being fetched
  reg [3:0] bidx_q;  // beat index within the descriptor
  reg ferr_q;  // dsc_err seen on a beat
  reg rsvd_q;  // a set bit in bytes 0x40-0x6B
  reg [31:0] dcrc_q;  // DESC_CRC word as read
  reg ver2_q;  // the VERSION byte of the descriptor being fetched is 0x02
  reg inj_blk_q;  // injection consumed, wait for inj_par low
  reg [31:0] nxt_lo_q;  // NEXT bits 31:0 of the descriptor being fetched
  reg [31:0] nxt_hi_q;  // NEXT bits 63:32
  reg last_q;  // CTRL.LAST of the descriptor being fetched

  // slots: a ring of four, write slot wsl_q (fetch), read slot rsl_q (copy)
  reg [1:0] wsl_q;
  reg [1:0] rsl_q;
  reg [2:0] cnt_q;  // valid slots, including one being copied
  reg cp_act_q;  // copy running after its first read
  reg [3:0] cp_idx_q;  // next entry to read

  wire [31:0] crc_val;

  wire beat = (fst_q == F_DATA) && dsc_valid;
  wire push = (fst_q == F_PUSH) && !clear;
  // a fetch starts only with a free slot, so a push always finds one
  wire room = (cnt_q < NSLOT[2:0]);

  // NEXT and LAST of the fetched descriptor decide whether the chain goes on.
  wire next_ok = !last_q && !ferr_q && (nxt_hi_q[31:8] == 24'd0) && (nxt_lo_q[6:0] == 7'd0);

  always @(*) begin
    fst_d = fst_q;
    case (fst_q)
      F_IDLE:  if (start || (more_q && room)) fst_d = F_REQ;
      F_REQ:   if (dsc_req_ready) fst_d = F_DATA;
      F_DATA:  if (dsc_valid && dsc_last) fst_d = F_PUSH;
      default: fst_d = F_IDLE;
    endcase
    if (clear) fst_d = F_IDLE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fst_q  <= F_IDLE;
      more_q <= 1'b0;
      addr_q <= 33'd0;
      bidx_q <= 4'd0;
    end else begin
      fst_q <= fst_d;
      if (clear) begin
        more_q <= 1'b0;
      end else if (start) begin
        more_q <= 1'b0;
        addr_q <= start_addr;
      end else if (push) begin
        more_q <= next_ok;
        addr_q <= {nxt_hi_q[7:0], nxt_lo_q[31:7]};
      end else if (fst_q == F_IDLE && fst_d == F_REQ) begin
        more_q <= 1'b0;
      end
      if (fst_q == F_REQ) bidx_q <= 4'd0;
      else if (beat) bidx_q <= bidx_q + 4'd1;
    end
  end

  assign dsc_req_valid = (fst_q == F_REQ);
  assign dsc_req_addr  = {addr_q, 7'd0};
  assign dsc_ready     = 1'b1;

  // ------------------------------------------------------------ per-byte checks
  // Byte k of the beat is descriptor byte bidx*BB + k.
  localparam [7:0] CRC_END = LSN_DESC_CRC_LEN[7:0];
  // reserved bytes up to 0x6B: from 0x40 in VERSION 0x01 (KERNEL_BYTES is
  // reserved there), from 0x44 in VERSION 0x02; the VERSION byte arrives in
  // an earlier beat than byte 0x40 (checked above)
  localparam [7:0] RSVD_FIRST1 = LSN_DO_KBYTES[7:0];
  localparam [7:0] RSVD_FIRST2 = LSN_DO_RSVD_FIRST[7:0];
  wire [7:0] beat_base = {4'd0, bidx_q} << BB_LOG2;
  wire [BB-1:0] crc_be;
  wire [BB-1:0] rsvd_byte;
  genvar gk;
  generate
    for (gk = 0; gk < BB; gk = gk + 1) begin : g_byte
      localparam [7:0] KOFF = gk;
      wire [7:0] off = beat_base + KOFF;
      wire       in_rsvd = ver2_q ? (off >= RSVD_FIRST2) : (off >= RSVD_FIRST1);
      assign crc_be[gk]    = (off < CRC_END);
      assign rsvd_byte[gk] = (off < CRC_END) && in_rsvd && (dsc_data[8*gk+:8] != 8'd0);
    end
  endgenerate
  wire crc_en = beat && crc_be[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ferr_q <= 1'b0;
      rsvd_q <= 1'b0;
    end else if (fst_q == F_REQ) begin
      ferr_q <= 1'b0;
      rsvd_q <= 1'b0;
    end else if (beat) begin
      ferr_q <= ferr_q | dsc_err;
      rsvd_q <= rsvd_q | (|rsvd_byte);
    end
  end

  always @(posedge clk) begin
    if (beat && (bidx_q == CRC_BEAT)) dcrc_q <= dsc_data[32*(CRCW_IDX%WPB)+:32];
  end

  // VERSION byte: control for the reserved range of the later beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ver2_q <= 1'b0;
    else if (fst_q == F_REQ) ver2_q <= 1'b0;
    else if (beat && (bidx_q == VER_BEAT))
      ver2_q <= (dsc_data[8*VER_BYTE+:8] == LSN_DESC_VERSION2[7:0]);
  end

  lsn_crc32 #(
      .DATA_W(AXI_DW)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (fst_q == F_REQ),
      .en   (crc_en),
      .data (dsc_data),
      .be   (crc_be),
      .crc  (crc_val)
  );

  // ------------------------------------------------------------ slot writes
  // The first stored beat while inj_par is high gets the parity of its lowest
  // word inverted; inj_blk_q keeps a held inj_par from injecting twice.
  wire inj_fire = beat && (bidx_q < STORE_BEATS) && inj_par && !inj_blk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_blk_q <= 1'b0;
    else if (inj_fire) inj_blk_q <= 1'b1;
    else if (!inj_par) inj_blk_q <= 1'b0;
  end
  assign inj_par_done = inj_fire;

  // NEXT and CTRL as they arrive (word w is lane w mod WPB of beat w / WPB)
  localparam integer W2_LANE = 2 % WPB;
  localparam integer W2_BEAT_I = 2 / WPB;
  localparam [3:0] W2_BEAT = W2_BEAT_I[3:0];
  always @(posedge clk) begin
    if (beat && (bidx_q == 4'd0)) begin
      nxt_lo_q <= dsc_data[0+:32];
      nxt_hi_q <= dsc_data[32+:32];
    end
    if (beat && (bidx_q == W2_BEAT)) last_q <= dsc_data[32*W2_LANE+LSN_DC_LAST];
  end

  // a stored beat: one entry of WPB words, each with its even parity bit
  wire [EW-1:0] beat_entry;
  genvar gw;
  generate
    for (gw = 0; gw < WPB; gw = gw + 1) begin : g_lane
      wire [31:0] wdata = dsc_data[32*gw+:32];
      wire        winj = inj_fire && (gw == 0);
      assign beat_entry[33*gw+:33] = {(^wdata) ^ winj, wdata};
    end
  endgenerate

  // the flag entry, written in F_PUSH: flag word, address word and (WPB = 4)
  // KERNEL_BYTES from kb_q; lanes above are zero. With WPB = 2 KERNEL_BYTES
  // has an entry of its own, written in the cycle of its beat from the beat
  // (lane 0; lane 1, a reserved word, is stored as zero).
  wire [  31:0] flag_w = {addr_q[31:7], 4'd0, (crc_val != dcrc_q), rsvd_q, ferr_q};
  wire [  31:0] addr_w = {24'd0, addr_q[39:32]};
  wire [  31:0] kbin_w = dsc_data[31:0];
  wire [EW-1:0] flag_entry;
  wire [EW-1:0] kb_entry;
  wire          kb_beat;
  generate
    if (WPB == 4) begin : g_flag_kb
      reg [31:0] kb_q;  // KERNEL_BYTES as read
      always @(posedge clk) begin
        if (beat && (bidx_q == KB_BEAT)) kb_q <= kbin_w;
      end
      assign flag_entry = {33'd0, ^kb_q, kb_q, ^addr_w, addr_w, ^flag_w, flag_w};
      assign kb_entry   = {EW{1'b0}};
      assign kb_beat    = 1'b0;
    end else begin : g_flag_two
      assign flag_entry = {^addr_w, addr_w, ^flag_w, flag_w};
      assign kb_entry   = {33'd0, ^kbin_w, kbin_w};
      assign kb_beat    = beat && (bidx_q == KB_BEAT);
    end
  endgenerate

  wire st_beat = beat && (bidx_q < STORE_BEATS);
  wire ram_wr_en = (st_beat || kb_beat || push) && !clear;
  wire [ENT_AW-1:0] wr_ent = push ? FLAG_ENT[ENT_AW-1:0] :
      (kb_beat ? KB_ENT[ENT_AW-1:0] : bidx_q[ENT_AW-1:0]);
  wire [RAM_AW-1:0] ram_wr_addr = {wsl_q, wr_ent};
  wire [EW-1:0] ram_wr_data = push ? flag_entry : (kb_beat ? kb_entry : beat_entry);

  // ------------------------------------------------------------ copy of the head slot
  // h_load reads entry 0; the next NE-1 cycles read the others. The slot is
  // released in the cycle of its last read: a fetch into it writes no
  // earlier than three cycles later (F_REQ, then the first beat), so a read
  // and a write never meet on one entry.
  wire cp_rd = (h_load || cp_act_q) && !clear;
  wire [3:0] cp_ent = cp_act_q ? cp_idx_q : 4'd0;
  wire cp_end = cp_rd && (cp_ent == NE_LAST);
  wire [RAM_AW-1:0] ram_rd_addr = {rsl_q, cp_ent[ENT_AW-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_act_q <= 1'b0;
      cp_idx_q <= 4'd0;
      ld_valid <= 1'b0;
      ld_idx   <= 4'd0;
      ld_last  <= 1'b0;
    end else begin
      ld_valid <= cp_rd;
      ld_idx   <= cp_ent;
      ld_last  <= cp_end;
      if (clear || cp_end) begin
        cp_act_q <= 1'b0;
        cp_idx_q <= 4'd0;
      end else if (cp_rd) begin
        cp_act_q <= 1'b1;
        cp_idx_q <= cp_ent + 4'd1;
      end
    end
  end

  // slot ring: the chain start and a flush empty it (the chain start always
  // finds it empty: a chain ends only after its last descriptor or a flush)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsl_q <= 2'd0;
      rsl_q <= 2'd0;
      cnt_q <= 3'd0;
    end else if (clear || start) begin
      wsl_q <= 2'd0;
      rsl_q <= 2'd0;
      cnt_q <= 3'd0;
    end else begin
      if (push) wsl_q <= wsl_q + 2'd1;
      if (cp_end) rsl_q <= rsl_q + 2'd1;
      case ({
        push, cp_end
      })
        2'b10:   cnt_q <= cnt_q + 3'd1;
        2'b01:   cnt_q <= cnt_q - 3'd1;
        default: cnt_q <= cnt_q;
      endcase
    end
  end

  assign h_valid = (cnt_q != 3'd0);
  assign h_slot  = rsl_q;

  lsn_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(EW),
      .MB_ID(LSN_MB_ID_DESC)
  ) u_slots (
      .clk        (clk),
      .rd_en      (cp_rd),
      .rd_addr    (ram_rd_addr),
      .rd_data    (ld_entry),
      .wr_en      (ram_wr_en),
      .wr_addr    (ram_wr_addr),
      .wr_data    (ram_wr_data),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mbist_rdata)
  );

endmodule
