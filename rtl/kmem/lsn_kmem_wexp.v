// ----------------------------------------------------------------------------
// lsn_kmem_wexp: expander of a compressed (WCOMP) kernel-blob part.
// Function: NB dense bias chunks, segments (a 16-bit map and its non-zero
//   entries: INT16 words, or INT8 bytes two per word, zero pad byte) over TC
//   dense chunks, zero padding to 8 words. Beats go into a 32-word circular
//   buffer by beat slot, each word with its step lengths; stage H parses one
//   step per cycle once its words are buffered (bias chunk; an INT16 segment
//   whole when its two chunks pair, else half 0 / half 1; one or two INT8
//   segments; padding), copies them through one rotation into X, freeing
//   them; X's one gather forms chunks.
// Flow: bt_room: space, and the beat lies inside the part (H starved on its
//   step, or fewer words ahead of H than the part surely still holds), so no
//   word of the next part is taken. bt_offer writes a beat into a free slot,
//   bt_valid takes it. No back-pressure on the chunk output.
// Latency: H step in cycle n -> X in n+1 -> ck_valid in n+2; ex_done and
//   er_ev come from X unregistered: the part ends with its last chunk.
// Errors: er_ev, er_kind (PADB, PADV, PADW), er_wbase + er_woff (word offset
//   in the part: the step's first word, a flop, and the failing word in it).
// ----------------------------------------------------------------------------
module lsn_kmem_wexp #(
    parameter integer AXI_DW = 128
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clr,         // drop everything (flush, layer start)
    // part set-up
    input  wire              start,       // pulse: a part begins (pointers to 0)
    input  wire              int8,
    input  wire [       6:0] bias_n,      // bias chunks of the part, 1..64
    input  wire [      16:0] nk,          // NIN*KH*KW (layer constant)
    input  wire [       4:0] cpt,         // weight chunks per tap, 1..16
    // beats
    output wire              bt_room,     // a beat may be written this cycle
    output wire              bt_starved,  // H waits for words of its step
    input  wire              bt_offer,    // a beat is offered (written if its slot is free)
    input  wire              bt_valid,    // the offered beat is taken this cycle
    input  wire [AXI_DW-1:0] bt_data,
    // dense chunks
    output wire              ck_valid,
    output wire              ck_bias,     // a bias chunk (else a weight chunk)
    output wire              ck_pair,     // two chunks of one tap: t (even), t+1
    output wire [     255:0] ck_data,     // chunk t in 127:0, t+1 in 255:128
    output wire              ex_done,     // pulse: the part has been parsed
    output wire              ex_idle,
    // format errors
    output wire              er_ev,
    output reg  [       1:0] er_kind,
    output wire [      23:0] er_wbase,    // word offset in the part of the step
    output reg  [       4:0] er_woff      // failing word from the step's first
);

  localparam integer BW = AXI_DW / 16;  // words per beat
  localparam integer NWB = 32;  // buffer words
  localparam [5:0] BW6 = BW[5:0];
  localparam integer ROOM_MAX_I = NWB - BW;
  localparam [5:0] ROOM_MAX = ROOM_MAX_I[5:0];
  // H phases
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_BIAS = 3'd1;
  localparam [2:0] P_SEG = 3'd2;
  localparam [2:0] P_PAD = 3'd3;
  localparam [2:0] P_DONE = 3'd4;
  // step kinds
  localparam [1:0] K_BIAS = 2'd0;
  localparam [1:0] K_SEG = 2'd1;
  localparam [1:0] K_PAD = 2'd2;
  // error kinds
  localparam [1:0] E_PADB = 2'd0;  // padding bits of a half segment
  localparam [1:0] E_PADV = 2'd1;  // INT8 pad byte
  localparam [1:0] E_PADW = 2'd2;  // padding word after the last segment

  generate
    if (AXI_DW != 64 && AXI_DW != 128) begin : g_bad_dw
      $error("lsn_kmem_wexp: AXI_DW must be 64 or 128");
    end
  endgenerate

  // Prefix counts of a 16-bit map, balanced: p[i] (5 bits at 5i) = number of
  // set bits below bit i, p[16] = all of them. Group counts of 4 bits, their
  // prefix (two adds), then the count inside the group: four adder levels.
  function [84:0] prefix16;
    input [15:0] m;
    reg [2:0] g[0:3];
    reg [4:0] gp[0:4];
    reg [1:0] loc;
    integer j;
    integer i;
    integer k;
    begin
      for (j = 0; j < 4; j = j + 1) begin
        g[j] = ({2'd0, m[4*j]} + {2'd0, m[4*j+1]}) + ({2'd0, m[4*j+2]} + {2'd0, m[4*j+3]});
      end
      gp[0] = 5'd0;
      gp[1] = {2'd0, g[0]};
      gp[2] = {2'd0, g[0]} + {2'd0, g[1]};
      gp[3] = gp[2] + {2'd0, g[2]};
      gp[4] = gp[2] + ({2'd0, g[2]} + {2'd0, g[3]});
      for (i = 0; i < 16; i = i + 1) begin
        loc = 2'd0;
        for (k = 4 * (i / 4); k < i; k = k + 1) loc = loc + {1'b0, m[k]};
        prefix16[5*i+:5] = gp[i/4] + {3'd0, loc};
      end
      prefix16[80+:5] = gp[4];
    end
  endfunction

  // ------------------------------------------------------------ buffer
  localparam integer NSLOT = NWB / BW;  // beat slots of the buffer
  localparam integer SW = (BW == 8) ? 2 : 3;  // slot index width
  reg     [    15:0] buf_q                                                       [0:NWB-1];
  reg     [     5:0] wp_q;  // words written (mod 64), a multiple of BW
  reg     [     5:0] hp_q;  // next word H parses (mod 64): the rotation's select
  // A second register of hp, updated like hp_q, drives the stored-length
  // selects and the buffered count: hp_q's load (every rotation level) would
  // otherwise delay the starved test and the beat decision behind it.
  reg     [     5:0] hps_q;
  // hp as an offset in the part, kept one step behind (hpl_q, the offset
  // before the last step; nd_q, that step's length): the 24-bit add is off
  // H's loop, and hpl_q + nd_q (from flops) is the offset of the step at hp
  reg     [    23:0] hpl_q;
  reg     [     5:0] nd_q;
  wire    [    23:0] hpa = hpl_q + {18'd0, nd_q};
  wire    [     5:0] avail = wp_q - hps_q;  // words buffered ahead of H
  wire    [  SW-1:0] wslot = wp_q[4:5-SW];  // slot the next beat fills

  integer            si;
  integer            wi;

  // Each word's step lengths if it is a map, formed as it is written: the
  // whole segment (INT8 1 + ceil(count/2), so that H can chain two segments
  // in a cycle; INT16 1 + count) and the INT16 half 0 (1 + count of bits
  // 7:0). H's starved test and issue then read one 32:1 select of a few
  // flops instead of a popcount behind the map select, so the beat decision
  // (bt_room) settles early in the cycle. int8 is a layer constant, stable
  // from before the part's first beat.
  reg     [     4:0] seglen_q                                                    [0:NWB-1];
  reg     [     3:0] lenlo_q                                                     [0:NWB-1];
  wire    [5*BW-1:0] wlen;
  wire    [4*BW-1:0] wlenlo;

  genvar gl;
  generate
    for (gl = 0; gl < BW; gl = gl + 1) begin : g_wlen
      // verilator lint_off UNUSEDSIGNAL
      wire [84:0] wpre = prefix16(bt_data[16*gl+:16]);
      // verilator lint_on UNUSEDSIGNAL
      wire [ 4:0] wpop = wpre[80+:5];
      wire [ 3:0] wpop_lo = wpre[40+:4];  // at most 8
      assign wlen[5*gl+:5]   = int8 ? {1'b0, wpop[4:1]} + {4'd0, wpop[0]} + 5'd1 : wpop + 5'd1;
      assign wlenlo[4*gl+:4] = wpop_lo + 4'd1;
    end
  endgenerate

  // A beat is written whole into its slot: every buffer word has one source.
  // An offered beat is written whenever its slot is free, taken or not (the
  // words from wp on are not buffered, so nothing reads them before a beat
  // taken rewrites the slot and wp passes it): the write enables do not wait
  // on the beat decision. A beat taken always has its slot free (bt_room).
  wire slot_free = (avail <= ROOM_MAX);

  always @(posedge clk) begin
    if (bt_offer && slot_free) begin
      for (si = 0; si < NSLOT; si = si + 1) begin
        if (wslot == si[SW-1:0]) begin
          for (wi = 0; wi < BW; wi = wi + 1) begin
            buf_q[si*BW+wi] <= bt_data[16*wi+:16];
            seglen_q[si*BW+wi] <= wlen[5*wi+:5];
            lenlo_q[si*BW+wi] <= wlenlo[4*wi+:4];
          end
        end
      end
    end
  end

  // ------------------------------------------------------------ rotation
  // rot word j = buffer word hp + j (mod 32), j = 0..17. Shift 16 first, then
  // 8, 4, 2, 1; each level forms only the words the later levels read.
  localparam integer NR = 18;
  wire [16*NWB-1:0] r16;
  wire [ 16*25-1:0] r8;
  wire [ 16*21-1:0] r4;
  wire [ 16*19-1:0] r2;
  wire [ 16*NR-1:0] rot;

  genvar gr;
  generate
    for (gr = 0; gr < NWB; gr = gr + 1) begin : g_r16
      assign r16[16*gr+:16] = hp_q[4] ? buf_q[(gr+16)%NWB] : buf_q[gr];
    end
    for (gr = 0; gr < 25; gr = gr + 1) begin : g_r8
      assign r8[16*gr+:16] = hp_q[3] ? r16[16*((gr+8)%NWB)+:16] : r16[16*gr+:16];
    end
    for (gr = 0; gr < 21; gr = gr + 1) begin : g_r4
      assign r4[16*gr+:16] = hp_q[2] ? r8[16*(gr+4)+:16] : r8[16*gr+:16];
    end
    for (gr = 0; gr < 19; gr = gr + 1) begin : g_r2
      assign r2[16*gr+:16] = hp_q[1] ? r4[16*(gr+2)+:16] : r4[16*gr+:16];
    end
    for (gr = 0; gr < NR; gr = gr + 1) begin : g_r1
      assign rot[16*gr+:16] = hp_q[0] ? r2[16*(gr+1)+:16] : r2[16*gr+:16];
    end
  endgenerate

  // H -> X registers: the step, its words, and for an INT8 pair the second
  // segment's values aligned to word 0
  localparam integer XW = 17;  // words of the longest step: a whole INT16 segment
  reg        x_v_q;
  reg [15:0] x_w_q                                                                [0:XW-1];
  reg [15:0] x_wb_q                                                               [   0:7];
  reg [ 1:0] x_kind_q;
  reg        x_h_q;
  reg        x_padb_q;  // INT16 last half segment with map bits 15:8 set
  reg        x_full_q;  // two chunks: a whole INT16 segment, or two INT8 segments
  reg [ 4:0] x_la_q;  // INT8 pair: the words of the first segment
  reg [15:0] x_ma_q;  // gather map of the low bytes (chunk t; INT16 words)
  reg [15:0] x_mb_q;  // gather map of the high bytes (chunk t+1 in INT8)
  reg [ 5:0] x_len_q;
  reg [23:0] x_hpa_q;

  // ------------------------------------------------------------ stage H
  reg [ 2:0] ph_q;
  reg        h_q;  // INT16: second half of the segment at hp
  reg [ 6:0] bleft_q;  // bias chunks not yet parsed
  reg [19:0] cleft_q;  // weight chunks not yet parsed
  reg        tcok_q;  // cleft_q is loaded
  reg [20:0] mr_q;  // words the part surely still holds from hp
  reg        tcs_q;  // the cycle after start: TC is multiplied
  reg [19:0] tc_q;  // dense weight chunks of the part

  // TC = NIN*KH*KW * chunks per tap, in its own stage after start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tcs_q <= 1'b0;
    else tcs_q <= start && !clr;
  end

  always @(posedge clk) begin
    if (tcs_q) tc_q <= nk * {15'd0, cpt};
  end

  // half 0 and INT8 steps read the map at hp (rotation word 0); half 1 uses
  // the map bits 15:8 kept from half 0
  reg [7:0] hmap_hi_q;
  wire [15:0] hmap = rot[15:0];
  // The step lengths at hp are the ones stored with the word (hlen: a whole
  // segment, hlen_lo: INT16 half 0); half 1 counts the kept map's bits 15:8
  // from its flops
  // verilator lint_off UNUSEDSIGNAL
  wire [84:0] hpre = prefix16({8'd0, hmap_hi_q});
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] hpop_hi = hpre[80+:5];
  wire [4:0] hlen = seglen_q[hps_q[4:0]];
  wire [3:0] hlen_lo = lenlo_q[hps_q[4:0]];
  wire last_chunk = (cleft_q == 20'd1);
  // the weight chunk of the tap that the next step starts with (H's own
  // copy of the placement counter): a segment whose chunks are t (even) and
  // t+1 of one tap is one step and one kernel write
  reg [3:0] hw_q;
  wire [3:0] hw_last = cpt[3:0] - 4'd1;
  wire pair_ok = !int8 && !h_q && !last_chunk && !hw_q[0] && (hw_q != hw_last);
  // INT8: two segments of the tap's chunks t (even), t+1 when both are buffered
  wire [4:0] la8 = hlen;
  wire [4:0] hpb = hps_q[4:0] + la8;
  wire [4:0] lb8 = seglen_q[hpb];
  wire [5:0] lab8 = {1'b0, la8} + {1'b0, lb8};
  wire pair8 = int8 && !last_chunk && !hw_q[0] && (hw_q != hw_last) && (avail > {1'b0, la8}) &&
      (avail >= lab8);
  wire pair_go = pair_ok || pair8;
  // INT16 with TC odd: the last segment covers one chunk (half 0 only)
  wire half_seg = !int8 && !h_q && last_chunk;
  wire [ 5:0] seg_len = int8 ? (pair8 ? lab8 : {1'b0, la8}) : pair_ok ? {1'b0, hlen} :
      h_q ? {1'b0, hpop_hi} : {2'd0, hlen_lo};
  // Starved test without the INT8 pair's chain: a pair issues only when both
  // segments are buffered (avail >= lab8), so H waits exactly when the first
  // segment (or the step without a pair) is not buffered. With no word
  // buffered the map itself is missing (the stored lengths are not valid).
  wire [ 5:0] seg_len1 = int8 ? {1'b0, la8} : pair_ok ? {1'b0, hlen} :
      h_q ? {1'b0, hpop_hi} : {2'd0, hlen_lo};
  wire seg_wait = (avail == 6'd0 && !h_q) || (avail < seg_len1);
  // the part is padded to 8 words from its first word, and hp as an offset in
  // the part has the low bits of hp itself
  wire [5:0] pad_len = {3'd0, (3'd0 - hps_q[2:0])};
  reg [5:0] need;
  reg h_wait;
  reg h_go;

  always @(*) begin
    case (ph_q)
      P_BIAS:  need = 6'd8;
      P_SEG:   need = (avail == 6'd0 && !h_q) ? 6'd1 : seg_len;
      P_PAD:   need = pad_len;
      default: need = 6'd0;
    endcase
    case (ph_q)
      P_BIAS:  h_wait = (avail < 6'd8);
      P_SEG:   h_wait = seg_wait;
      P_PAD:   h_wait = (avail < pad_len);
      default: h_wait = 1'b0;
    endcase
    h_go = ((ph_q == P_BIAS) || (ph_q == P_SEG && tcok_q) || (ph_q == P_PAD)) && !h_wait &&
           !clr && !start;
  end

  // TC is loaded two cycles after start (tcs_q, then tc_q), before any
  // segment step: a part has at least one bias chunk of 8 words
  reg tc2_q;
  wire tc_ld = tc2_q && !tcok_q;
  wire [20:0] tc_segs = int8 ? {1'b0, tc_q} : {2'b0, tc_q[19:1]} + {20'd0, tc_q[0]};
  wire [20:0] mr_add = tc_ld ? tc_segs : 21'd0;
  // a map word leaves MR when its segment's first step is parsed
  // The candidates are formed from flops; the step's issue and the INT8 pair,
  // late in the cycle, only select among them.
  wire [20:0] mr_base = mr_q + mr_add;
  wire [20:0] mr_m8 = mr_base - 21'd8;
  wire [20:0] mr_m2 = mr_base - 21'd2;
  wire [20:0] mr_m1 = mr_base - 21'd1;
  wire [20:0] mr_d = (h_go && ph_q == P_BIAS) ? mr_m8 : (h_go && ph_q == P_SEG && pair8) ? mr_m2 :
      (h_go && ph_q == P_SEG && !h_q) ? mr_m1 : mr_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tc2_q <= 1'b0;
    else tc2_q <= tcs_q && !clr && !start;
  end

  always @(posedge clk) begin
    if (h_go && ph_q == P_SEG && !h_q) hmap_hi_q <= hmap[15:8];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hw_q <= 4'd0;
    end else if (clr || start) begin
      hw_q <= 4'd0;
    end else if (h_go && ph_q == P_SEG) begin
      if (pair_go) hw_q <= (hw_q + 4'd1 == hw_last) ? 4'd0 : hw_q + 4'd2;
      else hw_q <= (hw_q == hw_last) ? 4'd0 : hw_q + 4'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_q    <= P_IDLE;
      h_q     <= 1'b0;
      bleft_q <= 7'd0;
      cleft_q <= 20'd0;
      tcok_q  <= 1'b0;
      mr_q    <= 21'd0;
      wp_q    <= 6'd0;
      hp_q    <= 6'd0;
      hps_q   <= 6'd0;
      hpl_q   <= 24'd0;
      nd_q    <= 6'd0;
    end else if (clr || start) begin
      ph_q    <= clr ? P_IDLE : P_BIAS;
      h_q     <= 1'b0;
      bleft_q <= bias_n;
      cleft_q <= 20'd0;
      tcok_q  <= 1'b0;
      mr_q    <= {11'd0, bias_n, 3'd0};
      wp_q    <= 6'd0;
      hp_q    <= 6'd0;
      hps_q   <= 6'd0;
      hpl_q   <= 24'd0;
      nd_q    <= 6'd0;
    end else begin
      if (bt_valid) wp_q <= wp_q + BW6;
      if (h_go) hp_q <= hp_q + need;
      if (h_go) hps_q <= hps_q + need;
      hpl_q <= hpa;
      nd_q  <= h_go ? need : 6'd0;
      // words surely left: 8 per bias chunk, one per map not yet parsed
      mr_q  <= mr_d;
      if (tc_ld) begin
        tcok_q  <= 1'b1;
        cleft_q <= tc_q;
      end
      if (h_go) begin
        case (ph_q)
          P_BIAS: begin
            bleft_q <= bleft_q - 7'd1;
            if (bleft_q == 7'd1) ph_q <= P_SEG;
          end
          P_SEG: begin
            if (pair_go) begin
              cleft_q <= cleft_q - 20'd2;
              if (cleft_q == 20'd2) ph_q <= P_PAD;
            end else begin
              cleft_q <= cleft_q - 20'd1;
              h_q     <= !int8 && !h_q && !half_seg;
              if (last_chunk) ph_q <= P_PAD;
            end
          end
          P_PAD:   ph_q <= P_DONE;
          default: ;
        endcase
      end
    end
  end

  // a beat lies inside the part when H needs it, or when fewer words are
  // buffered ahead of H than the part surely still holds
  wire       starved = ((ph_q == P_BIAS) || (ph_q == P_SEG) || (ph_q == P_PAD)) && h_wait;
  // The part ends on an 8-word boundary at or above hp + MR, so the words
  // up to that boundary (MRX from hp) are in the part; a beat at wp lies
  // inside it when fewer than MRX words are buffered ahead of H.
  wire [2:0] pad8 = 3'd0 - (hps_q[2:0] + mr_q[2:0]);
  wire [6:0] mrx_lo = {1'b0, mr_q[5:0]} + {4'd0, pad8};
  wire       ahead_ok = (mr_q[20:6] != 15'd0) || ({1'b0, avail} < mrx_lo);
  assign bt_room = slot_free && (ph_q != P_IDLE) && (ph_q != P_DONE) && (starved || ahead_ok);
  assign bt_starved = starved;

  // ------------------------------------------------------------ H -> X
  // INT8 pair: the second segment starts at rotation word la (1..9); its map
  // and values are rot[la .. la+8], a shift of rot[1..17] by la - 1 (0..8):
  // shift 8 alone, else shifts 4, 2, 1
  wire [3:0] bsh = la8[3:0] - 4'd1;
  wire [16*12-1:0] b4;
  wire [16*10-1:0] b2;
  wire [16*9-1:0] b1;
  wire [16*9-1:0] bseg;

  genvar gb;
  generate
    for (gb = 0; gb < 12; gb = gb + 1) begin : g_b4
      assign b4[16*gb+:16] = bsh[2] ? rot[16*(gb+5)+:16] : rot[16*(gb+1)+:16];
    end
    for (gb = 0; gb < 10; gb = gb + 1) begin : g_b2
      assign b2[16*gb+:16] = bsh[1] ? b4[16*(gb+2)+:16] : b4[16*gb+:16];
    end
    for (gb = 0; gb < 9; gb = gb + 1) begin : g_b1
      assign b1[16*gb+:16]   = bsh[0] ? b2[16*(gb+1)+:16] : b2[16*gb+:16];
      assign bseg[16*gb+:16] = bsh[3] ? rot[16*(gb+9)+:16] : b1[16*gb+:16];
    end
  endgenerate

  // the gather maps in the form X uses them. They follow int8 of H's cycle
  // while X reads int8 live: int8 changes only with a new layer (after clr,
  // with X empty), never while a step is in X.
  wire [15:0] ma_d = (int8 || pair_ok) ? hmap : h_q ? {8'd0, hmap_hi_q} : {8'd0, hmap[7:0]};
  wire [15:0] mb_d = !int8 ? ma_d : pair8 ? bseg[15:0] : 16'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_v_q <= 1'b0;
    end else begin
      x_v_q <= h_go;
    end
  end

  integer xi;

  always @(posedge clk) begin
    if (h_go) begin
      for (xi = 0; xi < XW; xi = xi + 1) x_w_q[xi] <= rot[16*xi+:16];
      for (xi = 0; xi < 8; xi = xi + 1) x_wb_q[xi] <= bseg[16*(xi+1)+:16];
    end
  end

  always @(posedge clk) begin
    if (h_go) begin
      x_kind_q <= (ph_q == P_BIAS) ? K_BIAS : (ph_q == P_SEG) ? K_SEG : K_PAD;
      x_h_q    <= h_q;
      x_padb_q <= (ph_q == P_SEG) && half_seg && (hmap[15:8] != 8'd0);
      x_full_q <= (ph_q == P_SEG) && pair_go;
      x_la_q   <= la8;
      x_ma_q   <= ma_d;
      x_mb_q   <= mb_d;
      x_len_q  <= need;
      x_hpa_q  <= hpa;
    end
  end


  // ------------------------------------------------------------ stage X
  // One gather of 16 positions for every segment step. Input v: INT16 the
  // value word v (x_w[1+v], or x_w[v] for half 1, whose step has no map);
  // INT8 value byte v of the first segment (low byte) and of the second
  // (high byte). Output i takes input pa(i) / pb(i), the set bits of the
  // map below bit i, so it selects among inputs 0..i only.
  // verilator lint_off UNUSEDSIGNAL
  wire [ 84:0] xa_pre = prefix16(x_ma_q);
  wire [ 84:0] xb_pre = prefix16(x_mb_q);
  // verilator lint_on UNUSEDSIGNAL
  wire [  7:0] g_in_lo                                                 [0:15];
  wire [  7:0] g_in_hi                                                 [0:15];
  wire [255:0] g_out;  // output i: low byte at 16i, high byte at 16i+8

  genvar gv;
  genvar gc;
  generate
    for (gv = 0; gv < 16; gv = gv + 1) begin : g_gin
      wire [15:0] w16 = x_h_q ? x_w_q[gv] : x_w_q[gv+1];
      wire [ 7:0] a8 = x_w_q[1+gv/2][8*(gv%2)+:8];
      wire [ 7:0] b8 = x_wb_q[gv/2][8*(gv%2)+:8];
      assign g_in_lo[gv] = int8 ? a8 : w16[7:0];
      assign g_in_hi[gv] = int8 ? b8 : w16[15:8];
    end
    for (gv = 0; gv < 16; gv = gv + 1) begin : g_gout
      // select width of output gv: inputs 0..gv; leaves above gv repeat input gv
      localparam integer SELW = (gv < 2) ? 1 : (gv < 4) ? 2 : (gv < 8) ? 3 : 4;
      localparam integer NL = 1 << SELW;
      wire [SELW-1:0] pa = xa_pre[5*gv+:SELW];
      wire [SELW-1:0] pb = xb_pre[5*gv+:SELW];
      wire [     7:0] lo_l                    [0:NL-1];
      wire [     7:0] hi_l                    [0:NL-1];
      for (gc = 0; gc < NL; gc = gc + 1) begin : g_leaf
        assign lo_l[gc] = g_in_lo[(gc<=gv)?gc : gv];
        assign hi_l[gc] = g_in_hi[(gc<=gv)?gc : gv];
      end
      assign g_out[16*gv+:8]   = x_ma_q[gv] ? lo_l[pa] : 8'd0;
      assign g_out[16*gv+8+:8] = x_mb_q[gv] ? hi_l[pb] : 8'd0;
    end
  endgenerate

  reg     [255:0] xd;
  reg             padw_bad;
  reg     [  2:0] padw_idx;
  integer         i;

  always @(*) begin
    xd = 256'd0;
    padw_bad = 1'b0;
    padw_idx = 3'd0;
    case (x_kind_q)
      K_BIAS: begin
        for (i = 0; i < 8; i = i + 1) xd[16*i+:16] = x_w_q[i];
      end
      K_SEG: begin
        if (int8) begin
          // chunk t from the low bytes, chunk t+1 (a pair) from the high bytes
          for (i = 0; i < 16; i = i + 1) begin
            xd[8*i+:8]     = g_out[16*i+:8];
            xd[128+8*i+:8] = g_out[16*i+8+:8];
          end
        end else begin
          xd = g_out;
        end
      end
      default: begin
        // padding words: the lowest non-zero one is the error
        for (i = 6; i >= 0; i = i - 1) begin
          if (i < x_len_q && x_w_q[i] != 16'd0) begin
            padw_bad = 1'b1;
            padw_idx = i[2:0];
          end
        end
      end
    endcase
  end

  // INT8: with an odd count the high byte of the last value word is zero
  wire [  4:0] xpop = xa_pre[80+:5];
  wire [  4:0] xlast = 5'd1 + {2'd0, xpop[3:1]};
  wire [  7:0] xlast_hi = x_w_q[xlast][15:8];
  wire         padv_a = (x_kind_q == K_SEG) && int8 && xpop[0] && (xlast_hi != 8'd0);
  wire [  4:0] xbpop = xb_pre[80+:5];
  wire [  7:0] xblast_hi = x_wb_q[xbpop[3:1]][15:8];
  wire [  4:0] xblast = x_la_q + 5'd1 + {1'b0, xbpop[4:1]};
  wire         padv_b = (x_kind_q == K_SEG) && int8 && x_full_q && xbpop[0] && (xblast_hi != 8'd0);
  wire         padv_bad = padv_a || padv_b;
  wire         padb_bad = (x_kind_q == K_SEG) && x_padb_q;

  wire         x_bad = padb_bad || padv_bad || padw_bad;
  reg          ck_v_q;
  reg          ck_b_q;
  reg          ck_p_q;
  reg  [255:0] ck_d_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_v_q <= 1'b0;
    end else begin
      ck_v_q <= x_v_q && (x_kind_q != K_PAD) && !x_bad && !clr;
    end
  end

  always @(posedge clk) begin
    if (x_v_q && x_kind_q != K_PAD) begin
      ck_b_q <= (x_kind_q == K_BIAS);
      ck_p_q <= x_full_q && (x_kind_q == K_SEG);
      ck_d_q <= xd;
    end
  end

  // the failing word is returned as the step's offset (a flop) and a small
  // offset within the step, so that the caller adds them in a later stage
  always @(*) begin
    if (padb_bad) begin
      er_kind = E_PADB;
      er_woff = 5'd0;
    end else if (padv_a) begin
      er_kind = E_PADV;
      er_woff = 5'd1 + {1'b0, xpop[4:1]};
    end else if (padv_b) begin
      er_kind = E_PADV;
      er_woff = xblast;
    end else begin
      er_kind = E_PADW;
      er_woff = {2'd0, padw_idx};
    end
  end

  assign er_wbase = x_hpa_q;

  assign ck_valid = ck_v_q;
  assign ck_bias  = ck_b_q;
  assign ck_pair  = ck_p_q;
  assign ck_data  = ck_d_q;
  assign ex_done  = x_v_q && (x_kind_q == K_PAD) && !padw_bad && !clr;
  assign ex_idle  = !x_v_q && !ck_v_q;
  assign er_ev    = x_v_q && x_bad && !clr;

endmodule
