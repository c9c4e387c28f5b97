// ----------------------------------------------------------------------------
// lsn_test_mbist: the top-level MBIST port (integration page, "Test ports").
//   1. With MBIST_CTRL.PORT_ENABLE clear, a write and a read of a RAM are
//      ignored: mbist_rdata stays zero.
//   2. PORT_ENABLE set: one random raw word is written into a random address
//      of one RAM of every partition that holds RAMs (pixel-memory banks,
//      tracker, read reorder buffer, write burst buffer, a kernel bank of the
//      first and of the last slice; the sequencer's descriptor slot RAM,
//      sequencer page; the read DMA's head-buffer RAM, read DMA page; PRE:
//      the column buffers of the first and of the last slice, the chunk FIFO
//      and the bias file, PRE page, Storage), writes in consecutive cycles.
//   3. The words are read back in consecutive cycles. A read presented in
//      cycle k must return its word on mbist_rdata in cycle k + 4
//      (LSN_MBIST_RD_LAT); mbist_rdata is zero in every cycle that follows no
//      read by 4 cycles.
//   4. MBIST_CTRL.ACTIVE reads 1 while mbist_en is held high, 0 after.
// The words have 15 bits, the narrowest raw codeword of these RAMs (a
// tracker entry), at addresses below 16 (for PRE's RAMs row 0, quarter 0 or
// half 0, bank 0: the first RAM of each identifier).
// ----------------------------------------------------------------------------
class lsn_test_mbist extends lsn_test_base;
  virtual lsn_mbist_if mb;

  localparam int LAT = LSN_MBIST_RD_LAT;
  localparam int DATA_W = 15;

  typedef struct {
    bit [7:0]   id;
    bit [15:0]  addr;
    bit         we;
    bit [143:0] wdata;
  } req_t;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  // One request per core cycle from the list, then idle cycles; rdata of
  // every cycle is returned in got[] (index = cycle of the first request + i).
  local task automatic burst(input req_t q[$], input int tail, output bit [143:0] got[$]);
    got.delete();
    for (int i = 0; i < q.size() + tail; i++) begin
      @(negedge mb.clk);
      got.push_back(mb.rdata);
      if (i < q.size()) begin
        mb.en    = 1'b1;
        mb.id    = q[i].id;
        mb.addr  = q[i].addr;
        mb.we    = q[i].we;
        mb.wdata = q[i].wdata;
      end else begin
        mb.en    = 1'b0;
        mb.id    = '0;
        mb.addr  = '0;
        mb.we    = 1'b0;
        mb.wdata = '0;
      end
    end
    @(negedge mb.clk);
    got.push_back(mb.rdata);
  endtask

  task run();
    req_t        rams[$];
    req_t        q[$];
    bit   [143:0] got[$];
    bit   [31:0] v;
    env.start();
    env.init();
    // RAMs: pixel-memory banks, tracker, reorder buffer, write buffer, kernel
    // bank 0 of slice 0 and of the last slice
    for (int b = 0; b < LSN_PM_BANKS; b++) begin
      req_t r;
      r.id = 8'(LSN_MB_ID_PM + b);
      rams.push_back(r);
    end
    begin
      bit [7:0] ids[5];
      ids = '{8'(LSN_MB_ID_TRK), 8'(LSN_MB_ID_ROB), 8'(LSN_MB_ID_WBUF), 8'(LSN_MB_ID_KB),
              8'(LSN_MB_ID_KB + LSN_MPS * (LSN_C - 1))};
      foreach (ids[k]) begin
        req_t r;
        r.id = ids[k];
        rams.push_back(r);
      end
    end
    begin
      // descriptor slots, read DMA head-buffer RAM (index 0), PRE (PRE page,
      // Storage): column buffers of slice s at LSN_MB_ID_PRE + s, the chunk
      // FIFO at + 8, the bias file at + 9
      bit [7:0] ids[6];
      ids = '{8'(LSN_MB_ID_DESC), 8'(LSN_MB_ID_RHB), 8'(LSN_MB_ID_PRE),
              8'(LSN_MB_ID_PRE + LSN_C - 1), 8'(LSN_MB_ID_PRE + 8), 8'(LSN_MB_ID_PRE + 9)};
      foreach (ids[k]) begin
        req_t r;
        r.id = ids[k];
        rams.push_back(r);
      end
    end
    foreach (rams[k]) begin
      rams[k].addr  = 16'($urandom_range(0, 15));
      rams[k].wdata = 144'($urandom_range(1, (1 << DATA_W) - 1));
      rams[k].we    = 1'b1;
    end

    // 1. port disabled: nothing happens
    q = {rams[0]};
    q.push_back(rams[0]);
    q[1].we = 1'b0;
    burst(q, LAT + 2, got);
    foreach (got[i]) begin
      if (got[i] !== '0) fail($sformatf("mbist_rdata %h with the port disabled", got[i]));
    end

    // 2. writes, 3. reads
    env.apb.wr(LSN_R_MBIST_CTRL, 32'h1 << LSN_F_MBIST_CTRL_PORT_ENABLE);
    burst(rams, 2, got);
    q.delete();
    foreach (rams[k]) begin
      req_t r = rams[k];
      r.we = 1'b0;
      r.wdata = '0;
      q.push_back(r);
    end
    burst(q, LAT + 2, got);
    foreach (got[i]) begin
      // got[i] is the value in cycle i of the burst; the read of request j,
      // presented in cycle j, is due in cycle j + LAT
      bit [143:0] exp = '0;
      if (i >= LAT && i - LAT < q.size()) exp = rams[i-LAT].wdata;
      if (got[i] !== exp) begin
        fail($sformatf("cycle %0d of the read burst: mbist_rdata %h, expected %h (RAM %02h)", i,
                       got[i], exp, (i >= LAT && i - LAT < q.size()) ? rams[i-LAT].id : 8'h00));
      end
    end
    $display("[%s] %0d RAMs written and read back through the MBIST port, read latency %0d",
             name, rams.size(), LAT);

    // 4. ACTIVE follows mbist_en
    @(negedge mb.clk);
    mb.en = 1'b1;
    mb.id = 8'h7F;  // no RAM has this identifier
    env.bus_cycles(8);
    env.apb.rd(LSN_R_MBIST_CTRL, v);
    if (v[LSN_F_MBIST_CTRL_ACTIVE] !== 1'b1) fail("MBIST_CTRL.ACTIVE low with mbist_en high");
    @(negedge mb.clk);
    mb.en = 1'b0;
    mb.id = '0;
    env.bus_cycles(8);
    env.apb.rd(LSN_R_MBIST_CTRL, v);
    if (v[LSN_F_MBIST_CTRL_ACTIVE] !== 1'b0) fail("MBIST_CTRL.ACTIVE high with mbist_en low");
    env.apb.wr(LSN_R_MBIST_CTRL, 32'h0);
  endtask
endclass
