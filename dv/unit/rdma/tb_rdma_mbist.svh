// ----------------------------------------------------------------------------
// tb_rdma_mbist: MBIST raw access of the read DMA's RAMs (read DMA page,
// Head-buffer RAM; interfaces page, MBIST bus; common cells page, SEC-DED
// code and RAM wrappers).
//
//  1. Idle: a random raw word into one random row of every staging region of
//     the head-buffer RAM (LSN_MB_ID_RHB, 2048 rows of DW+2 data bits plus
//     check bits) and into random ROB rows (LSN_MB_ID_ROB), then read back:
//     the word one cycle after the read and zero in the cycle after that; no
//     data for LSN_MB_ID_RHB + 1..3 (unused) and for an identifier that is
//     not the read DMA's.
//  2. One pass of ngrp = g + 1 groups of 64 beats: the consumer takes groups
//     0..g-1 in turn and then never takes a beat of g, so every beat of g is
//     staged (four of them moved on to its output FIFO). Each staged row
//     256*g + i reads as the SEC-DED codeword
//     (secded_ref.svh) of {err 0, end (last beat of the region), the beat}.
//  3. Row 256*g + 40 is rewritten by MBIST with that codeword and one data
//     bit flipped; the consumer then takes the group: beat 40 arrives
//     corrected, with one rob_ce_ev at 0x800 + 256*g + 40; every other beat
//     exact, no other ECC event.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=mbist.
// ----------------------------------------------------------------------------
`include "secded_ref.svh"

localparam int HBR_DW = DW + 2;
localparam int HBR_CW = HBR_DW + secded_ref_chk_w(HBR_DW);
localparam int ROB_CW = DW + secded_ref_chk_w(DW);

task automatic mbr_write(input int id, input int a, input logic [143:0] w);
  @(negedge clk);
  mbist_en = 1'b1;
  mbist_id = 8'(id);
  mbist_addr = 16'(a);
  mbist_we = 1'b1;
  mbist_wdata = w;
  @(negedge clk);
  mbist_en = 1'b0;
  mbist_we = 1'b0;
  mbist_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
  if (mbist_rdata !== '0) fail("mbist_rdata not zero after a raw write");
endtask

task automatic mbr_read(input int id, input int a, output logic [143:0] v);
  @(negedge clk);
  mbist_en   = 1'b1;
  mbist_id   = 8'(id);
  mbist_addr = 16'(a);
  mbist_we   = 1'b0;
  @(negedge clk);
  mbist_en = 1'b0;
  mbist_id = '0;
  v = mbist_rdata;
  @(negedge clk);
  if (mbist_rdata !== '0) fail("mbist_rdata not zero in the cycle after the read data");
endtask

function automatic logic [143:0] hbr_code(logic [DW-1:0] d, bit e, bit err);
  logic [255:0] c;
  c = secded_ref_encode({{(256 - HBR_DW) {1'b0}}, err, e, d}, HBR_DW);
  return 144'(c[HBR_CW-1:0]);
endfunction

typedef struct {
  int id;
  int a;
  logic [143:0] d;
} mw_t;

task automatic test_mbist();
  mw_t q[$];
  logic [143:0] v;
  int g = 5;
  int nb = 64;
  int k;
  void'($urandom(32'h2D0A_0014));
  do_reset();
  axi_timeout = 32'd20000;
  // 1. idle raw access
  for (int gg = 0; gg < 8; gg++)
    q.push_back('{LSN_MB_ID_RHB, 256 * gg + $urandom_range(0, 255), '0});
  for (int s = 0; s < 4; s++) q.push_back('{LSN_MB_ID_ROB, $urandom_range(0, 255), '0});
  foreach (q[i]) begin
    int w = (q[i].id == LSN_MB_ID_RHB) ? HBR_CW : ROB_CW;
    q[i].d = {$urandom, $urandom, $urandom, $urandom, $urandom};
    q[i].d &= (144'h1 << w) - 1;
    mbr_write(q[i].id, q[i].a, q[i].d);
  end
  foreach (q[i]) begin
    mbr_read(q[i].id, q[i].a, v);
    if (v !== q[i].d)
      fail($sformatf("MBIST id %02h row %0d: read %h, wrote %h", q[i].id, q[i].a, v, q[i].d));
  end
  for (int id = LSN_MB_ID_RHB + 1; id < LSN_MB_ID_RHB + 4; id++) begin
    mbr_read(id, q[0].a, v);
    if (v !== '0) fail($sformatf("MBIST id %02h (no RAM) read %h", id, v));
  end
  mbr_read(LSN_MB_ID_PRE, q[0].a, v);
  if (v !== '0) fail($sformatf("MBIST id %02h (not the read DMA's) read %h", LSN_MB_ID_PRE, v));
  $display("%s: %0d rows written and read back raw (head-buffer RAM %0d bits, ROB %0d bits)", NAME,
           q.size(), HBR_CW, ROB_CW);

  // 2. the staged beats of group g, read raw
  ar_ready_pct = 100;
  r_gap_pct = 0;
  lat_min = 5;
  lat_max = 30;
  kd_ready_pct = 100;
  in_ready_pct = 100;
  sel_fixed = 0;
  @(negedge clk);
  set_layer(64'h18_0000_0000, 64'h28_0000_0000, nb * BB, g + 1);
  set_pass(0, 0, 256, 1'b0, 0);
  pulse_pass_start();
  // the groups before g first, then g selected but not taken
  for (int gg = 0; gg < g; gg++) begin
    sel_fixed = gg;
    k = 0;
    while (!grp_stopped[gg]) begin
      @(negedge clk);
      if (++k > 20000) fail($sformatf("group %0d not delivered", gg));
    end
  end
  in_ready_pct = 0;
  sel_fixed = g;
  k = 0;
  while (outstanding() != 0 || exp_bursts[2+g].size() != 0 || exp_beats[1].size() != 0) begin
    @(negedge clk);
    if (++k > 20000) fail("group g not read");
  end
  repeat (40) @(negedge clk);
  // four beats may have moved on to the output FIFO; the rows keep their words
  for (int i = 0; i < nb; i++) begin
    longint a = cfg_in_base + g * cfg_in_str + i * BB;
    logic [143:0] e = hbr_code(beat_data(a), i == nb - 1, 1'b0);
    mbr_read(LSN_MB_ID_RHB, 256 * g + i, v);
    if (v !== e)
      fail($sformatf("staging row %0d of group %0d (beat %010h): %h, expected %h", i, g, a, v, e));
  end
  $display("%s: %0d staged beats of group %0d read raw as their codewords", NAME, nb, g);

  // 3. one flipped data bit in row 40, then the group is taken
  begin
    longint a = cfg_in_base + g * cfg_in_str + 40 * BB;
    int b = $urandom_range(0, DW - 1);
    logic [143:0] e = hbr_code(beat_data(a), 1'b0, 1'b0);
    e[b] = ~e[b];
    mbr_write(LSN_MB_ID_RHB, 256 * g + 40, e);
    inj_row = 32'h800 + 256 * g + 40;
    inj_beat_addr = a;
    inj_ecc_double = 1'b0;
    $display("%s: data bit %0d of staging row 40 flipped by MBIST", NAME, b);
  end
  in_ready_pct = 100;
  wait_cond_pass(20000, "group g taken");
  wait_idle(2000, "end of pass");
  if (n_ce != 1 || n_ue != 0)
    fail($sformatf("%0d rob_ce_ev, %0d rob_ue_ev after one flipped bit", n_ce, n_ue));
  inj_row   = -1;
  sel_fixed = -1;
  finish_test();
endtask
