// ----------------------------------------------------------------------------
// tb_seq_mbist: the descriptor slot RAM through its MBIST port (sequencer
// page, Descriptor fetch and slots; interfaces page, MBIST bus).
//
//  1. Idle: a random raw entry (WPB*33 bits) into a random entry of every
//     slot (MB_ID LSN_MB_ID_DESC; slot s, entry e at s * 2^ceil(log2(NE)) + e)
//     and read back one cycle after each read, zero in the cycle after;
//     another identifier reads zero.
//  2. A chain of four or more layers whose first layer is held in its pass
//     (pass-done levels low): the descriptors fetched ahead wait in slots
//     1, 2, 3 (and 0), in chain order. Every entry of those slots reads as
//     the page's layout: lane l of entry e holds {parity, word e*WPB + l}
//     with even parity; the flag entry {address 31:7, 4'b0, CRC_BAD (zlib
//     CRC-32 of bytes 0x00-0x6B against DESC_CRC), RSVD_NZ, FETCH_ERR} in
//     lane 0 and {24'b0, address 39:32} in lane 1, other lanes zero.
//  3. The parity bit of one random word (0..17) of the descriptor in slot 2
//     is inverted by an MBIST write; the chain then runs on: its first two
//     layers complete, the third gives desc_par_ev with desc_par_addr =
//     {slot 2, word} and (after the safety unit's fault_abort) ends with
//     FAULT and no write-back; the next chain runs normally.
//
// Test body of tb_seq (tb_seq.sv, +test=mbist), included after seq_env.svh;
// test_mbist() holds the statements.
// ----------------------------------------------------------------------------
localparam int SLOT_WPB = DW / 32;  // descriptor words per entry
localparam int SLOT_EW = 33 * SLOT_WPB;  // entry bits
localparam int SLOT_NE = 16 / SLOT_WPB + 1;  // entries per slot, the last the flag entry
localparam int SLOT_STRIDE = 1 << $clog2(SLOT_NE);

