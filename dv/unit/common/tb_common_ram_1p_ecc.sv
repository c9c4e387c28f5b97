// ----------------------------------------------------------------------------
// tb_common_ram_1p_ecc: lsn_ram_1p_ecc against the common-cell page, sections
// "RAM wrappers" and "ECC RAM wrappers", with the reference SEC-DED code of
// secded_ref.svh.
//
// Instances 64 x 16 (MB_ID 3), 40 x 128 (MB_ID 9), 16 x 135 (MB_ID 200, the
// widest legal data) and 32 x 13 (MB_ID 77), each with its own MBIST bus and a
// model array of raw codewords. Random traffic: functional writes (encoded
// reference codeword, with inj_ecc 01 flipping code[0], 1x flipping code[0]
// and code[1]), functional reads, MBIST raw writes of reference codewords with
// 0, 1 or 2 flipped bits or random words, MBIST raw reads, other MBIST IDs,
// scan_en phases, and a reset under traffic. Checks every cycle:
// - a read in cycle n gives rvalid in cycle n+2 with rdata, ce, ue of the
//   reference decoder and raddr = the read address; one read per cycle;
// - rvalid low: ce and ue low, rdata and raddr hold the last read;
// - inj_done = functional write AND |inj_ecc in the same cycle;
// - MBIST: raw codeword read back on mbist_rdata (zero-extended) the cycle
//   after a selected read, zero otherwise; a raw read raises no rvalid; MBIST
//   writes are never corrupted by inj_ecc;
// - scan_en: no access, contents held, no rvalid; reset clears rvalid;
// - rcode_nz with every read: high exactly when the model's stored codeword
//   has a set bit; it holds the last read while rvalid is low.
// Two phases after the scan phase: zero data written with inj_ecc 00, 01 and
// 1x among random data (the page: zero data encodes to the all-zero codeword;
// a zero word with one flipped bit reads with rcode_nz high, corrected to zero
// with ce; with two, rcode_nz high and ue), then MBIST raw writes of the
// all-zero codeword and of one-bit codewords read back through the functional
// port (rcode_nz low with zero data; high, data zero and ce). Each entry keeps
// the kind of its last write; reads of each kind are counted and required.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "secded_ref.svh"

