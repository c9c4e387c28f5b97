// ----------------------------------------------------------------------------
// tb_kbank: vector bench of lsn_kbank (the kernel memory page, section lsn_kbank).
//
// Reads one vector per cycle from +vectors (written by dv/unit/kmem/run_kmem.py
// from its model): rst_n, rd_en/rd_addr/rd_half, wr_en/wr_addr/wr_half/wr_data, inj_ecc,
// scan_en, the MBIST bus, and the outputs expected in that cycle: rd_valid
// and, when valid, rd_data, ce_ev, ue_ev, err_addr, rd_nz; inj_done; mbist_rdata.
// rd_nz is expected high exactly when the model's stored codeword of the read
// has a set bit; it is compared only with rd_valid (the page defines it there).
// Inputs change after the falling edge and the outputs of the same cycle are
// compared 1 ns later (inj_done is combinational, the others from flops).
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_kbank;

  localparam integer DEPTH = `LSN_KB_WORDS;
  localparam integer AW = $clog2(DEPTH);
  localparam integer MB_ID = 'h80 + 37;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          rd_en = 1'b0;
  logic [AW-1:0] rd_addr = '0;
  logic          rd_half = 1'b0;
  logic          rd_valid;
  logic [  15:0] rd_data;
  logic          wr_en = 1'b0;
  logic [AW-1:0] wr_addr = '0;
  logic          wr_half = 1'b0;
  logic [  15:0] wr_data = '0;
  logic          ce_ev;
  logic          ue_ev;
  logic          rd_nz;
  logic [AW-1:0] err_addr;
  logic [   1:0] inj_ecc = '0;
  logic          inj_done;
  logic          scan_en = 1'b0;
  logic          mbist_en = 1'b0;
  logic [   7:0] mbist_id = '0;
  logic [  15:0] mbist_addr = '0;
  logic          mbist_we = 1'b0;
  logic [ 143:0] mbist_wdata = '0;
  logic [ 143:0] mbist_rdata;

  lsn_kbank #(
      .DEPTH(DEPTH),
      .MB_ID(MB_ID)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (rd_en),
      .rd_half    (rd_half),
      .rd_addr    (rd_addr),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .rd_nz      (rd_nz),
      .wr_en      (wr_en),
      .wr_half    (wr_half),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .ce_ev      (ce_ev),
      .ue_ev      (ue_ev),
      .err_addr   (err_addr),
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

  always #5 clk = ~clk;

  string vpath, name;
  int fd, ncycles, cyc;
  int errors = 0;
  int n_rd = 0, n_ce = 0, n_ue = 0, n_mb = 0, n_inj = 0;
  int n_nz0_h[2] = '{0, 0};  // reads with rd_nz expected low, per half
  // +halves: per half (err_addr MSB, MBIST address MSB) and read-with-write counts
  int n_ce_h[2] = '{0, 0}, n_ue_h[2] = '{0, 0}, n_mb_h[2] = '{0, 0}, n_both = 0;
  logic prev_mb_half = 1'b0;
  logic [31:0]
      v_rst, v_rd, v_ra, v_rh, v_wr, v_wa, v_wh, v_wd, v_inj, v_scan, v_mben, v_mbid, v_mba;
  logic [31:0] v_mbwe, v_mbwd, e_care, e_rv, e_rd, e_ce, e_ue, e_ea, e_injd, e_nz;
  logic [143:0] e_mbr;

  task automatic mismatch(input string what, input logic [143:0] exp, input logic [143:0] got);
    errors++;
    if (errors <= 25) $display("cycle %0d: %s expected %0h got %0h", cyc, what, exp, got);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vpath)) $fatal(1, "TEST FAILED tb_kbank: no +vectors");
    if (!$value$plusargs("ncycles=%d", ncycles)) ncycles = 0;
    if (!$value$plusargs("name=%s", name)) name = "kbank";
    fd = $fopen(vpath, "r");
    if (fd == 0) $fatal(1, "TEST FAILED %s: cannot open %s", name, vpath);
    for (cyc = 0; cyc < ncycles; cyc++) begin
      @(negedge clk);
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              v_rst,
              v_rd,
              v_ra,
              v_rh,
              v_wr,
              v_wa,
              v_wh,
              v_wd,
              v_inj,
              v_scan,
              v_mben,
              v_mbid,
              v_mba,
              v_mbwe,
              v_mbwd,
              e_care,
              e_rv,
              e_rd,
              e_ce,
              e_ue,
              e_ea,
              e_injd,
              e_mbr,
              e_nz
          ) != 24) begin
        $display("TEST FAILED %s: vector file ends at cycle %0d", name, cyc);
        $finish;
      end
      rst_n       = v_rst[0];
      rd_en       = v_rd[0];
      rd_addr     = v_ra[AW-1:0];
      rd_half     = v_rh[0];
      wr_en       = v_wr[0];
      wr_addr     = v_wa[AW-1:0];
      wr_half     = v_wh[0];
      wr_data     = v_wd[15:0];
      inj_ecc     = v_inj[1:0];
      scan_en     = v_scan[0];
      mbist_en    = v_mben[0];
      mbist_id    = v_mbid[7:0];
      mbist_addr  = v_mba[15:0];
      mbist_we    = v_mbwe[0];
      mbist_wdata = {112'd0, v_mbwd};
      #1;
      if (rst_n) begin
        if (rd_valid !== e_rv[0]) mismatch("rd_valid", e_rv, rd_valid);
        if (e_care[0]) begin
          n_rd++;
          n_ce += int'(e_ce[0]);
          n_ue += int'(e_ue[0]);
          n_ce_h[e_ea[AW-1]] += int'(e_ce[0]);
          n_ue_h[e_ea[AW-1]] += int'(e_ue[0]);
          if (rd_data !== e_rd[15:0]) mismatch("rd_data", e_rd, rd_data);
          if (err_addr !== e_ea[AW-1:0]) mismatch("err_addr", e_ea, err_addr);
          if (rd_nz !== e_nz[0]) mismatch("rd_nz", e_nz, rd_nz);
          n_nz0_h[e_ea[AW-1]] += int'(!e_nz[0]);
        end
        if (ce_ev !== (e_care[0] & e_ce[0])) mismatch("ce_ev", e_ce & e_care, ce_ev);
        if (ue_ev !== (e_care[0] & e_ue[0])) mismatch("ue_ev", e_ue & e_care, ue_ev);
        if (inj_done !== e_injd[0]) mismatch("inj_done", e_injd, inj_done);
        if (mbist_rdata !== e_mbr) mismatch("mbist_rdata", e_mbr, mbist_rdata);
        n_mb += int'(e_mbr != 0);
        n_mb_h[prev_mb_half] += int'(e_mbr != 0);
        n_inj += int'(e_injd[0]);
        n_both += int'(rd_en && wr_en);
      end
      prev_mb_half = mbist_addr[AW-1];
    end
    $fclose(fd);
    $display("%0d reads (%0d ce, %0d ue), %0d MBIST words, %0d injections", n_rd, n_ce, n_ue, n_mb,
             n_inj);
    $display("reads with rd_nz low: %0d in half 0, %0d in half 1", n_nz0_h[0], n_nz0_h[1]);
    if (n_nz0_h[0] == 0 || n_nz0_h[1] == 0) begin
      errors++;
      $display("a half without a read of the all-zero codeword");
    end
    if ($test$plusargs("halves")) begin
      $display("per half: ce %0d/%0d, ue %0d/%0d, MBIST reads %0d/%0d; %0d cycles with a read %s",
               n_ce_h[0], n_ce_h[1], n_ue_h[0], n_ue_h[1], n_mb_h[0], n_mb_h[1], n_both,
               "and a write");
      if (n_ce_h[0] == 0 || n_ce_h[1] == 0 || n_ue_h[0] == 0 || n_ue_h[1] == 0 ||
          n_mb_h[0] == 0 || n_mb_h[1] == 0 || n_both == 0) begin
        errors++;
        $display("a half without corrected or uncorrectable reads, MBIST reads, or no cycle %s",
                 "with a read of one half and a write of the other");
      end
    end
    if (errors == 0 && n_ce > 0 && n_ue > 0 && n_mb > 0)
      $display("TEST PASSED %s (%0d cycles)", name, cyc);
    else $display("TEST FAILED %s: %0d mismatches", name, errors);
    $finish;
  end

endmodule