function automatic logic [31:0] sq_crc32(logic [1023:0] img, int nbytes);
  logic [31:0] r = 32'hFFFF_FFFF;
  for (int i = 0; i < nbytes; i++) begin
    r = r ^ {24'd0, img[8*i+:8]};
    for (int k = 0; k < 8; k++) r = r[0] ? ((r >> 1) ^ 32'hEDB8_8320) : (r >> 1);
  end
  return ~r;
endfunction

// the expected raw entry e of the slot holding descriptor idx
function automatic logic [143:0] slot_entry(int idx, int e);
  logic [ 143:0] v = '0;
  logic [  31:0] w;
  logic [1023:0] img = dv[idx].img;
  for (int l = 0; l < SLOT_WPB; l++) begin
    if (e < SLOT_NE - 1) w = img[32*(e*SLOT_WPB+l)+:32];
    else if (l == 0) begin
      bit crc_bad = (sq_crc32(img, 'h6C) != img[32*('h6C/4)+:32]);
      bit rsvd_nz = (img[8*'h6C-1:8*'h40] != '0);
      w = {dv[idx].addr[31:7], 4'b0, crc_bad, rsvd_nz, dv[idx].ferr};
    end else if (l == 1) w = {24'b0, dv[idx].addr[39:32]};
    else w = '0;
    v[33*l+:33] = {^w, w};
  end
  return v;
endfunction

task automatic mbs_write(input int a, input logic [143:0] d);
  @(negedge clk);
  mbist_en = 1'b1;
  mbist_id = 8'(LSN_MB_ID_DESC);
  mbist_addr = 16'(a);
  mbist_we = 1'b1;
  mbist_wdata = d;
  @(negedge clk);
  mbist_en = 1'b0;
  mbist_we = 1'b0;
  mbist_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
  if (mbist_rdata !== '0) fail("mbist_rdata not zero after a raw write");
endtask

task automatic mbs_read(input int id, input int a, output logic [143:0] v);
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

task automatic test_mbist();
  logic [143:0] v, d[4];
  int ad[4];
  int ci = -1;
  int nf, w, k;
  void'($urandom(32'h5E90_0013));
  load_vectors("good");
  do_reset();
  // 1. idle raw access
  for (int s = 0; s < 4; s++) begin
    ad[s] = s * SLOT_STRIDE + $urandom_range(0, SLOT_NE - 1);
    d[s]  = {$urandom, $urandom, $urandom, $urandom, $urandom};
    d[s] &= (144'h1 << SLOT_EW) - 1;
    mbs_write(ad[s], d[s]);
  end
  for (int s = 0; s < 4; s++) begin
    mbs_read(LSN_MB_ID_DESC, ad[s], v);
    if (v !== d[s]) fail($sformatf("slot RAM address %0d: read %h, wrote %h", ad[s], v, d[s]));
  end
  mbs_read(LSN_MB_ID_DESC + 1, ad[0], v);
  if (v !== '0) fail($sformatf("MBIST id %02h read %h", LSN_MB_ID_DESC + 1, v));
  $display("%s: slot RAM: 4 entries of %0d bits written and read back raw", NAME, SLOT_EW);

  // 2. the descriptors fetched ahead of a held layer
  for (int c = 0; c < chain_first.size() && ci < 0; c++) if (chain_len[c] >= 4) ci = c;
  if (ci < 0) begin
    fail("no chain of four layers in the vectors");
    finish_test();
  end
  nf = (chain_len[ci] > 5) ? 5 : chain_len[ci];  // the running layer and up to four ahead
  done_hold = 1'b1;
  lat_max = 10;
  push_job(dv[chain_first[ci]].addr);
  k = 0;
  while (!(dsc_fetches == nf && fetch_busy == 0 && layer_active)) begin
    @(posedge clk);
    if (++k > 200000) begin
      fail($sformatf("%0d of %0d descriptors fetched", dsc_fetches, nf));
      break;
    end
  end
  repeat (50) @(posedge clk);
  for (int j = 1; j < nf; j++) begin
    int idx = chain_first[ci] + j;
    for (int e = 0; e < SLOT_NE; e++) begin
      logic [143:0] exp_v = slot_entry(idx, e);
      mbs_read(LSN_MB_ID_DESC, (j % 4) * SLOT_STRIDE + e, v);
      if (v !== exp_v)
        fail($sformatf(
             "slot %0d entry %0d (descriptor %0d of the chain): %h, expected %h",
             j % 4,
             e,
             j,
             v,
             exp_v
             ));
    end
  end
  $display("%s: %0d descriptors fetched ahead read raw from slots 1..%0d", NAME, nf - 1, nf - 1);

  // 3. a parity bit of the descriptor in slot 2 inverted
  w = $urandom_range(0, 17);
  begin
    int e = w / SLOT_WPB, l = w % SLOT_WPB;
    logic [143:0] x = slot_entry(chain_first[ci] + 2, e);
    x[33*l+32] = ~x[33*l+32];
    mbs_write(2 * SLOT_STRIDE + e, x);
    $display("%s: parity of word %0d (entry %0d, lane %0d) of slot 2 inverted", NAME, w, e, l);
  end
  for (int j = 0; j < 3; j++) begin
    end_t x = end_of(chain_first[ci] + j);
    if (j == 2) begin
      x.code = LSN_ST_FAULT;
      x.wb = 1'b0;
      x.chk_tot = 1'b0;
      x.zero_tot = 1'b1;
    end
    exp_end.push_back(x);
  end
  done_hold = 1'b0;
  // the bench's cycle limit fails the test if the event never comes
  wait (desc_par_ev);
  if (desc_par_addr !== 40'((2 << 5) | w))
    fail($sformatf(
         "desc_par_addr %h, expected %h (slot 2, word %0d)", desc_par_addr, (2 << 5) | w, w));
  repeat ($urandom_range(1, 15)) @(posedge clk);
  pulse_abort(1'b1);
  while (exp_end.size() != 0 && cyc < max_cycles - 10) @(posedge clk);
  wait_idle(400000, "chain with the inverted parity bit");
  // the next chain runs normally
  expect_chain((ci + 1) % chain_first.size());
  push_job(dv[chain_first[(ci+1)%chain_first.size()]].addr);
  wait_idle(400000, "the next chain");
  finish_test();
endtask