module tb_common_ram_1p_ecc_env #(
    parameter int DEPTH  = 64,
    parameter int DATA_W = 16,
    parameter int MB_ID  = 3
) (
    input  logic clk,
    input  logic rst_n,
    input  int   mode,       // 0 init, 1 functional, 2 functional+MBIST, 3 +scan, 4 final read,
                             // 6 zero words with injection, 7 MBIST zero / one-bit codewords
    output int   errs,
    output int   n_stat[12]  // reads, ce, ue, mbist reads, injections, mbist writes, then reads
                             // of kinds K_ZERO .. K_MB_ONE, and rcode_nz low reads
);
  localparam int AW = $clog2(DEPTH);
  localparam int N = DATA_W + secded_ref_chk_w(DATA_W);
  // kind of an entry's last write, for the zero-word checks
  localparam int K_OTHER = 0;  // any other write
  localparam int K_ZERO = 1;  // functional write of zero data, no injection
  localparam int K_ZERO_CE = 2;  // functional write of zero data, inj_ecc 01
  localparam int K_ZERO_UE = 3;  // functional write of zero data, inj_ecc 1x
  localparam int K_MB_ZERO = 4;  // MBIST write of the all-zero codeword
  localparam int K_MB_ONE = 5;  // MBIST write of a codeword with one set bit

  logic en = 1'b0, we = 1'b0;  // idle before the first stimulus
  logic [AW-1:0] addr;
  logic [DATA_W-1:0] wdata;
  wire rvalid;
  wire [DATA_W-1:0] rdata;
  wire ce, ue;
  wire [AW-1:0] raddr;
  wire rcode_nz;
  logic [1:0] inj_ecc;
  wire inj_done;
  logic scan_en = 1'b0;
  logic mbist_en = 1'b0;
  logic [7:0] mbist_id;
  logic [15:0] mbist_addr;
  logic mbist_we;
  logic [143:0] mbist_wdata;
  wire [143:0] mbist_rdata;

  lsn_ram_1p_ecc #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W),
      .MB_ID (MB_ID)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .en         (en),
      .we         (we),
      .addr       (addr),
      .wdata      (wdata),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .ce         (ce),
      .ue         (ue),
      .raddr      (raddr),
      .rcode_nz   (rcode_nz),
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

  logic [N-1:0] mem[DEPTH];
  int kind[DEPTH];
  int init_addr = 0;
  int final_addr = 0;
  int cyc = 0;
  initial errs = 0;
  initial for (int i = 0; i < 12; i++) n_stat[i] = 0;
  initial for (int i = 0; i < DEPTH; i++) kind[i] = K_OTHER;

  task automatic err(input string what);
    errs++;
    if (errs <= 10) $display("[%0t] %0dx%0d cycle %0d: %s", $time, DEPTH, DATA_W, cyc, what);
  endtask

  // stimulus at the falling edge
  always @(negedge clk) begin
    logic [255:0] v;
    int f;
    en = 1'b0;
    we = 1'b0;
    inj_ecc = 2'b00;
    scan_en = 1'b0;
    mbist_en = 1'b0;
    mbist_we = 1'b0;
    mbist_id = 8'($urandom);
    mbist_addr = 16'($urandom);
    for (int i = 0; i < 5; i++) mbist_wdata[32*i+:32] = $urandom;
    wdata = DATA_W'(secded_ref_rand(DATA_W));
    addr  = AW'($urandom_range(DEPTH - 1));
    case (mode)
      0: begin
        en = 1'b1;
        we = 1'b1;
        addr = AW'(init_addr);
        init_addr = (init_addr + 1) % DEPTH;
      end
      1, 2, 3: begin
        en = ($urandom_range(99) < 75);
        we = ($urandom_range(99) < 40);
        if ($urandom_range(99) < 25) inj_ecc = 2'($urandom_range(1, 3));
        if (mode >= 2 && $urandom_range(99) < 40) begin
          mbist_en = 1'b1;
          if ($urandom_range(99) < 85) mbist_id = 8'(MB_ID);
          mbist_we = $urandom_range(1);
          mbist_addr = (mbist_addr >> AW << AW) | 16'($urandom_range(DEPTH - 1));
          // raw word: a reference codeword with 0, 1 or 2 flipped bits, or random
          f = $urandom_range(3);
          if (f < 3) begin
            v = secded_ref_encode(secded_ref_rand(DATA_W), DATA_W);
            for (int i = 0; i < f; i++) v[$urandom_range(N-1)] ^= 1'b1;
            mbist_wdata[N-1:0] = v[N-1:0];
          end
        end
        if (mode == 3) scan_en = ((cyc / 30) % 2 == 1) && ($urandom_range(9) != 0);
      end
      4: begin
        en = 1'b1;
        we = 1'b0;
        addr = AW'(final_addr);
        final_addr = (final_addr + 1) % DEPTH;
      end
      6: begin
        // zero data among random data, with and without injection
        en = ($urandom_range(99) < 75);
        we = ($urandom_range(99) < 40);
        if ($urandom_range(99) < 60) wdata = '0;
        f = $urandom_range(3);
        if (f == 1) inj_ecc = 2'b01;
        else if (f == 2) inj_ecc = 2'($urandom_range(2, 3));
      end
      7: begin
        // MBIST raw writes of the all-zero codeword and of one-bit codewords,
        // MBIST raw reads, and functional reads (never a functional write)
        en = 1'b1;
        we = 1'b0;
        if ($urandom_range(99) < 50) begin
          mbist_en = 1'b1;
          mbist_id = 8'(MB_ID);
          mbist_we = ($urandom_range(99) < 75);
          mbist_addr = 16'($urandom_range(DEPTH - 1));
          mbist_wdata = '0;
          if ($urandom_range(1) == 1) mbist_wdata[$urandom_range(N-1)] = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // read pipeline model: s1 = read sampled at the last edge, s2 = the one before
  logic s1_v = 1'b0, s2_v = 1'b0;
  logic [N-1:0] s1_cw, s2_cw;
  logic [AW-1:0] s1_a, s2_a;
  int s1_k, s2_k;
  logic last_v = 1'b0;
  logic last_nz;
  logic [DATA_W-1:0] last_d;
  logic [AW-1:0] last_a;
  logic [143:0] mb_exp = '0;
  logic mb_chk = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_v   = 1'b0;
      s2_v   = 1'b0;
      last_v = 1'b0;
      mb_chk = 1'b0;
    end else begin
      logic sel, fwr;
      logic [255:0] dd;
      logic ece, eue;
      logic [N-1:0] cw;
      cyc++;
      // outputs of this cycle
      if (s2_v) begin
        secded_ref_decode(256'(s2_cw), DATA_W, dd, ece, eue);
        if (rvalid !== 1'b1) err("rvalid low two cycles after a read");
        else if (rdata !== dd[DATA_W-1:0] || ce !== ece || ue !== eue || raddr !== s2_a)
          err($sformatf(
              "read @%0d cw %h: rdata %h ce %b ue %b raddr %0d, expected %h %b %b %0d",
              s2_a,
              s2_cw,
              rdata,
              ce,
              ue,
              raddr,
              dd[DATA_W-1:0],
              ece,
              eue,
              s2_a
              ));
        // rcode_nz: the stored codeword has a set bit (all-zero only for zero data)
        if (rcode_nz !== (|s2_cw))
          err($sformatf("read @%0d cw %h: rcode_nz %b, expected %b", s2_a, s2_cw, rcode_nz, |s2_cw
              ));
        if (!(|s2_cw)) n_stat[11]++;
        // the page's statements for the zero-word kinds
        case (s2_k)
          K_ZERO, K_MB_ZERO: begin
            if (rcode_nz !== 1'b0 || rdata !== '0 || ce !== 1'b0 || ue !== 1'b0)
              err($sformatf(
                  "zero codeword @%0d (kind %0d): rcode_nz %b rdata %h ce %b ue %b",
                  s2_a,
                  s2_k,
                  rcode_nz,
                  rdata,
                  ce,
                  ue
                  ));
          end
          K_ZERO_CE, K_MB_ONE: begin
            if (rcode_nz !== 1'b1 || rdata !== '0 || ce !== 1'b1 || ue !== 1'b0)
              err($sformatf(
                  "zero word, one set bit @%0d (kind %0d): rcode_nz %b rdata %h ce %b ue %b",
                  s2_a,
                  s2_k,
                  rcode_nz,
                  rdata,
                  ce,
                  ue
                  ));
          end
          K_ZERO_UE: begin
            if (rcode_nz !== 1'b1 || ce !== 1'b0 || ue !== 1'b1)
              err($sformatf(
                  "zero word, two flipped bits @%0d: rcode_nz %b ce %b ue %b",
                  s2_a,
                  rcode_nz,
                  ce,
                  ue
                  ));
          end
          default: ;
        endcase
        if (s2_k != K_OTHER) n_stat[5+s2_k]++;
        last_v  = 1'b1;
        last_d  = dd[DATA_W-1:0];
        last_a  = s2_a;
        last_nz = |s2_cw;
        n_stat[0]++;
        if (ece) n_stat[1]++;
        if (eue) n_stat[2]++;
      end else begin
        if (rvalid !== 1'b0) err("rvalid high without a read two cycles before");
        if (ce !== 1'b0 || ue !== 1'b0) err("ce or ue high while rvalid is low");
        if (last_v && (rdata !== last_d || raddr !== last_a))
          err($sformatf(
              "rdata/raddr %h/%0d do not hold the last read %h/%0d", rdata, raddr, last_d, last_a));
        if (last_v && rcode_nz !== last_nz)
          err($sformatf("rcode_nz %b does not hold the last read's %b", rcode_nz, last_nz));
      end
      if (mb_chk && mbist_rdata !== mb_exp)
        err($sformatf("mbist_rdata %h, expected %h", mbist_rdata, mb_exp));
      // this cycle's inputs
      sel = mbist_en && (mbist_id == 8'(MB_ID));
      fwr = en && we && !scan_en && !sel;
      if (!scan_en && !sel && inj_done !== (fwr && inj_ecc != 2'b00))
        err($sformatf("inj_done %b with write %b inj_ecc %b", inj_done, fwr, inj_ecc));
      s2_v   = s1_v;
      s2_cw  = s1_cw;
      s2_a   = s1_a;
      s2_k   = s1_k;
      s1_v   = 1'b0;
      mb_exp = '0;
      mb_chk = 1'b1;
      if (scan_en) begin
        // no access
      end else if (sel) begin
        if (mbist_we) begin
          mem[mbist_addr[AW-1:0]] = mbist_wdata[N-1:0];
          if (mbist_wdata[N-1:0] == '0) kind[mbist_addr[AW-1:0]] = K_MB_ZERO;
          else if ($onehot(mbist_wdata[N-1:0])) kind[mbist_addr[AW-1:0]] = K_MB_ONE;
          else kind[mbist_addr[AW-1:0]] = K_OTHER;
          n_stat[5]++;
        end else begin
          mb_exp = 144'(mem[mbist_addr[AW-1:0]]);
          n_stat[3]++;
        end
      end else if (en && we) begin
        cw = N'(secded_ref_encode(256'(wdata), DATA_W));
        if (inj_ecc == 2'b01) cw[0] = ~cw[0];
        if (inj_ecc[1]) cw[1:0] = ~cw[1:0];
        if (inj_ecc != 2'b00) n_stat[4]++;
        mem[addr] = cw;
        if (wdata != '0) kind[addr] = K_OTHER;
        else if (inj_ecc == 2'b00) kind[addr] = K_ZERO;
        else if (inj_ecc == 2'b01) kind[addr] = K_ZERO_CE;
        else kind[addr] = K_ZERO_UE;
      end else if (en) begin
        s1_v  = 1'b1;
        s1_cw = mem[addr];
        s1_a  = addr;
        s1_k  = kind[addr];
      end
    end
  end
endmodule

module tb_common_ram_1p_ecc;
  localparam string NAME = "tb_common_ram_1p_ecc";
  localparam int NE = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  int mode = 5;
  int errs[NE];
  int st[NE][12];

  tb_common_ram_1p_ecc_env #(
      .DEPTH (64),
      .DATA_W(16),
      .MB_ID (3)
  ) u_a (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (mode),
      .errs  (errs[0]),
      .n_stat(st[0])
  );
  tb_common_ram_1p_ecc_env #(
      .DEPTH (40),
      .DATA_W(128),
      .MB_ID (9)
  ) u_b (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (mode),
      .errs  (errs[1]),
      .n_stat(st[1])
  );
  tb_common_ram_1p_ecc_env #(
      .DEPTH (16),
      .DATA_W(135),
      .MB_ID (200)
  ) u_c (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (mode),
      .errs  (errs[2]),
      .n_stat(st[2])
  );
  tb_common_ram_1p_ecc_env #(
      .DEPTH (32),
      .DATA_W(13),
      .MB_ID (77)
  ) u_d (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (mode),
      .errs  (errs[3]),
      .n_stat(st[3])
  );

  initial begin
    int total;
    #5.5 rst_n = 1'b1;
    @(posedge clk);
    mode = 0;
    repeat (64) @(posedge clk);
    mode = 1;
    repeat (3000) @(posedge clk);
    // reset with reads in flight, between edges; no access while in reset
    #0.3 rst_n = 1'b0;
    mode = 5;
    repeat (2) @(posedge clk);
    #0.3 rst_n = 1'b1;
    mode = 1;
    repeat (2000) @(posedge clk);
    mode = 2;
    repeat (6000) @(posedge clk);
    mode = 3;
    repeat (4000) @(posedge clk);
    mode = 6;
    repeat (3000) @(posedge clk);
    mode = 7;
    repeat (3000) @(posedge clk);
    mode = 4;
    repeat (66) @(posedge clk);
    mode = 5;
    repeat (4) @(posedge clk);
    total = 0;
    for (int i = 0; i < NE; i++) begin
      total += errs[i];
      $display("instance %0d: %0d reads, %0d ce, %0d ue, %0d MBIST reads, %0d injections, %0d %s",
               i, st[i][0], st[i][1], st[i][2], st[i][3], st[i][4], st[i][5], "MBIST writes");
      $display(
          "instance %0d: reads of zero words %0d, with one flip %0d, with two %0d, %s %0d/%0d", i,
          st[i][6], st[i][7], st[i][8], "MBIST zero / one-bit codewords", st[i][9], st[i][10]);
      $display("instance %0d: %0d reads with rcode_nz low", i, st[i][11]);
      if (st[i][1] < 20 || st[i][2] < 20 || st[i][3] < 50) total++;
      for (int k = 6; k <= 11; k++) if (st[i][k] < 5) total++;
    end
    if (total == 0) $display("TEST PASSED %s", NAME);
    else $display("TEST FAILED %s: %0d errors", NAME, total);
    $finish;
  end
endmodule
