lsn_pixmem: pixel memory
========================

``PM_BANKS`` banks (8 on front-camera, 4 on driver-monitor) of
``lsn_ram_1p_ecc`` (``PM_LINES/PM_BANKS`` x 128 data bits, SEC-DED), one
write port (the unpacker) and ``NFSM = 8`` read ports (the idp row FSMs).
File: ``rtl/pixmem/lsn_pixmem.v``.

Ports
-----

As on the interfaces page (section lsn_pixmem) plus ``clk``, ``rst_n``,
``scan_en``, the MBIST bus and one output asked for by the idp::

  output [NFSM-1:0] rd_ue   // with rd_valid[f]: the line is uncorrectable

Parameters ``BANKS`` (`LSN_PM_BANKS, a power
of two 2..16), ``LINES`` (`LSN_PM_LINES, a power of two, ``LINES/BANKS``
>= 2), ``NFSM`` (8, 1..15). Reader f uses ``rd_addr[f*LA_W +: LA_W]`` and
``rd_data[f*128 +: 128]``.

Banking and arbitration
-----------------------

* Line address a lives in bank ``a[BANK_W-1:0]`` at bank address
  ``a >> BANK_W``. Consecutive lines are in consecutive banks.
* Each bank has an ``lsn_rr_arb`` over N = NFSM + 1 requesters: index 0 is
  the writer, index f+1 reader f. Requester i requests bank b when its
  ``req`` is high and its address is in bank b. ``take`` is high whenever the
  bank has a request, so priority moves past every granted requester.
* ``pm_wr_gnt`` and ``rd_gnt`` are combinational from ``req``/address in the
  same cycle (``gnt`` of the addressed bank). A requester that is not granted
  holds its request (the interfaces page rule); pixmem does not depend on it.
* One access per bank per cycle; up to ``min(BANKS, NFSM+1)`` accesses per
  cycle in all.

Pipeline (2.0 ns per stage)
---------------------------

=======  ==================================================================
cycle    what
=======  ==================================================================
g        request decode by bank, round-robin grant, address and requester
         select per bank; registered at the edge (``_s1``: enable, write,
         bank address, reader index; one shared 128-bit write-data register,
         since at most one write happens per cycle)
g+1      SRAM access (``lsn_ram_1p_ecc`` en/we/addr/wdata from ``_s1``)
g+2      ECC decode of the codeword the RAM drives, inside the wrapper, into
         its result registers (corrected line, ce, ue)
g+3      the per-reader bank select of the wrapper's result registers;
         ``rd_valid[f]`` high, ``rd_data`` corrected
=======  ==================================================================

So ``rd_valid[f]`` is high exactly ``LSN_PM_RD_LAT = 3`` cycles after the
cycle of ``rd_gnt[f]``, once per grant; ``rd_data`` is valid only in that
cycle and comes from the wrapper's result registers through a BANKS:1
select, so the reader registers it with no logic in front. Each reader has a 3-stage shift of
(granted, bank index) that picks the bank. A write granted in cycle g
reaches the RAM in g+1; a read of the same bank granted in g+1 or later
reaches the RAM after it and returns the new line (the writer position moves
at the grant, so a reader that waits for it sees written data).

Errors and injection
--------------------

* ``ce_ev``/``ue_ev`` (sources ``LSN_ES_PM_CE``/``_UE``): from flops, one
  cycle after the result cycle (g+3) of a read with a corrected/uncorrectable
  error; ``err_addr`` = the line address ``{bank address, bank}``
  zero-extended to 40 bits. If several banks report in one cycle, one event
  is raised with the address of the lowest bank with an uncorrectable error,
  else of the lowest bank with a corrected error (a corrected and an
  uncorrectable error in one cycle raise both pulses with the ue address).
* ``inj_ecc`` goes only to the bank whose write is in its SRAM-access cycle
  (g+1), so the one write of that cycle consumes it; ``inj_done`` is the OR
  of the banks' ``inj_done`` (high in that cycle). The safety unit drops the
  level on ``inj_done``.
* MBIST: bank b has ``MB_ID = LSN_MB_ID_PM + b``; ``mbist_rdata`` is the OR
  of the banks. ``scan_en`` goes to every bank. Parameter ``MB_NCP``
  (default 1) is the number of MBIST bus copies at the ports
  (``mbist_en[MB_NCP]``, ``mbist_id[8*MB_NCP]``, ``mbist_addr[16*MB_NCP]``,
  ``mbist_we[MB_NCP]``, ``mbist_wdata[144*MB_NCP]``): 1, every bank on the
  one bus, or BANKS, bank b on copy b (``lsn_part_pmem``, partitions page,
  MBIST bus copies). The copies carry the same request in the same cycle.

Hazards
-------

* No state other than the arbiters' priority and the pipeline valid bits;
  nothing to flush (a reader that flushes ignores its returning data).
* rd_valid of different readers may come in one cycle from different banks.

How it is tested
----------------

Unit tests (``dv/unit/pixmem``, from this page): random writer and reader
traffic, all readers on one bank and spread over banks, random request
holding; a line-accurate memory model checks every returned line and the
3-cycle latency; fairness (no requester waits more than NFSM+1 grants of its
bank); single and double injection and the ce/ue address. The bound checker
``dv/sva/lsn_pixmem_chk.sv`` asserts one-hot grants per bank, grant implies
request, one access per bank per cycle, ``rd_valid`` exactly 3 cycles after
each grant (and only then), the bank's ``rvalid`` under every ``rd_valid``,
and at most one write per cycle.
