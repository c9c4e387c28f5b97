Synthesis and timing
====================

This page says how Lesath-NPU is synthesized and timed in the stock
OpenROAD flow scripts on the ASAP7 platform, what was run, and what the runs
measured. Every figure below names the make target and the run that produced
it; what was not run is listed at the end.

Targets
-------

``make synth`` (front-camera) and ``make synth-dm`` (driver-monitor) each run
two steps of the stock flow (``$(FLOW_HOME)/Makefile``, ``FLOW_HOME`` defaults
to ``/opt/orfs/flow``) with ``DESIGN_CONFIG=syn/config.mk``:

1. ``synth``: Yosys with the slang front end reads the configuration's file
   list ``rtl/lsn_<cfg>.f`` with ``LSN_ASAP7`` defined, maps to the ASAP7 RVT
   cells and the platform's fakeram/fakeregfile macros, and writes
   ``1_synth.odb``.
2. ``run RUN_SCRIPT=syn/sta_synth.tcl``: OpenROAD loads the synthesized
   netlist with both corners and reports setup timing at the slow corner
   (WC) before placement.

Everything is written under ``build/synth/<cfg>/`` (``results``, ``reports``,
``logs`` and ``objects``, each under ``asap7/lsn_npu_<cfg>/base``); nothing is
written into the source tree. Make variables: ``SYNTH_CORES`` (default 4,
passed as ``NUM_CORES``), ``SYNTH_HIERARCHICAL`` (default 1: the unit
hierarchy is kept, so ``synth_stat.txt`` gives cells per instance).

``make synth-unit UNIT=<module> [UNIT_CFG=dm]`` runs the same two steps on
one module as the top, timed with ``syn/lsn_unit.sdc`` (30% of the period
as input and output delay; a unit with a ``clk_bus`` port, the bus
partition ``lsn_part_bus``, also has the bus clock there, at 2.5 ns and
asynchronous to ``clk_core``, with the AXI and APB ports and ``irq`` on it,
and ``qactive`` on both clocks),
in ``$(BUILD)/synth-unit/<module>-<cfg>/``: ``syn/config.mk`` sets the
flow's ``WORK_HOME`` under the source tree's ``build/``, and the target
gives ``WORK_HOME`` on the command line so that the work follows
``BUILD``. For a partition wrapper (``lsn_part_*``) a third step times the
same netlist once more with the layout's constraints, ``syn/lsn_part.sdc``,
or the ``SDC_FILE`` of the partition's line in ``syn/pnr_parts.txt`` with
the line's ``LSN_*`` variables (the bus partition: ``syn/lsn_part_bus.sdc``)
(copied into the results folder as ``1_synth_part.sdc``; port budgets 0.40
in and 0.70 out of the period, referred to a partition flop, inputs driven
by a ``BUFx4``; partitions page, Layout budgets), into
``synth_sta_part.rpt`` and the other reports of ``syn/sta_synth.tcl`` with
the suffix ``_part``. With those budgets an output port driven by a flop
has at most about +480 ps (its 0.70 output delay leaves 600 ps), and an
input port arrives 200 ps later than with ``syn/lsn_unit.sdc``.

Flow settings (syn/config.mk)
-----------------------------

* Configuration selector ``LSN_CFG`` (``fc`` or ``dm``); design ``lsn_npu``,
  nickname ``lsn_npu_<cfg>``, ``WORK_HOME`` in ``build/synth/<cfg>``.
* Sources: the ``.f`` list is flattened (nested ``-f`` lists followed) into
  ``VERILOG_FILES``, ``VERILOG_DEFINES`` (the list's ``+define+`` plus
  ``-DLSN_ASAP7``) and ``VERILOG_INCLUDE_DIRS``. The simulation models of the
  macros and the clock gate (``rtl/common/asap7/asap7_models.f``) are not
  read: the flow takes those cells from their Liberty files. slang reads all
  files as one compilation unit (``--single-unit``), as ``make lint`` and
  ``make elab`` do.
* ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, empty
  ``ADDER_MAP_FILE``; ``ABC_CLOCK_PERIOD_IN_PS = 2000`` (the SDC sets its
  periods through Tcl variables, which the flow's own scan of the SDC does not
  follow).
* ``SYNTH_MEMORY_MAX_BITS = 4608``: the flow refuses an inferred memory over
  4,096 bits by default. The RAM wrappers tile every RAM above 4,096 bits into
  macros; the one larger inferred array is PRE's chunk FIFO, an
  ``lsn_sync_fifo`` (flop storage by design) of 16 x 263 = 4,208 bits in both
  configurations. The first ``make synth-dm`` stopped on it.
* ``ADDITIONAL_LEFS`` / ``ADDITIONAL_LIBS``: the seven macros the RAM
  wrappers can choose (``fakeram7_2048x39``, ``_256x34``, ``_256x32``,
  ``_128x64``, ``fakeregfile_128x64``, ``_64x64``, ``_32x46``). The platform
  has one Liberty view of each, read at both corners.
* ``CORNER = WC``, ``CORNERS = WC BC``, ``WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
  $(ADDITIONAL_LIBS)``, ``BC_LIB_FILES`` likewise; ``MACRO_PLACE_HALO = 2 2``
  (for the floorplan, not run by ``make synth``).
* SDC: ``syn/lsn_npu.sdc`` (integration page, Timing constraints), which
  reads the crossing bounds of ``syn/lsn_cdc.sdc``. The flow reads a copy of
  ``SDC_FILE`` in its results folder, so the Makefile passes
  ``LSN_CDC_SDC`` (the absolute path of ``syn/lsn_cdc.sdc``) to every flow
  call of ``make synth``, ``synth-dm`` and ``synth-unit``; ``syn/lsn_unit.sdc``
  reads it the same way. OpenSTA has no ``remove_from_collection`` and its
  port ``direction`` property is ``input`` / ``output``; the port
  selections use ``get_ports -filter "direction == ..."``. The flow read the file
  with no SDC warning (``1_synth.log``; its only warnings are 28 of the
  platform's fast-corner Liberty files, STA-1111, whose ``HAxp5``, ``XOR2``
  and ``XNOR2`` arcs differ from the slow corner's, and STA-1140 for the
  macro libraries read once per corner).

Timing before placement
-----------------------

``syn/sta_synth.tcl`` times data pins only: before placement each reset net is
one unbuffered net with thousands of loads, so recovery and removal checks and
the arcs from the asynchronous reset pins are switched off
(``sta::set_recovery_removal_checks_enabled 0``,
``sta::set_preset_clr_arcs_enabled 0``). Clocks are ideal and wires carry no
load. Setup only, at WC; hold means nothing before the clock tree.

Two views are written:

* ``synth_sta.rpt``: every data-pin path; worst slack per clock, total
  negative slack, the 10 worst endpoints of each clock and their paths;
  ``synth_sta_violators.rpt`` lists every failing endpoint.
* ``synth_sta_norst.rpt``: the same without the paths that run through the
  reset synchronizer outputs (``rst_core_sync_n``, ``rst_bus_sync_n``), whose
  unbuffered delay says nothing about the logic behind them. The false path is
  set in the script for this report only; it is not a constraint.
  ``synth_sta_norst_violators.rpt`` lists the failing endpoints.

Where both clocks exist (``lsn_npu``, ``lsn_part_bus``) ``synth_sta.rpt``
also has one line per crossing direction (``crossing clk_core -> clk_bus: N
endpoints, N bounded, worst slack ...``: the endpoints of the paths from one
clock to the other, those whose check is the maximum delay of
``syn/lsn_cdc.sdc``) and the 5 worst crossing paths of each direction in
full; ``synth_sta_cdc.rpt`` lists every crossing endpoint. A direction
without a bounded endpoint, or a crossing endpoint without the bound, fails
the script (a clock group or false path left in place hides the crossings).

Registered partition boundaries
-------------------------------

``make elab`` checks the partitions page's rule (partitions page, Rule) in
both configurations, after its elaboration checks: every output port bit of
a partition wrapper is driven by a flip-flop, with only wires between the
flop and the port. The script ``syn/bnd_check.tcl`` does it with Yosys
commands, per configuration:

* ``read_slang`` reads ``rtl/lsn_<cfg>.f`` as the elaboration check does
  (``--single-unit``, the list's defines, no ``LSN_ASAP7``) with
  the wrappers of ``syn/bnd_check.tcl``'s list (``lsn_part_host`` and the
  host side's ``lsn_part_bus``, ``lsn_part_seq``, ``lsn_part_rdma``,
  ``lsn_part_wdma``; ``lsn_part_input`` and the input side's
  ``lsn_part_unpack``, ``lsn_part_pmem``, ``lsn_part_idp``,
  ``lsn_part_rowfsm``, ``lsn_part_alloc``; ``lsn_part_slice``, ``lsn_part_sctl``,
  ``lsn_part_macgrp``; the PRE side's ``lsn_part_preside``,
  ``lsn_part_kload``, ``lsn_part_pcol``, ``lsn_part_pred``,
  ``lsn_part_pact`` and ``lsn_part_penc``) as top modules, then ``proc``, ``flatten`` and
  ``memory_collect``. ``lsn_part_slice`` has its default ``SLICE_IDX`` = 0.
* Logic more than three cells back from every output is deleted, to save
  time. A bit whose driver would fold to a wire only through deeper logic is
  reported, never passed.
* Arrays other than the RAM wrappers' behavioural arrays
  (``lsn_ram_1p_array``, ``lsn_ram_1r1w_array``, whose read data is a
  register) are flops in the product; ``memory_map`` makes them flops, so an
  element read at a constant index is a wire from its flop and any other
  read is a multiplexer.
* ``opt_expr``, ``opt_dff -nodffe -nosdff`` and ``opt_clean -purge`` fold
  constants; a flop that can only hold its reset value becomes a constant. No
  other flop is removed or merged.
* ``splitnets -ports`` gives every bit its own wire and ``insbuf`` gives
  every plain connection a buffer cell, so the selections are exact to the
  bit.
* A bit passes if it is reached from the Q output of a ``$dff``, ``$dffe``,
  ``$adff``, ``$adffe``, ``$aldff``, ``$aldffe``, ``$sdff``, ``$sdffe``,
  ``$sdffce``, ``$dffsr`` or ``$dffsre`` through wires and those buffers only
  (``select`` with ``%co*`` limited to those ports). Every other output bit
  fails: driven by any other cell, tied to a constant, fed through from an
  input, or undriven. ``select -assert-none`` on the failing bits ends Yosys
  with an error.

Exemptions, listed in the script with their reasons; an exemption that
matches no port fails the run:

==============  ========================================  ====================
wrapper         output ports                              reason
==============  ========================================  ====================
lsn_part_host   ``m_axi_*``                               AXI4 manager port of
                                                          lsn_npu
lsn_part_host   ``s_apb_*``                               APB4 target port of
                                                          lsn_npu
lsn_part_host   ``irq``                                   interrupt port of
                                                          lsn_npu
lsn_part_host   ``fault_ce``, ``fault_ue``                fault ports of
                                                          lsn_npu
lsn_part_host   ``qaccept_n``, ``qdeny``, ``qactive``     Q-channel ports of
                                                          lsn_npu
lsn_part_bus    the same ports as lsn_part_host above     the same: the bus
                                                          partition drives
                                                          them
lsn_part_pcol   ``mbist_rdata``                           column-buffer RAM
                                                          read data, registered
                                                          in lsn_part_pact
                                                          (MBIST latency)
lsn_part_kload  ``mbist_rdata``                           bias-file RAM read
                                                          data, registered in
                                                          lsn_part_pact (MBIST
                                                          latency)
lsn_part_idp    ``trk_mbist_rdata``                       tracker RAM read
                                                          data, registered in
                                                          lsn_part_pmem (MBIST
                                                          latency)
==============  ========================================  ====================

The host-side ports leave the block, not to another partition; the
integration page gives their timing. The two PRE-side ports are the raw
read data of their RAMs, which ``lsn_part_pact`` ORs and registers in the
stage of the former PRE partition's flop (partitions page, PRE side).
``mbist_rdata`` is also a port of lsn_npu, but lsn_part_wdma registers it
(partitions page, Events, injection, performance
and MBIST), so it is checked.

Output: per wrapper ``bnd_check <cfg> <wrapper>: N output bits checked, M
exempt: PASS``, or one line per run of failing bits of a port with its
driver (cell named after the wire it drives and its type, with its source
line; ``tied to a constant``; ``input ... fed through``; ``undriven``), then
``... FAIL`` and a failing ``make elab``. A wrapper that is missing or does
not elaborate fails too. Log: ``build/elab/<cfg>-bnd.log``; the selection
lists written on the way are in ``build/elab/bnd-<cfg>/``. One
configuration alone::

  LSN_CFG=dm LSN_BND_DIR=build/elab/bnd-dm yosys -q -c syn/bnd_check.tcl

``LSN_BND_TOPS`` replaces the list of modules to check.

In ``make elab`` no wrapper is read twice: ``syn/elab.tcl``, the
elaboration check of one top, saves the design that ``read_slang`` gave it
and, when the top is a wrapper of the list, loads it again after its own
checks and runs the steps above on it (``syn/bnd_check.tcl`` without its
read), with the same lines and the same failure; the pair ``<cfg>:bnd``
checks the wrappers of the list that are not tops of ``lint/tops.txt``
(``LSN_BND_SKIP``; none while that file names them all). ``read_slang``
elaborates each ``--top`` apart, so a wrapper read alone is the module that
the read of the whole list gives it. ``read_slang`` was 135 of the 174 CPU
seconds of the driver-monitor boundary check on its own (``yosys -t`` log;
this machine, loaded; the tree of commit b46ee24); ``make elab CONFIGS=dm
JOBS=2`` took 479.7 CPU seconds on that tree and 340.5 on ebcaa85's,
with the same 21 boundary lines. Front-camera was not run with it.

Runs: ``make elab`` on commit 08011e6 with the partition wrappers as
uncommitted changes of the working tree (02:41 UTC) passed, every wrapper
PASS in both configurations. Driver-monitor: lsn_part_host 1,323 output bits
checked (256 exempt), lsn_part_input 367, lsn_part_slice 1,192,
lsn_part_pre 752; front-camera: 2,489 (328 exempt), 628, 1,194 and 2,502.
The check took 33 s (driver-monitor) and 56 s (front-camera) of the
target's 307 s, on a machine shared with other jobs (load average about 20
on 8 cores); the elaboration checks of ``lsn_npu`` took 38 s and 172 s of
it. On commit af938c0, before the wrappers, the check with
``LSN_BND_TOPS`` set to ``lsn_host_side lsn_datapath`` (driver-monitor)
reported 505 of 1,057 output bits of lsn_host_side and 368 of 632 of
lsn_datapath, and failed. ``make elab`` checks lsn_part_slice with
``SLICE_IDX`` = 0 only; one run outside the target with ``SLICE_IDX`` = 1
(driver-monitor) and 7 (front-camera) passed.

Runs and figures: driver-monitor
--------------------------------

Run: ``make synth-dm`` (``SYNTH_HIERARCHICAL=1``, ``SYNTH_CORES=3``) on a
clean clone of commit a0c070f (the tree with the read DMA in three
partitions, the smaller expander, the MBIST bus copies; the RTL of the full
CI run of commit 0987f48), started at 07:01 UTC on 2026-12-20 beside a CI
run and a netlist smoke test; the target ended at 08:30 (5,353 s, most of
it ABC mapping 382 kept modules one after the other).

* Size (``synth_stat.txt``): 934,075 cells, of them 122,087 flops and 405
  macros; ``synth_check.txt``: 0 problems.
* Timing, ``synth_sta.rpt`` (WC, setup, data pins only): clk_core worst
  slack -155.6 ps, 34 failing endpoints, total -3,976.7 ps; clk_bus
  +1,379.7 ps. Every failing endpoint is in the kernel loader
  (``u_part_preside/u_part_kload.u_kl``: ``kd_stop``, ``kf_beat_s1[*]``,
  ``end_q``): the loader's beat decision to those flops does not fit one
  cycle. The loader has not been synthesized alone since its error path
  was pipelined (commit bbde2e6); its SHORT-end fix (3b38730) adds one
  term to the drop decision. Not fixed in this tree.
* Cells per layout partition (``synth_stat.txt``, summed by instance path:
  every module whose instance path is the partition's or below it;
  hierarchical synthesis uniquifies each instance, so tied index inputs are
  constants here and copies of one partition differ a little):

  =====================================  =======  ======  ======  =========
  partition                              cells    flops   macros  estimate
  =====================================  =======  ======  ======  =========
  lsn_part_bus                           31,552   6,010   0       31,000
  lsn_part_seq                           30,560   3,507   2       28,700
  lsn_part_rdma_req                      17,673   3,119   0       17,300
  lsn_part_rdma_rsp                      26,596   4,100   4       25,900
  lsn_part_rdma_stg                      17,677   2,677   32      18,600
  lsn_part_wdma                          27,883   5,461   2       25,500
  lsn_part_unpack                        24,111   4,212   0       29,000
  lsn_part_pmem                          51,711   7,446   112     35,000
  lsn_part_rowfsm (g_fsm[7]: 25,069)     25,151   2,751   0       20,000
  lsn_part_alloc                         18,641   3,059   0       21,000
  lsn_part_kload                         31,898   2,907   16      27,600
  lsn_part_pcol (each of two)            24,488   1,094   48      25,000
  lsn_part_pred                          42,267   5,184   13      34,000
  lsn_part_penc                          20,835   2,577   0       21,000
  lsn_part_sctl (slice 0)                3,471    568     0       --
  lsn_part_macgrp (19,952 to 20,507)     19,952   2,578   8       (21,031
                                                                  alone)
  =====================================  =======  ======  ======  =========

  Two partitions are above the 40,000-cell limit: lsn_part_pmem (51,711:
  pixmem 21,140, the unpacker's write queue 4,771, the IDP control 2,600,
  the tracker 2,101, the merge 2,093, and about 19,000 in the wrapper
  itself: the eight pixel FIFOs, the copy flops to the row FSMs, the
  read-return registers and the MBIST copies) and lsn_part_pred (42,267:
  rescale 14,866, pool 7,788, lane select 5,539, chunk FIFO 4,916,
  reduction tree 4,506). The expander is 18,937 cells (27,159 before the
  redesign; about 12,600 by the count of the kernel memory page), the
  loader with it 25,385. Every other partition is within the limit; the
  sizes of lsn_part_bus, lsn_part_seq and lsn_part_kload are
  close to the 32,000 aim of the estimates' margin.

Run: ``make synth-dm`` (``SYNTH_HIERARCHICAL=1``, ``SYNTH_CORES=3``), in the
background, on a clean clone of commit e1fe03a (the tree with the partition
wrappers, the registered sequencer outputs and the tracker's registered RAM
ports), started at 03:54 UTC on 2026-12-19 while other jobs loaded the
machine. Yosys took 2,639 s (1,806 s of it in ABC) with a peak of 1.8 GB.

* Size (``synth_stat.txt``): 644,944 cells, of them 94,279 flops and 246
  macros (208 ``fakeram7_256x32``, 36 ``fakeregfile_128x64``, 2
  ``fakeregfile_64x64``); ``synth_check.txt``: 0 problems. The largest
  additions against the earlier run are the group-stream receiver of the
  input side (11,314 cells, its per-group FIFOs) and the boundary flops.
* Timing, ``synth_sta.rpt`` (WC, setup, data pins only, reset net
  included): clk_core worst slack +11.8 ps, 0 failing endpoints; clk_bus
  +1,376.4 ps, 0 failing endpoints. ``synth_sta_norst.rpt`` gives the same
  figures. Both clocks meet their periods before placement.
* The worst clk_core paths start at a row FSM's column register
  (``u_part_input.u_idp/g_fsm[4].u_rowfsm/w_l[1]``), run through that FSM's
  find-next-two stage and its fetch-window update (about 40 gates) and end
  at the fetch window's line array (``u_fetch/arr_q[*]``): +11.8 ps, +41.3
  ps and, on the next endpoints, about +96 ps. This is the path with no
  margin for placement wires; it is listed in the known issues.
* The paths of the earlier run are gone: the tracker's RAM address now
  leaves a register, and seq's control outputs are registered decodes sent
  through the host partition's copy flops; the slice clock-gate enable no
  longer reads the reset net.

Earlier run (before the partition wrappers)
-------------------------------------------

Run: ``make synth-dm`` (``SYNTH_HIERARCHICAL=1``, ``NUM_CORES=4``), in the
background, log in ``build/synth/dm/synth.log``. The flow read the working
tree as it was at 22:59 UTC on 2026-12-18 (commit 1afd897 with uncommitted
changes in ``rtl/top``); RTL changed after that (commits 01679ab to 921c9e0),
so the figures are of that tree, not of a later one. Yosys took 32 min 50 s
(1,303 s of it in ABC, mapping 161 kept modules one after the other) with a
peak of 1.7 GB.

The timing step was then re-run alone on the same netlist, with the second
view added to the script, by the target's second command::

  cd build/synth/dm && make --no-print-directory -f /opt/orfs/flow/Makefile \
    DESIGN_CONFIG=/work/main/syn/config.mk NUM_CORES=4 SYNTH_HIERARCHICAL=1 \
    LSN_CFG=dm run RUN_SCRIPT=/work/main/syn/sta_synth.tcl \
    RUN_LOG_NAME_STEM=1_3_synth_sta

``make synth-dm`` itself would have synthesized again, as the RTL had
changed since the synthesis. Both views below come from this re-run; the
first view's figures equal those of the first timing run.

The instance paths in this run's figures are those of the tree it read,
which had no partition wrappers. In the present tree ``u_host`` is
in ``u_part_host``: ``u_part_bus.u_bus.u_axi_cdc``,
``u_part_bus.u_bus.u_regs``, ``u_part_bus.u_safety.u_safety``,
``u_part_seq.u_seq``, ``u_part_rdma.u_rdma`` and ``u_part_wdma.u_wdma``,
and the units of ``u_dp`` are in ``u_part_input`` (``u_unpack``,
``u_pixmem``, ``u_trk``, ``u_idp``, ``u_alloc``),
``g_slice[s].u_part_slice.u_slice`` and ``u_part_pre`` (``u_pre``,
``u_kl``). The figures are kept as measured; the partitioned tree has not
been synthesized.

Cells (``synth_stat.txt``, standard cells and macros, summed by instance
path; the top level's own 1,185 cells hold the flattened glue of ``u_host``
and ``u_dp``):

=============================  =========  ======  ======
instance                       cells      flops   macros
=============================  =========  ======  ======
lsn_npu (total)                598,621    83,628  246
u_host                         128,056            6
u_host.u_axi_cdc               18,063     3,360   0
u_host.u_rdma                  51,804     8,371   4
u_host.u_regs                  2,161      432     0
u_host.u_safety                8,175      1,513   0
u_host.u_seq                   27,715     4,523   0
u_host.u_wdma                  20,138     3,056   2
u_dp                           469,380            240
u_dp.g_slice[0].u_slice        98,015     11,375  64
u_dp.g_slice[1].u_slice        98,036     11,375  64
u_dp.u_alloc                   18,722     3,058   0
u_dp.u_idp                     108,379    17,144  0
u_dp.u_kl                      3,339      355     0
u_dp.u_pixmem                  21,224     946     80
u_dp.u_pre                     103,764    15,148  0
u_dp.u_trk                     1,995      117     32
u_dp.u_unpack                  15,906     2,664   0
=============================  =========  ======  ======

Inside a slice, the 16 ``lsn_mac`` blocks hold 85,213 cells (about 5,330
each, 625 flops each); the controller 1,801. In ``u_idp`` each of the 8 row
FSMs with its fetch and find-next-two stages is about 12,700 cells. In
``u_pre`` the column buffers are 26,708 cells, the chunk FIFO 23,039, the
rescale stage 15,393 and the bias file 11,909.

Macros: 208 ``fakeram7_256x32`` (kernel banks: 4 per bank, 128; pixel memory:
20 per bank, 80), 36 ``fakeregfile_128x64`` (input tracker 32, read reorder
buffer 4) and 2 ``fakeregfile_64x64`` (write burst buffer).
``synth_check.txt``: 0 problems.

Timing, ``synth_sta.rpt`` (WC, setup, data pins only):

* clk_core: worst slack -33,763.0 ps; total negative slack -71,041.7 ps;
  34 failing endpoints.
* clk_bus: worst slack +1,376.4 ps (met).

The failing paths are of two kinds:

1. Two endpoints, -33,763.0 ps: ``u_rst_core`` (reset synchronizer, second
   flop) -> scan-mode mux (NOR2, AO21) -> net ``rst_core_sync_n``, 5,924 loads
   and unbuffered (slew 61.8 ns) -> ``lsn_slice`` clock-gate enable logic
   (``gate_en = ... | ~rst_n``; AND4, INV, OR5) -> ``u_slice/u_cg.u_icg/ENA``
   of both slices. The reset enters the clock-gate enable as data, so this
   path is timed on a data pin; its delay is that of the unbuffered reset net.
2. 32 endpoints, -109.9 ps: ``u_host.u_seq/st_q[3]`` (sequencer state) ->
   five gates in ``u_seq`` -> a buffer driving 172 loads (slew 767 ps) into
   ``u_trk`` -> five gates of the read-address selection -> one AO21 driving
   bit 4 of the read address of all 32 ``fakeregfile_128x64`` tiles (fanout
   32, 160 fF, slew 2.26 ns) -> ``raddr_in[4]`` of each tile. 1,048 ps of the
   2,060 ps arrive on the last, unbuffered net.

The ten worst endpoints are the two of kind 1 and eight of kind 2
(``g_r[0]``, ``g_r[10]`` to ``g_r[16]`` of the tracker tiles).

Timing, ``synth_sta_norst.rpt`` (same netlist and checks, without the paths
through ``rst_core_sync_n`` and ``rst_bus_sync_n``):

* clk_core: worst slack -109.9 ps; total negative slack -3,515.6 ps;
  32 failing endpoints, all of kind 2.
* clk_bus: worst slack +1,376.4 ps (met); the worst bus paths run from the
  AW FIFO's read pointer (``u_host.u_axi_cdc/u_aw_fifo.rd_bin_q[0]``) to the
  ``m_axi_aw*`` outputs.

Near-critical paths (not a make-target figure): one further OpenROAD run on
the same netlist and the same settings as ``synth_sta_norst.rpt``, outside the
make target, listed the 3,000 worst clk_core endpoints with their startpoints
(``report_checks -group_path_count 3000 -endpoint_path_count 1``, formats
``short`` and ``end``). Grouped by start and end unit, the families within
200 ps of failing are:

========  =========  =================================================
slack ps  endpoints  from -> to
========  =========  =================================================
-109.9    32         ``u_seq/st_q[3]`` -> ``u_trk`` tile read address
+48.3     736        port ``mbist_en`` -> ``u_trk`` tiles
+58.2     50         ``u_rdma/u_rob`` order read pointer -> ``u_rdma/cnt_q``
+113.3    8          port ``mbist_en`` -> ``u_pixmem`` tile row register
+116.8    2,004      ``u_seq/st_q[3]`` -> ``u_idp`` row-FSM line FIFOs
+128.4    170        ``u_seq/st_q[3]`` -> ``u_rdma`` reorder-buffer state
========  =========  =================================================

The sequencer's state register reaches several thousand endpoints in the
datapath: ``flush``, ``layer_start`` and ``pass_start`` are decodes of
``st_q`` in ``lsn_seq`` (``flush = (st_q == S_FLUSH)``), broadcast without a
register to every unit. After buffering in the layout those paths grow by the
buffer tree's depth, and a partition boundary (architecture section 12) cuts
them unregistered.

Front-camera
------------

Estimate from the driver-monitor run: the slices scale with C (8 instead of
2, about 98,000 cells each), PRE's column buffers and reduction with C, the
AXI paths with the data width; the input side keeps its 8 row FSMs. That is
about 1.3 to 1.6 million cells and, at the driver-monitor's rate (ABC maps the
kept modules one after another), 80 to 110 minutes of synthesis.

Run: ``make synth-fc`` (``SYNTH_HIERARCHICAL=1``, ``SYNTH_CORES=2``), in the
background, on a clean clone of commit af938c0, started at 01:48 UTC on
2026-12-19. That tree is the one before the partition wrappers, the
registered sequencer outputs and the tracker's registered RAM ports: the
figures are of that tree, not of the present one. Yosys took 12,363 s
(3 h 26 min) with a peak of 9.6 GB; the timing step then ran as in the
target.

* Size (``synth_stat.txt``): 1,520,364 cells.
* Timing (WC, setup, data pins only): clk_core worst slack -607.4 ps,
  8,407 failing endpoints, total negative slack -1,881.9 ns; clk_bus
  +1,366.4 ps (met). ``synth_sta_norst.rpt`` gives the same core figures.
* The failing endpoints are 7,639 in the IDP manager (the row FSMs' fetch
  window), 735 in the read DMA, 32 in the tracker and one in a slice. The
  worst path starts at the sequencer's state register
  (``u_host.u_seq/st_q[2]``), whose unregistered decode reaches the IDP
  through a net with a 1.3 ns slew (the eight slices' and the input side's
  loads), and ends, through the row FSM, at the fetch window's line array.
  The present tree registers those decodes and sends them through the host
  partition's copy flops (driver-monitor: the same endpoints now meet with
  +11.8 ps).

Second run: ``make synth`` (``SYNTH_HIERARCHICAL=1``, ``SYNTH_CORES=4``) on
a clean clone of commit b2e873d, the partitioned tree with the registered
sequencer outputs but before the IDP row FSM's stage F, started at 07:00 UTC
on 2026-12-19 with other jobs on the machine. Yosys took 3 h 15 min with a
peak of 9.6 GB, the whole target 3 h 24 min.

* Size: 1,573,654 cells; 361 macros (320 fakeram7_2048x39, 38
  fakeregfile_128x64, 3 fakeregfile_64x64). Yosys' check found no problem.
* Timing (WC, setup, data pins only, the reset net included): clk_core
  worst slack +1.2 ps, no failing endpoint; clk_bus +1,373.5 ps.
  ``synth_sta_norst.rpt`` gives the same figures.
* The worst core paths are the IDP row FSM's, as on driver-monitor: from a
  row FSM's ``w_l`` through the search and the switch and restart decision
  into the fetch window's line array (+1.2 ps and +27.2 ps); then the read
  DMA's per-client slot counts ``cnt_q`` (+21.2 ps to +41.7 ps). The present
  tree's stage F removes the first group (IDP page, Pipeline); front-camera
  has not been synthesized with it.

MAC block alone (make synth-unit)
---------------------------------

``make synth-unit UNIT=lsn_mac`` (driver-monitor, ``SYNTH_CORES=2``, timed
with ``syn/lsn_unit.sdc``: 600 ps of input delay on every input, 600 ps of
output delay), each run on a clean copy of its commit, one after the other,
on 2026-12-19 with other jobs loading the machine:

============================================  ======  =====  =====================
lsn_mac of commit                             cells   flops  WC setup, worst slack
============================================  ======  =====  =====================
7da8033 (INT16 only, one accumulator set)     5,326   625    +461.4 ps
d0f1873 (INT8, two sets, operand isolation)   9,769   1,207  +249.9 ps
============================================  ======  =====  =====================

Both: ``synth_check.txt`` 0 problems, no failing endpoint, the same figure
in ``synth_sta_norst.rpt``. The worst paths of both runs start at the
``in_weight`` input and end at the M1 partial-product registers
(``pp_hi_s1``, ``pp_lo_s1``). In the second run the 16-bit zero detect of
operand isolation and the buffered select of the 32 operand multiplexers
take 364 ps of that path before the multiplier (the input delay is
reached at 600 ps, the operand multiplexers settle at 964 ps), which is why
the slack falls by 211.5 ps; it stays below the +300 ps that architecture
section 12 asks of a partition before placement. The second accumulator set
(448 flops with their enables, four more 7:1 read multiplexers of 32 bits,
one more 32-bit adder) and the hand-off and product registers of set 1 make
most of the 4,443 added cells. From these counts a MAC group of four such
blocks would be about 4 x 9,769 plus the group's other cells (1,495 in the
MAC-group synthesis of 22,799 cells, before the kernel banks' second ECC
encoder and decoder per bank), about 40,600 cells, above the 40,000-cell
partition limit; the MAC group is therefore two blocks (partitions page,
Slice: controller and MAC groups), about 21,000 cells by the same count.

Isolation on the codeword flag and decode in the SRAM stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The same target, and ``make synth-unit UNIT=lsn_part_macgrp`` for the
two-block MAC group (the partition wrapper with its two kernel banks and
MAC blocks, timed with the same ``syn/lsn_unit.sdc``; its layout constraints
``syn/lsn_part.sdc`` are not used by this target), on clean clones,
one run after the other, on 2026-12-19 between 23:03 and 23:26 UTC with
other simulations on the machine. Commit 2f2af17 is the tree
before the change, b1e01d4 isolates on the bank's codeword-zero flag (MAC
array page, Operand isolation and ECC), 3cf02f0 also decodes the kernel
bank's codeword in the SRAM stage (common cells page, lsn_ram_1p_ecc):

=========================  ==========================  ==========================
commit                     lsn_mac: cells / flops,     lsn_part_macgrp: cells /
                           WC slack                    flops / macros, WC slack
=========================  ==========================  ==========================
2f2af17                    9,769 / 1,207, +249.9 ps    22,163 / 2,747 / 8, +237.8 ps
b1e01d4                    9,169 / 1,207, +380.7 ps    20,868 / 2,751 / 8, +194.3 ps
3cf02f0                    9,169 / 1,207, +380.7 ps    21,031 / 2,735 / 8, +666.0 ps
=========================  ==========================  ==========================

All runs: ``synth_check.txt`` 0 problems, no failing endpoint, the same
figure in ``synth_sta_norst.rpt``. Wall times 148 s and 264 s (2f2af17),
111 s and 215 s (b1e01d4), 78 s and 167 s (3cf02f0). lsn_mac of
2f2af17 is the file of d0f1873 (same figures as the run above); lsn_mac.v is
the same file at b1e01d4 and 3cf02f0 (same figures).

* lsn_mac alone: with the flag the worst path starts at the ``in_wnz``
  input (600 ps) and reaches the operand multiplexers at 731 ps, against
  964 ps through the 16-bit zero detect before: +380.7 ps, above the
  +300 ps aim. The multiplier is the rest of the path.
* The group at 2f2af17: the worst path starts at a kernel bank's codeword
  register (``g_blk[0].u_kbank/g_half[1].u_ram.code_s2``, 107 ps), runs
  through the ECC decode and the zero detect (650 ps at the OR), the
  operand select (874 ps) and the multiplier into ``pp_hi_s1`` (1,743 ps).
* The group at b1e01d4: the select no longer waits for the zero detect,
  but the decoded weight reaches the operand multiplexers at 518 ps and the
  multiplier takes 1,082 ps from there (870 ps at 2f2af17: the flow
  synthesizes with ``-noabc``, so the multiplier's structure, and with it
  its depth, changes with the logic around it; the two blocks of one group
  differ by 730 cells). +194.3 ps: the ECC decode and the multiplier stage
  in one cycle do not fit the aim, whatever the select.
* The group at 3cf02f0: the weight and the flag leave flops of the bank, so
  M1 holds the operand multiplexer and the multiplier only: +666.0 ps, the
  worst path from a bank half's read-valid flop (the half select of
  ``rd_data``) to ``pp_hi_s1``. The SRAM stage now holds the macro's
  access, the tile multiplexer and the decode.
* The SRAM stage at 3cf02f0, from one OpenROAD run on each unit's
  ``1_synth.odb`` outside the make target (the same loading and settings as
  ``syn/sta_synth.tcl``, ``report_checks`` of the 5,000 worst endpoints at
  WC): in the MAC group the kernel banks' result registers have +1,328.7 ps
  (corrected word, arrival 651.9 ps: the macro's 218 ps access, the tile
  multiplexer and the decode) and +1,487.0 ps (codeword-zero flag); in the
  pixel memory alone (``make synth-unit UNIT=lsn_pixmem`` on 3cf02f0,
  21,054 cells, 918 flops, 80 macros, 152 s) the 128-bit decode of a bank
  into its result registers has +1,167.6 ps (``ce_s2``, arrival 813 ps).
  The pixel memory's worst path alone is +141.3 ps, from the ``mbist_id``
  input (600 ps of input delay) to a macro tile's row register; the pixel
  memory was not synthesized alone before the change, so no figure of it
  compares.
* lsn_kbank alone at 3cf02f0: 1,116 cells, 82 flops, 4 macros, +553.5 ps
  (1,064 cells and 88 flops at 2f2af17, same slack, the path from the
  ``mbist_id`` input to ``inj_done``).

Kernel path area
----------------

The area of the next release's kernel path (compressed weights, next-pass
prefetch), from synthesis. ``make synth-unit UNIT=<module>``
(driver-monitor, ``SYNTH_CORES=2``, ``nice -n 5``, timed with
``syn/lsn_unit.sdc``) for four units, each on a clean clone of its commit,
one run after the other, on 2026-12-19 from 22:43 UTC with other
other simulations on the machine (load average 7 to 34 on 8 cores):
commit fc0f9ed, the tree before the next release's INT8, compressed-weight
and prefetch logic, and commit 2f2af17, the tree with all three. The
difference between the two trees therefore includes INT8 wherever a unit
carries it (the loader builds the INT8 bank words, the bias file holds
2M entries per bank for INT8's two maps per MAC block), and every other
change of these files between the commits; it is not the cost of the two
features alone. Each unit is synthesized with its default parameters
(``LSN_*`` configuration macros of driver-monitor), hierarchy kept; cells
include the macros, flops are every ``DFF*`` cell. WC slack: worst setup
slack at the slow corner before placement (``synth_sta.rpt``, data pins,
30% of the period as delay on every input and output). Every run:
``synth_check.txt`` 0 problems; the same slack in ``synth_sta_norst.rpt``.

=================================  =================================  =================================
unit                               fc0f9ed: cells / flops / macros,   2f2af17: cells / flops / macros,
                                   WC slack                           WC slack
=================================  =================================  =================================
lsn_kmem_loader (whole)            3,316 / 355 / 0, +759.3 ps         33,341 / 2,062 / 0, -387.4 ps
  of it lsn_kmem_wexp (expander)   0 (not in the tree)                27,159 / 1,412 / 0
  of it the loader's own logic     1,602 / 323                        4,422 / 618
  of it lsn_crc32                  1,714 / 32                         1,760 / 32
lsn_kbank (driver-monitor bank)    726 / 47 / 4, +586.5 ps            1,064 / 88 / 4, +553.5 ps
lsn_pre_biasrf (defaults)          6,943 / 599 / 16, +722.6 ps        6,834 / 606 / 16, +722.6 ps
lsn_rdma (whole)                   59,043 / 8,888 / 36, +64.3 ps      58,837 / 8,957 / 36, +95.4 ps
  of it the kernel client          1,320 / 269                        1,320 / 269
  (``g_stream[1]``)
  of it lsn_rdma's own logic       3,564 / 204                        3,737 / 273
  (kernel output register, merge)
=================================  =================================  =================================

Wall time of the runs (synthesis and timing): loader 74 s and 182 s, bank
51 s and 37 s, bias file 104 s and 69 s, read DMA 356 s and 274 s (before
and after). No run came near the 25-minute cap of the script.

* Loader: the expander is 27,159 cells and 1,412 flops (compressed
  weights, with its INT8 byte handling); the loader's own logic grew by
  2,820 cells and 295 flops (INT8 bank words, the format checks, the done
  levels of the running and the next kernel pass). The loader misses the
  period alone: -387.4 ps at WC, 340 failing endpoints. The worst paths
  start at the expander's word register (``u_wexp/x_w_q[1][0]``), run
  through its count of the map's set bits and an adder (33 gates, 1.61 ns
  inside the expander), then 15 more gates of the loader's offset add, and
  end at the loader's kernel offset register (``kf_off_q[22..31]``,
  2.37 ns of arrival). This is a path of the
  present tree that fails before placement; it is listed for the known
  issues. At fc0f9ed the worst path was a port path (``kd_valid`` to
  ``stall_kernel``).
* Kernel bank: two half RAMs with their own SEC-DED encoder and decoder
  and the half selects cost 338 cells and 41 flops per bank (next-pass
  prefetch); the macros stay four ``fakeram7_256x32`` per bank. In a
  driver-monitor slice of 16 banks that is about 5,400 cells.
* Bias file: with its default parameters (M = 128 entries at fc0f9ed,
  M = 256 per bias bank at 2f2af17: the front-camera sizes) the two-bank
  file has the same 16 RAMs and about the same cells (the second bank is the
  upper half of every RAM's words). The driver-monitor instance of PRE
  (``u_biasrf``: M = 32, QW = 1 at fc0f9ed; M = 64 per bias bank, GW = 2 at
  2f2af17; DEPTH 128, LEAD 4) was run the same way with these parameters
  (``VERILOG_TOP_PARAMS`` in the environment of ``make synth-unit``, which
  the flow passes to slang as ``-G``; 71 s and 114 s):

  =========================  ============================  ============================
  lsn_pre_biasrf             fc0f9ed                       2f2af17
  =========================  ============================  ============================
  driver-monitor instance    6,770 / 589 / 16, +681.9 ps   7,038 / 596 / 16, +722.6 ps
  =========================  ============================  ============================

  The 16 RAMs are ``fakeregfile_128x64`` in all four runs: the second bias
  bank (prefetch) and INT8's doubled entry count take words that the RAMs
  already had, and cost 268 cells and 7 flops on driver-monitor.
* Read DMA: the kernel client's stream is the same 1,320 cells; the kernel
  output register with the region generation, ``kd_stop`` and the
  per-pass kernel request add 173 cells and 69 flops to lsn_rdma's own
  logic. The other submodules' files are unchanged between the commits;
  their counts differ by up to 3% (the kept hierarchy differs: the staging
  buffer's RAM wrapper is a module of its own at 2f2af17, flattened into
  the stage at fc0f9ed), so the whole unit shows 206 cells fewer. The
  worst path of both runs is the MBIST select (``mbist_id`` input) into the
  staging buffer's macro.

Pixel-memory partition and its IDP-control cut (make synth-unit)
----------------------------------------------------------------

``make synth-unit UNIT=<wrapper> SYNTH_HIERARCHICAL=1`` (driver-monitor,
``SYNTH_CORES=4``, timed with ``syn/lsn_unit.sdc``), one run at a time under
the machine's synthesis lock, on 2026-12-20 with other jobs loading the
machine (load average about 20 on 8 cores): ``lsn_part_pmem`` of commit
ca6d732 (before the cut), then ``lsn_part_idp`` and ``lsn_part_pmem`` of
commit 8113096 (the cut, partitions page, Input side, IDP-control
partition). Cells, flops and macros are ``synth_stat.txt``'s totals of the
wrapper with every module below it; slack is ``synth_sta.rpt`` (WC, setup,
data pins only); ``synth_check.txt`` found 0 problems in each run.

=======================  ========  ======  ======  ======  ====================
wrapper                  commit    cells   flops   macros  WC setup, worst
                                                           slack
=======================  ========  ======  ======  ======  ====================
lsn_part_pmem (before)   ca6d732   51,316  7,446   112     +626.7 ps
lsn_part_pmem            8113096   31,500  3,732   80      +622.6 ps
lsn_part_idp             8113096   19,931  3,715   32      +757.4 ps
=======================  ========  ======  ======  ======  ====================

Both partitions of the cut are within the requirements' 40,000-cell limit
and the 32,000-cell aim of the estimates' margin (estimates 30,700 and
20,600), and each has more than the +300 ps of core slack that
architecture section 12 asks before placement; no failing endpoint. The two
sum to 51,431 cells, 115 more than the partition before the cut.

* ``lsn_part_pmem``: pixmem 12,740 of its own, the four banks' tiles
  (1,086 each), SEC-DED decoders (600 each) and encoders (388 each), the
  write queue's FIFO 4,771, and 5,693 cells of the wrapper itself (the
  read-return registers, the queue's writer position, the four MBIST bus
  copies, the filter and the output register, flattened into it). Worst
  path: the ``f_pm_rd_req[4]`` input through the request decode and a
  bank's arbiter to the write queue's ``wr_row[3]`` flop, +622.6 ps.
* ``lsn_part_idp``: the IDP control 2,532, the merge 2,152, the tracker's
  RAM wrapper 1,059 and tile 1,077, and 13,111 cells of the wrapper itself
  (the eight pixel FIFOs, the tracker's own logic, its MBIST bus copy and
  filter, the pop flops and the output register, flattened into it). Worst
  path: a pixel FIFO's read pointer (``g_px_fifo[1].u_px_fifo.rd_ptr_q[0]``)
  through the merge's pop decision to another FIFO's ``empty_q``, +757.4 ps.
* Before the cut: the wrapper itself 18,600 cells (4,775 flops), pixmem
  12,711 of its own and 8,268 in its banks, the queue's FIFO 4,781, the IDP
  control 2,604, the merge 2,211, the tracker's RAM 2,141 (partitions page,
  Input side, IDP-control partition).

Each ``make synth-unit ... BUILD=/work/...`` run of this section ended with
exit status 2 after its timing step: ``syn/config.mk`` wrote the flow's
results under ``build/synth-unit`` of the repository (``WORK_HOME``) whatever
``BUILD`` said, and the target's last command printed the report from
``$(BUILD)/synth-unit``. The reports above were read from
``build/synth-unit/<unit>-dm/reports``. The target now passes ``WORK_HOME``
under ``BUILD`` to the flow (section Partitions alone before placement).

PRE reduction and activation partitions alone (make synth-unit)
---------------------------------------------------------------

The cut of PRE's reduction partition (partitions page, PRE side) measured
alone: ``make synth-unit UNIT=lsn_part_pred`` and ``UNIT=lsn_part_pact``
(driver-monitor, ``SYNTH_CORES=1``, ``SYNTH_HIERARCHICAL=1``, under the
machine's synthesis lock at ``nice -n 5``, timed with ``syn/lsn_unit.sdc``:
600 ps of input and output delay), one after the other on a clean clone of
commit 34ae796, on 2026-12-20 from 09:50 UTC with a layout and other
simulations on the machine (load average about 20 on 8 cores). Cells
include the macros; flops are every ``DFF*`` cell; slack is the worst setup
slack at the slow corner before placement (``synth_sta.rpt``, data pins);
``synth_check.txt`` reported 0 problems in both runs.

=============  =======  =====  ======  ===========  =========  ============
partition      cells    flops  macros  WC slack     estimate   limit / aim
=============  =======  =====  ======  ===========  =========  ============
lsn_part_pred  15,206   2,260  0       +622.6 ps    17,500     40,000 /
                                                                32,000
lsn_part_pact  29,549   3,472  13      +650.3 ps    27,500     40,000 /
                                                                32,000
=============  =======  =====  ======  ===========  =========  ============

* lsn_part_pred by kept module: lane select 5,539, reduction tree 4,506
  (both the counts of the a0c070f synthesis), bias add with its register
  4,341, ``lsn_pre_red`` itself (scheduler, fill counts, tag pipeline,
  event registers, status; the smaller modules flattened into it) 738, the
  wrapper's output register 82. Worst path: ``bias_rd`` (input port, the
  bias file's register in lsn_part_kload) through the bias add into the
  unit link's register ``u_red/u_biasadd/out_acc[510]``: 768.9 ps of logic
  after the 600 ps input delay. With the layout's input budget (0.40 of
  the period, 800 ps; partitions page, Layout budgets) the same path would
  have about +422 ps, not timed.
* lsn_part_pact by kept module: rescale (receiving register, rounding,
  shift, saturation, ReLU) 13,323, pool state 5,540 with its four SEC-DED
  cells 1,992 and two macro tiles 10, chunk FIFO 2,860 with its four
  SEC-DED cells 2,041 and two macro tiles 11 (the submodules are counted
  apart from their parents here), the wrapper with the chunk link's sender,
  the MBIST copies, the read-data OR and register, the filter and the
  flattened glue of ``lsn_pre_act`` 3,772. 13 macros: ``fakeregfile_32x46``
  (chunk FIFO 3 + 4, pool state 3 + 3). Worst path: the receiving register
  through the 33-bit rounding add into ``u_act.u_rescale/rnd_s2[195]``
  (+650.3 ps, register to register: the receiving register keeps the
  input delay out of the rounding add).
* Against the reduction partition before the cut (42,267 cells in the make
  synth-dm of commit a0c070f, summed by instance path): 44,755 in the two,
  2,488 more (the receiving register's 526 flops with their enables and the
  skid buffer, MBIST and status logic split in two; the two runs also differ
  in synthesis scope: alone against inside the whole chip). Both are within
  the requirements' 40,000-cell partition limit and the 32,000 aimed at;
  lsn_part_pact is 2,049 cells above its estimate (the rescale, 13,323
  against about 11,600), 2,451 below 32,000.
* Not run: make synth-dm with the cut, front-camera,
  and any layout of the two partitions.

Kernel loader timing (make synth-unit)
--------------------------------------

``make synth-unit UNIT=lsn_part_kload`` (the kernel-loader partition alone,
driver-monitor, ``SYNTH_CORES`` 4, under the machine's synthesis lock at
``nice -n 5``, timed with ``syn/lsn_unit.sdc``: 600 ps of input and output
delay), each run on the tree of its commit, one after the other, on
2026-12-20 between 09:25 and 10:30 UTC with layouts, simulations and other
syntheses on the machine (load average 24 on 8 cores at 09:48). The flow
writes its results under the tree's ``build/synth-unit/`` (``WORK_HOME`` of
``syn/config.mk``) whatever ``BUILD`` names; with ``BUILD`` set elsewhere
the target's last step (the head of ``synth_sta.rpt`` under ``$(BUILD)``)
fails after synthesis and timing have finished, and the figures below are
read from the reports the flow wrote. Cells include the macros; flops are
every ``DFF*`` cell.

=========  ======================================  =========================  =========
commit     tree                                    cells / flops / macros     WC slack
=========  ======================================  =========================  =========
ca6d732    before the change                       35,604 / 3,735 / 16        -44.5 ps
                                                                              (275
                                                                              failing)
b1fe09c    stored step lengths, the starved test   35,565 / 3,862 / 16        +460.7 ps
           without the INT8 pair's chain, the
           part offset and MR off H's loop, SHORT
           for both beat offsets
26f7e53    b1fe09c with two unused register        35,620 / 3,862 / 16        +346.4 ps
           ranges removed (same logic)
7eb432d    buffer written for every beat offered   35,533 / 3,867 / 16        +477.1 ps
           into a free slot, a second ``hp``
           register
=========  ======================================  =========================  =========

Every run: ``synth_check.txt`` 0 problems, the same worst slack in
``synth_sta_norst.rpt``. Synthesis took 161 s, 341 s, 442 s and 426 s
(the machine's load grew over the morning), timing 13 s to 32 s. The
kernel memory page (section Beat decision timing) describes the change;
every cycle and port is kept.

* ca6d732: every endpoint within 300 ps of the period lies behind the
  loader's beat decision. The worst paths start at the expander's ``hp``
  register, whose bits select every rotation level (its buffered bits reach
  the first select at 0.24 ns), run through the map select, the map's popcount and the starved test to
  the expander's room (1.39 ns), the loader's ``kd_use``, and end at the
  word buffer's write enables: failing are 235 buffer bits (-44.5 ps), 27
  stored INT8 lengths, two bits of ``wp``, 10 bits of ``kf_beat_s1`` and
  ``err_q``. Within 300 ps as well: ``kd_stop`` (+14.6 ps), ``end_q``
  (+15.5 ps), the CRC state (+105.6 ps), the beat offset (+210.1 ps), the
  receiving skid buffer (+255.1 ps), the part offset and ``MR`` (+242.8 ps,
  +253.0 ps). make synth-dm of commit a0c070f had these paths at -155.6 ps
  on ``kd_stop``, ``kf_beat_s1`` and ``end_q`` (section Runs and figures:
  driver-monitor).
* b1fe09c and 26f7e53: the worst path starts at the loader's last chunk of
  a tap register (``wch_last_q``, through the pair test) in the first run
  and at ``hp`` in the second (its buffered bits reach the first select at
  0.38 ns); both run through the stored length select, a 6-bit compare and
  the room to the stored lengths' write enables (arrival 1.52 ns and
  1.63 ns). The two trees have the same logic; the 114 ps between them is
  the mapping's variation between runs.
* 7eb432d: no endpoint below +477.1 ps. The worst are ``end_q`` (+477.1 ps,
  from ``wch_last_q`` through the part-end test and SHORT), ``kd_stop`` (+508.1 ps), ``nk_q`` (+509.1 ps, a ``layer_cfg``
  input at 600 ps through the NIN x KH*KW multiply) and ``MR``
  (+520.7 ps). The partition meets the +300 ps aim of architecture section
  12 before placement in this run; 46 cells fewer, 132 flops more than
  ca6d732 (the stored half-0 lengths and the second ``hp``).

The loader alone (``make synth-unit UNIT=lsn_kmem_loader``, the same
settings, after the partition's runs): 25,843 cells, 2,429 flops,
+305.8 ps on b1fe09c and 26,134 cells, 2,434 flops, +374.5 ps on 7eb432d
(2f2af17: 33,341 cells, -387.4 ps, section Kernel path area), 0 problems,
the same slack without the reset paths. Its worst endpoint in both runs is
the ``kd_ready`` output with the unit constraints' 600 ps output delay (in
the partition ``kd_ready`` ends at the receiving skid buffer's flops); its
worst register endpoint on 7eb432d is ``end_q`` (+508.4 ps).

The whole chip (make synth-dm) has not been run on these commits, and
front-camera not at all; the figures above are of the partition alone with
the unit constraints, not of its layout budgets (``syn/lsn_part.sdc``).

Partitions alone before placement (make synth-unit)
---------------------------------------------------

Architecture section 12 aims at +300 ps of core slack before placement on
every partition. The whole-chip run of commit a0c070f (above) shows only its
worst paths, all in the kernel loader; so the ten partitions planned for
layout after the MAC group were synthesized alone, smallest first, for the
layout order. Runs: ``make synth-unit UNIT=<partition> SYNTH_CORES=2``
(driver-monitor, kept hierarchy), one after the other under the machine's
synthesis lock, on a clean clone of commit 92030f6 (the RTL of a0c070f;
92030f6 adds the bus clock of ``syn/lsn_unit.sdc`` and the ``WORK_HOME`` of
the target) between 09:25 and 10:10 UTC on 2026-12-20, beside other
syntheses, layouts and simulations. The layout-budget view (``_part``, see
Targets) was timed on the same netlists with the target's third step run
alone (``syn/sta_synth.tcl`` of commit f6bb549, which adds that step).
Figures: ``synth_stat.txt`` (cells with macros, flops, macros),
``synth_sta.rpt`` and ``synth_sta_part.rpt`` (WC, setup, data pins; the
``_norst`` reports give the same figures: a partition has no reset
synchronizer). ``synth_check.txt``: 0 problems in every run.

=================  ======  =====  ======  =====================  =====================
partition          cells   flops  macros  core slack:            bus slack:
                                          lsn_unit / lsn_part    lsn_unit / lsn_part
=================  ======  =====  ======  =====================  =====================
lsn_part_rdma_req  17,910  3,193  0       +626.7 / +377.4 ps     --
lsn_part_rdma_stg  18,877  2,680  32      +50.6 / -155.4 ps      --
lsn_part_penc      21,007  2,577  0       +1,030.5 / +478.2 ps   --
lsn_part_unpack    25,089  4,482  0       +258.9 / +50.9 ps      --
lsn_part_pcol      25,933  1,719  48      +842.9 / +240.5 ps     --
lsn_part_rowfsm    24,796  2,755  0       -479.2 / -702.5 ps     --
lsn_part_rdma_rsp  26,518  4,100  4       +527.7 / +318.7 ps     --
lsn_part_wdma      28,046  5,461  2       +765.2 / +445.1 ps     --
lsn_part_seq       30,266  3,507  2       +583.6 / +379.5 ps     --
lsn_part_bus       32,250  6,212  0       +859.1 / +428.3 ps     +1,369.0 / +369.0 ps
=================  ======  =====  ======  =====================  =====================

The cell counts are within 7% of the whole-chip run's sums by instance path
(table above: -1.4% for lsn_part_rowfsm to +6.8% for lsn_part_rdma_stg).
Below the +300 ps aim with ``syn/lsn_unit.sdc``: lsn_part_rdma_stg,
lsn_part_unpack and lsn_part_rowfsm (MISSED at commit 92030f6); with the
layout budgets also lsn_part_pcol. The worst paths:

* lsn_part_rdma_stg: the input ``sw_grp`` (the response side's staging
  register) selects the group's write pointer and drives the write address
  of all 32 macro tiles of the head-buffer RAM in one net (1,046 ps in the
  last gate, 160 fF of macro pins), into the macros' ``waddr_in``; 96
  endpoints fail with the layout budgets. Next: the read address, from the
  ``clr_grp`` input through the read scheduler (+115.0 ps, layout budgets);
  then the raw MBIST read data ``hbr_mbist_rdata``, an output that is
  exempt from the flop rule (+189.0 ps, layout budgets).
* lsn_part_unpack: a ``layer_cfg`` field (NGRP_M1) through the parser's
  group and segment decisions and the receiver's pop into the receiver's
  FIFO counts (with the layout budgets the worst path of 1,687 of the 3,000
  worst endpoints starts at ``layer_cfg``).
* lsn_part_rowfsm: ``ngrp_m1`` through stage F's ``g_q == ngrp_m1``
  compare and increment (the group after the active one, about a hundred
  loads: nine buffers in series before placement, 407 ps), the next
  lane's segment count, both lanes' requests and the read port's choice
  into lane 0's look-ahead ``nf_q`` (67 endpoints fail with the layout
  budgets).
* lsn_part_pcol (layout budgets only): the raw MBIST read data output
  ``mbist_rdata`` of the column-buffer RAMs (exempt from the flop rule, the
  layout's ordinary 0.70 output budget); every functional path has +500.8
  ps or more.

Changes and the same target on them (cycles and reasons on the partitions
page, sections Read DMA: request side, response side and staging side and
Input side: pixel memory, row FSMs and allocator; the IDP page, Group order
from flops; the read DMA page, Head-buffer RAM):

* lsn_rdma_stage (commit a2441fe): the HBR write from a registered write
  stage W1 in four kept copies of 8 macro tiles each; the read scheduler's
  request without ``clr_grp``.
* lsn_part_unpack (commits 37fbf67, 0fc84a7, 7881f91): ``layer_cfg``, the
  three free-space inputs and ``pass_cfg``'s RESID bit registered once at
  the port; lsn_unpack_parse (bd6901b): ``in_sel`` from a kept copy of the
  parser's group register (unpacker page, Handshakes and timing).
* lsn_idp_fstage with lsn_idp_grpnx and lsn_part_rowfsm (commit af365d4):
  stage F's last-group flag and next group as registers, the row FSM
  partition's layer constants registered once at the port.

Runs on copies of commit af365d4's RTL (lsn_part_unpack: its ``layer_cfg``
register only; a comment of lsn_rdma_stg.v differed), and lsn_part_unpack
again on clean clones of 0fc84a7, 7881f91 (RESID registered) and bd6901b
(the parser's ``in_sel`` from a copy of its group register), one after the
other from 10:10 UTC:

=================  ============  ======  =====  ======  =====================
partition          RTL           cells   flops  macros  core slack:
                                                        lsn_unit / lsn_part
=================  ============  ======  =====  ======  =====================
lsn_part_rdma_stg  af365d4       20,083  2,994  32      +496.3 / +190.8 ps
lsn_part_unpack    af365d4       25,206  4,891  0       +388.5 / +235.0 ps
lsn_part_unpack    0fc84a7       25,204  4,914  0       +306.6 / +283.5 ps
lsn_part_unpack    7881f91       26,030  4,915  0       +287.5 / +274.9 ps
lsn_part_unpack    bd6901b       26,020  4,918  0       +536.9 / +322.3 ps
lsn_part_rowfsm    af365d4       25,184  2,885  0       +437.5 / +347.0 ps
=================  ============  ======  =====  ======  =====================

* lsn_part_rdma_stg: +496.3 ps, the worst path now from the ``bnd_flush``
  input through the group-stream sender's clear window, its eligibility and
  pick into its credit counters (``u_grp_tx/cnt_q``). The 312 flops of the
  four W1 copies are kept apart (2,994 flops against 2,680). With the
  layout budgets the worst is the MBIST output ``hbr_mbist_rdata`` (+190.8
  ps, unchanged: the macro's clock-to-output and the tile read select, then
  the 0.70 output budget) and the worst functional path is the same
  ``bnd_flush`` path, +281.0 ps: below the aim by 19 ps with the layout
  budgets. A try on it, applying the sender's flush window after its pick
  instead of to each group's eligibility (commit f1f9ec9, the same target
  on a clean clone: 20,195 cells, +422.6 / +203.7 ps), moved the worst path
  to the ``clr_grp`` input through the staging side's ``in_avail`` and the
  sender's pick into the same counters and lowered both figures; it was
  reverted (1ef1e57), so this tree has the af365d4 figures.
* lsn_part_unpack at af365d4: +388.5 ps, the worst path now the parser's
  own (``in_sel`` to ``r1_pbad_q``); with the layout budgets +235.0 ps from
  the ``tail_line`` input through the ring-full stall, which 0fc84a7
  registers. The 409 flops of the ``layer_cfg`` copy are all kept: the
  hierarchy is kept, so a copy bit that only reaches an unused port of a
  submodule is not removed.
* lsn_part_unpack at 0fc84a7: +306.6 ps on the same parser path as at
  af365d4 (+388.5 ps there: the flow maps without ABC, so the structure of
  unchanged logic moves with the logic around it): the parser's ``in_sel``
  flop selects the receiver's head beat, about a hundred loads behind eight
  buffers in series (410 ps), then the segment popcount into ``r1_pbad_q``.
  With the layout budgets +283.5 ps from ``pass_cfg``'s RESID bit through
  the parser's start into its base address ``nbase_q``, which 7881f91
  registers.
* lsn_part_unpack at 7881f91: +287.5 ps on the same parser path (below the
  aim; no change to it); with the layout budgets +274.9 ps, now from the
  ``pass_start`` input through the parser's start (about a hundred loads:
  the base addresses, the row and group registers) into ``nbase_q``.
  ``pass_start`` is not registered here: the unpacker would start one cycle
  after the pixel memory partition, which takes the same copy in the same
  cycle (partitions page, Input side).
* lsn_part_unpack at bd6901b: +536.9 ps, the worst path from the
  ``pass_start`` input into the receiver's FIFO counts; with the layout
  budgets +322.3 ps, from the ``flush`` input to the same counts. The
  parser's ``in_sel`` copy is kept (4,918 flops, three more than at
  7881f91), and its path is no longer among the 10 worst endpoints (all
  ten are the receiver's FIFO counts and full flags, +536.9 to +561.4 ps).
* lsn_part_rowfsm: +437.5 ps, the worst path from ``u_grpnx.nx`` through the
  lanes' requests and the read port into ``nf_q``; with the layout budgets
  +347.0 ps from the ``launch`` input into the look-ahead ``arr_q``.

Not run: front-camera; lsn_part_pcol's and lsn_part_rdma_stg's MBIST
outputs are not changed (their layout budget is ``syn/lsn_part.sdc``'s,
which gives the MBIST class of budgets to lsn_part_macgrp and
lsn_part_sctl only; that file is frozen for the layouts of this tree).


Crossing bounds: the bus partition (make synth-unit)
----------------------------------------------------

``make synth-unit UNIT=lsn_part_bus SYNTH_CORES=2`` (driver-monitor, kept
hierarchy) on the tree of commit ac395c7, 23:25 to 23:29 UTC on 2026-12-20,
beside other syntheses and simulations: 33,265 cells, 6,575 flops, no macro
(32,250 and 6,212 at commit 92030f6: the three output skid buffers of the AXI
crossing, 354 flops, and their input selects); ``synth_check.txt`` 0
problems. Both views find every crossing endpoint bounded (``synth_sta.rpt``
with ``syn/lsn_unit.sdc``, ``synth_sta_part.rpt`` with
``syn/lsn_part_bus.sdc``, WC, before placement; the paths are reported with
the 2,000 ps ``max_delay`` as their requirement):

===========  ===================  =======================  =========
worst slack  ``lsn_unit.sdc``     ``lsn_part_bus.sdc``     endpoints
===========  ===================  =======================  =========
clk_core     +859.1 ps            +428.3 ps
clk_bus      +1,459.1 ps          +636.3 ps
core -> bus  +1,646.1 ps          +1,646.1 ps              411
bus -> core  +1,648.0 ps          +1,648.0 ps              227
===========  ===================  =======================  =========

Every crossing path runs from flop to flop, so the port budgets do not
change the crossing figures. Core to bus (``synth_sta_cdc.rpt``, worst slack
per kind): the AR, AW and W storage through the bus-side read select into
the output skid buffers (208 and 146 flops, +1,646.1 ps, the W storage
``u_w_fifo/mem_q[12][10]`` to ``u_w_out.out_data[10]``, 334.5 ps against
1,980.6 ps), the write and read Gray pointers of the five FIFOs into their
synchronizers (22, +1,800.7 ps), the APB response flops into PRDATA and
PSLVERR (33, +1,831.2 ps), the acknowledge toggle and ``irq`` into their
synchronizers (+1,860.2 ps). Bus to core: the R and B storage through the
core-side read select into the partition's R and B skid buffers (154,
+1,648.0 ps), the Gray pointers (22, +1,811.4 ps), the APB hold flops into
the core's copy (49, +1,854.0 ps), the request toggle and the APB activity
level into their synchronizers (+1,860.2 ps).

With ``qactive`` the OR of the Q-channel's core flop and the APB crossing's
bus-domain activity flop (commit f6d8899, before the Q-channel's accept
waited for the pins), ``make synth-unit
UNIT=lsn_part_bus SYNTH_CORES=4`` (05:10 to 05:16 UTC on 2026-12-21): 33,265
cells, 6,575 flops, as at ac395c7; ``synth_check.txt`` 0 problems; the four
worst slacks and the crossing counts (411 and 227, every endpoint bounded)
as in the table above. ``qactive`` is timed once per source against its own
clock and never across: with ``syn/lsn_unit.sdc`` the core view has 1,400 ps
to the pin and the bus view 1,750 ps; with ``syn/lsn_part_bus.sdc`` the bus
view, from the APB crossing's activity flop through one NAND2 to the port,
arrives at 106.0 ps against 750.0 ps (+644.0 ps); neither view is a
crossing endpoint (the setup false paths of ``syn/lsn_cdc.sdc``).

With the Q-channel's accept waiting for the pins (``pin_pend``: the CE and
UE events from the bus partition's event ports through ORs into the
Q-channel's state flops; Q-channel page, Pin levels at the accept), the same
target (``SYNTH_CORES=3``, on 2026-12-21, each beside simulations) on three
commits of the mend, each on a clone of its commit:

=======  ========================================  ==============  ================  ======
commit   pending term                              clk_core,       clk_core,         cells
                                                   lsn_unit.sdc    lsn_part_bus.sdc
=======  ========================================  ==============  ================  ======
b412e43  enabled events (``|ev_en``)               +575.6 ps       +362.5 ps         33,342
a380360  every event, an OR of its own             +679.6 ps       +409.3 ps         33,210
e2425bb  enabled CE and UE events (``pend_en``)    +776.6 ps       +409.8 ps         33,272
=======  ========================================  ==============  ================  ======

At b412e43 the worst core path of both views ran from an event port
(``rd_err[42]``, with its input budget) through the priority select's
serial chain, which synthesis had shared with the OR of the enabled events,
into ``u_qch.state_q``: +362.5 ps with the layout budgets against +428.3 ps
before the mend. With the OR a tree of its own (a380360) that path left the
layout view's worst (then ``inj_once`` to its port); at e2425bb the unit
view's worst is again that port into ``u_qch.state_q`` (+776.6 ps) and the
layout view's is ``u_qch.state_q`` into ``rg_cmd`` against its output budget
(+409.8 ps). The bus clock +1,459.1 / +641.1 ps at e2425bb; crossings 411
and 227, every endpoint bounded, worst +1,646.1 / +1,648.0 ps, as before;
``synth_check.txt`` 0 problems.

Before the output skid buffers the AR, AW and W storage ran through the read
select to the ``m_axi_ar*``, ``aw*`` and ``w*`` ports, and a bounded path to
an output port has the 2,000 ps less the port's output delay. Measured on
the netlist of the same target on the RTL of ea6b207, timed with the
constraints of commit 60bc89c through ``syn/sta_synth.tcl`` outside the
target: with ``syn/lsn_unit.sdc`` (output delay 750 ps) +986.3 ps; with
``syn/lsn_part_bus.sdc`` (output delay 0.70 of 2.5 ns, 250 ps left) 125
endpoints failed, AR -13.7 ps, W -5.2 ps, AW +14.2 ps, before placement,
port buffers and wires. Hence the skid buffers (common cells page,
lsn_axi_cdc). Tests on the RTL of ac395c7 (``dv/run_tests.py -j 2``):
``common_axi_cdc`` at both configurations, ``top_3x3_directed``,
``top_random_s1``, ``top_reset_traffic``, ``top_chain2`` and
``top_abort_restart`` at driver-monitor and ``top_perf`` at front-camera,
8 of 8 passed; ``top_perf`` measured 91.96% read utilization at the
150-cycle latency and 95.56% write-beat utilization.


Hand-off constraints at the block's ports (black-box synthesis)
---------------------------------------------------------------

The port checks of ``syn/lsn_npu.sdc`` were timed on ``lsn_npu``
(driver-monitor) synthesized with every partition that holds no top-level
port left as a black box (``lsn_part_seq``, ``lsn_part_rdma``,
``lsn_part_input``, ``lsn_part_slice``, ``lsn_part_preside``), so that the
bus partition (AXI, APB, ``irq``, faults, Q-channel) and the write DMA
partition (the MBIST port's request copies and read-data register) were
synthesized whole. Outside the make targets, on the RTL and constraints of
commit ac395c7, from 23:30 UTC on 2026-12-20:

1. The stock flow's ``synth`` with ``DESIGN_CONFIG=syn/config.mk LSN_CFG=dm
   SYNTH_BLACKBOXES="<the five>" LSN_CDC_SDC=<syn/lsn_cdc.sdc>`` and
   ``SYNTH_HIERARCHICAL=1`` stopped in Yosys's ``KEEP_HIERARCHY`` pass
   (``Missing cost information on instanced blackbox lsn_part_slice``).
2. With ``SYNTH_HIERARCHICAL=0`` Yosys wrote the netlist (56,895 cells;
   2:52 read, 3:28 synthesis), and the flow's ``1_synth.odb`` step stopped:
   OpenROAD's Verilog reader does not take the parameter list of the
   black-box instances (STA-0171, syntax error).
3. With the parameter lists of the six black-box instances removed from a
   copy of the netlist, standalone OpenSTA (``sta``) read both corners'
   libraries, the netlist (it makes the five black boxes) and the flow's
   copy of ``syn/lsn_npu.sdc``, and reported per port the worst setup and
   hold slack at WC and BC (ideal clocks, no wires, no hold repair).

Figures (worst over the ports of each class):

===============  ===========  ===========  ==========  ==========
ports            setup WC     setup BC     hold WC     hold BC
===============  ===========  ===========  ==========  ==========
bus inputs       +1,339.7 ps  +1,557.4 ps  +148.1 ps   +136.5 ps
core inputs      +1,061.2 ps  +1,245.0 ps  +85.8 ps    +91.2 ps
bus outputs      +1,592.3 ps  +1,678.9 ps  -27.2 ps    -76.9 ps
core outputs     +1,219.2 ps  +1,317.8 ps  +6.7 ps     -48.7 ps
===============  ===========  ===========  ==========  ==========

The worst setup paths: ``m_axi_rvalid`` into the R FIFO's full flag,
``mbist_en`` into the register block's status and the write DMA
partition's MBIST request copies, the W skid buffer to ``m_axi_wstrb``,
the Q-channel state to ``qaccept_n``. The worst input hold: ``qreq_n``
into its synchronizer. Every
output port from a flop misses the -0.05 hold budget before the clock tree
(the W skid buffer's flop to ``m_axi_wdata[0]``: 48.1 ps at BC against 125
ps): an output must hold 0.05 of the period after the edge, which the flop
alone does not give; the layout's hold repair adds the delay, as it does for
every partition's outputs against the same budget. Ports with no timed path:
the unused ``s_apb_penable``, ``s_apb_pprot`` and ``m_axi_bresp[0]``, the
constant AXI attributes and the constant bits of ``m_axi_arlen``,
``m_axi_awlen`` and ``m_axi_awaddr``, and the false paths (``scan_en``,
``scan_mode``, the resets). Ports that also end at black boxes: the MBIST
request (``mbist_en``, ``mbist_id``, ``mbist_addr``, ``mbist_we``,
``mbist_wdata``, into ``lsn_part_input`` and ``lsn_part_preside``, which
register their own copies), ``rst_core_n``, ``scan_en`` and ``scan_mode``;
those paths are not timed here. The crossings in this netlist: 381 core to
bus and 220 bus to core endpoints, all bounded, worst slack +1,663.1 and
+1,669.1 ps (fewer endpoints than the bus partition alone: the flat
synthesis removes the flops of constant payload bits).


Layout (make pnr)
-----------------

The requirements gate a release on driver-monitor routing and closing timing
at both corners, whole or in partitions of at most 40,000 cells. With the
driver-monitor counts above a slice (98,000 cells), the input side (166,000),
PRE with the loader (107,000) and the host side (128,000) are each too
large. The slice is now cut into a slice-controller partition and four
MAC-group partitions of four MAC blocks each (partitions page, Slice:
controller and MAC groups), about 24,000 cells and 16 macros per group by
the counts above; the other partitions are not yet cut finer.

``make pnr PART=<partition>`` (default ``lsn_part_macgrp``, ``PNR_CFG=dm``,
``PNR_CORES=3``) lays out one partition wrapper alone in the stock flow, in
``build/pnr/<part>-<cfg>/``:

1. ``finish`` of ``$(FLOW_HOME)/Makefile`` with ``DESIGN_CONFIG=syn/pnr.mk``:
   synthesis (flat, the settings of ``syn/config.mk``: slang front end,
   ``-noabc``, empty ``ADDER_MAP_FILE``, the macros' LEF and Liberty files,
   ``CORNERS = WC BC``), floorplan (``CORE_UTILIZATION`` 40 of standard cells
   and macros, ``MACRO_PLACE_HALO = 2 2``, the flow's macro placer and the
   platform's power grid, which connects the macros' M4 pins to the M5
   straps), placement (``PLACE_DENSITY`` 0.60), clock tree, timing repair
   (``TNS_END_PERCENT`` 100), global and detailed route, fill and the flow's
   final report with the parasitics it extracts (``6_final.spef``).
2. ``run RUN_SCRIPT=syn/pnr_sta.tcl``: the routed design with that
   parasitics file and propagated clocks; worst setup slack, total negative
   slack and violating endpoints at WC and at BC, worst hold slack at BC and
   at WC, and the signal nets of two or more pins with no routed wire, one
   line each in ``reports/.../pnr_signoff.rpt``.
3. ``syn/pnr_report.py`` reads the cell count after synthesis
   (``synth_stat.txt``), the macro count and utilization (``6_report.json``),
   the router's DRC count (``5_2_route.json``), the sign-off figures, and the
   elapsed time and peak memory of every step log, and prints one line
   (for the bus partition with the crossing figures, below)::

     pnr <part> <cfg> src <hash>: cells .., macros .., util ..%, setup WC wns .. ps
     tns .. ps, hold BC ws .. ps, setup BC wns .. ps, hold WC ws .. ps, drc ..,
     unrouted .., time h:mm:ss, peak .. GB: MET

   A missing report or step log, a step log without its time line (a step
   that crashed), an unparsed line of the sign-off report or a missing metric
   fails the target; so does a figure that misses the gate (more than 40,000
   cells, negative setup or hold slack at either corner, a DRC violation, an
   unrouted net): ``NOT MET (...)``. The hash (``--hash-only`` prints it
   alone) is the first 12 hex digits of a SHA-256 over the partition's RTL
   (its module file, every module below it found by name in
   ``rtl/lsn_<cfg>.f``, the include files), ``syn/config.mk``,
   ``syn/pnr.mk``, ``syn/lsn_part.sdc`` and ``syn/pnr_sta.tcl``, and the
   partition's own settings of ``syn/pnr_parts.txt`` where it has a line
   there (each setting with its reason) with every file a setting names
   (a value ``syn/<file>``, passed to the flow as an absolute path): a
   figure holds for every commit with the same hash.

For a partition whose line names ``LSN_PNR_CDC`` (the bus partition,
``syn/pnr_cdc.tcl``) a step between 2 and 3, ``run
RUN_SCRIPT=syn/pnr_cdc.tcl`` on the same routed design, writes
``reports/pnr_cdc.rpt``, per crossing direction and corner the endpoints, how
many carry the bound, the worst slack and the violators (the worst paths in
full in ``reports/pnr_cdc_paths.rpt``). ``syn/pnr_report.py`` requires it for
that partition: a missing or unparsed report or a direction without an
endpoint fails; an endpoint without the bound or with negative slack is ``NOT
MET``.

Constraints: ``syn/lsn_part.sdc``, budgets and reasons on the partitions
page (section Layout budgets); no false or multicycle path. The bus
partition: ``syn/lsn_part_bus.sdc``, the same with the crossing bounds in
place of its clock group, and ``qactive``'s bus-clock output budget beside
its core one, with the two setup false paths of ``syn/lsn_cdc.sdc`` through
it (same section). Each flow step
already stops the target when it fails, and detailed routing stops with an
error when a net is left unrouted.

Netlist smoke test: ``make pnr-smoke [PART=lsn_part_macgrp]`` runs the
directed 3x3 layer (``dv/tests/run_top.py --test directed --case dir3x3``,
driver-monitor) with ``--netlist <part>=<6_final.v>``: the bench is built in
its own folder with the routed netlist in place of the partition's RTL file,
the platform's cell models (``$(FLOW_HOME)/platforms/asap7/verilog/stdcell``:
the combinational cell files, ``dff.v`` with Verilator models of the flops
without reset, ``empty.v``), the project's models of the macros, the clock
gate and the flops that synthesis of the MAC group picks outside ``dff.v``
(``DFFASRHQNx1``, ``DFFHQx4``; ``rtl/common/asap7``; the platform's models of
them are UDP tables, which Verilator does not run),
and without the unit checkers, which bind inside the RTL the netlist
replaces. The scoreboard and ``tests/cases/check_case.py`` check the output.
The simulation has no delays (Verilator ignores the cells' specify blocks).
The flow's netlist is flat and has no parameters, so the parameter
overrides of the partition's parent are dropped (Verilator's PINNOTFOUND is
waived in this build only; the netlist was synthesized with the
configuration's defaults, which the parent's overrides equal), and the
bench fails unless the netlist's ports are the RTL module's, name for name.
Nothing is copied from the platform into the repository.

Runs: lsn_part_macgrp, driver-monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr PART=lsn_part_macgrp PNR_CFG=dm PNR_CORES=3`` on a clone of commit
87a9933 (source hash ``17a9994d1324``, unchanged by the later commits of this
page's writing), started at 13:51 UTC on 2026-12-19, one layout on a machine
loaded by other jobs (load average above 100 on 8 cores, memory full). The
figures below are the flow's own reports of the steps that had finished when
this page was written; the target had not finished, so no line of
``syn/pnr_report.py`` and no routed, DRC or sign-off figure exists yet.

* Synthesis (``synth_stat.txt``): 22,799 cells, of them 16 macros
  (``fakeram7_256x32``), 2,731 ``DFFHQx4`` and 97 ``DFFASRHQNx1`` flops and one
  ``ICGx2`` clock gate; 3 min 18 s of Yosys.
* Floorplan (``2_1_floorplan.log``): die 151.6 x 151.6 um, 23,161 standard
  cells (3,116 um2) and 16 macros (5,618 um2), design utilization 0.40.
  Setup before placement (wire-load estimate, WC): worst slack +388.2 ps, no
  violation, above the +300 ps that architecture section 12 aims at.
* Macro placement (``2_2_floorplan_macro``): the 16 macros placed by the
  flow's macro placer in 6 min 14 s.
* Placement (``3_3_place_gp`` to ``3_5_place_dp``): 24,310 standard cells,
  utilization 0.403 (standard cells alone 0.195), no detailed-placement
  violation; setup at WC with placement wire estimates: worst slack
  +127.7 ps (``detailedplace__timing__setup__ws``).
* Clock tree (``4_1_cts``): clock insertion delay about 443 ps on the
  critical path's flop at WC (305 ps on the hold path), ``4_cts_final.rpt``;
  after the flow's repair, 27,277 standard cells with 2,625 hold buffers,
  hold met (worst +0.01 ps) and setup not met: worst slack -58.7 ps, total
  -1,369.2 ps, 122 failing endpoints, all output ports ``hand_valid`` and
  ``hand_data`` (``RSZ-0062``: unable to repair all setup violations). Before
  the repair, 816 hold violations (worst -325.5 ps) were on inputs into flops
  (``kwr_*``, ``kaddr_s1``, ``hslot_s1``).

Both come from the port budgets, not from logic: the budgets are taken from
the ideal clock edge at the partition's clock port (partitions page, Layout
budgets), and the partition's own clock tree (about 0.44 ns at WC) is in
every port path. An output must settle within 0.60 ns of the ideal edge, of
which the tree takes 0.44 ns before the MAC block's hand-off flop launches;
an input may arrive 0.10 ns after the edge while its capture flop's clock
comes 0.3 to 0.44 ns later, so hold needs buffers on nearly every input. The
budgets need the partitions' clock insertion delay (the same tree depth in
sender and receiver, cancelling across the boundary), for instance by
referring the port delays to a virtual clock with that latency. The run
was stopped in global routing once the budgets had been changed that way
(partitions page, Layout budgets), so it has no routed, DRC or sign-off
figure.

Second layout: ``make pnr PART=lsn_part_macgrp PNR_CFG=dm`` on a clone of
commit 1e40163 (source hash ``ed600af87fa9``: the new budgets and the shared
definitions of the merged tree), started at 14:33 UTC, one layout on the
machine. Flow metrics of the steps that had ended when this page was last
written (``logs/.../*.json``): after floorplan setup worst slack +388.2 ps
at WC, after global placement and its repair +130.9 ps, hold not yet
repaired (worst -46.6 ps before the clock tree). After the clock tree
(``4_1_cts.json``, ``4_cts_final.rpt``): setup met at WC (worst +10.4 ps,
no failing endpoint), hold not met (worst -102.7 ps, total -14,519.7 ps,
``RSZ-0066``: unable to repair all hold violations). The failing hold paths
are output ports at BC: an output must hold until 550 ps (the virtual
clock's 450 ps plus the 0.05-period hold budget), while the partition's own
tree at BC launches it earlier (``km_err_addr[1]``: arrival 447.3 ps with
hold buffers). The 450 ps latency is the WC insertion delay and is applied
at both corners; the BC tree is shorter. So the second layout misses hold
at BC by its budgets, as the first missed setup at WC by its budgets: the
latency of the port clocks has to follow the corner (the WC figure for
setup, the BC figure for hold). After global routing and its repair
(``5_1_grt.json``): setup worst -5.2 ps at WC (total -5.2 ps), hold worst
-69.1 ps (total -12,480.8 ps). Detailed routing was running when this page
was last written: no routed, DRC or sign-off figure of it and no
``syn/pnr_report.py`` line exist.

A check of the new budgets on the first run's clock-tree database
(OpenROAD, ``read_sdc syn/lsn_part.sdc`` on ``4_cts.odb``, propagated
clock, WC libraries only; outside the make target): the output ports met
(worst ``km_err_addr`` +523 ps), and the worst core endpoint was a kernel
bank macro's write-data pin at -52.5 ps, an internal path that the flow's
repair after the clock tree had not yet worked on in that database.

Third layout: ``make pnr PART=lsn_part_macgrp PNR_CFG=dm PNR_CORES=3``
(``nice -n 5``) on a clone of commit b8e2557 (source hash
``1ce8ce024b7a``: the port delays referred to a reference flop of the
partition, partitions page, Layout budgets), started at 16:51 UTC on
2026-12-19, one layout on the machine with other simulations and
lint beside it (load average 19 at the start, 25 to 32 during synthesis and
floorplan). The SDC chose ``g_blk[0].u_mac.hand_row0_q[0]`` (the hand-off
flop of ``hand_data[0]``, on the group's gated clock) as the reference flop.
The figures hold for that source hash only: the tree merged since (the pass
bus of 140 bits in the shared definitions) has another hash. Figures of the
flow's logs and metrics as the steps ended:

* Synthesis: 22,567 cells (``synth_stat.txt``; the tree has changed since
  the earlier runs' 22,799); Yosys 12 min 50 s wall (110 s of CPU).
* Floorplan (``2_1_floorplan.json``): die 151.4 x 151.4 um, 22,929
  standard cells (3,087 um2) and 16 macros (5,618 um2), utilization 0.402;
  setup worst slack +324.4 ps at WC (ideal clocks, no wire), hold worst
  -61.5 ps before any repair; 2 min 47 s.
* Macro placement 7 min 48 s; tapcells and power grid 32 s; global
  placement (``3_3_place_gp.json``) 17 min 26 s: 24,001 standard cells,
  utilization 0.402; setup worst slack +99.5 ps at WC (placement
  parasitics, ideal clocks; an accumulator of MAC block 3,
  ``acc0_q[6][30]``), hold worst -43.7 ps (BC, output ports: the outputs
  must hold 0.05 of the period after the edge and a flop's clock-to-output
  at BC is about 56 ps with its wire). Outside the make target, on
  ``3_3_place_gp.odb``: outputs +393.1 ps of setup at WC, inputs +253.2 ps
  (a kernel-bank macro's ``ce_in``), input hold met at both corners.
* Resizing 2 min 42 s, detailed placement 2 min 35 s (no violation; setup
  +101.6 ps at WC, hold -43.7 ps).
* Clock tree and repair (``4_1_cts.json``) 4 min 47 s: 25,466 standard
  cells with 1,107 hold buffers (295 hold violations before the repair),
  setup worst +93.2 ps, hold worst +0.007 ps, no setup buffer. Outside the
  make target, on ``4_cts.odb`` with propagated clocks and placement
  parasitics, per corner: WC setup +93.2 ps (the accumulator above),
  outputs +326.6 ps, inputs +225.4 ps; WC hold +49.7 ps, outputs
  +103.9 ps, inputs +158.8 ps; BC setup outputs +483.9 ps; BC hold outputs
  +0.0 ps (``hand_data[82]``, repaired to the margin), inputs +117.3 ps.
  The reference flop's clock arrives at 459.4 ps (late) and 426.6 ps
  (early) at WC, 291.1 and 270.1 ps at BC: the budgets follow each corner's
  tree, where the fixed 450 ps of the second layout failed BC hold by
  102.7 ps.
* Global route and its repair (``5_1_grt.json``) 22 min 36 s: wire
  length 189,706 um, no overflow left, no antenna violation; no setup
  violation to repair, 44 hold buffers; 25,510 standard cells; setup worst
  +26.5 ps, hold worst +0.009 ps (global-route parasitics).
* Detailed route (``5_2_route``): started at about 18:08 (pin access),
  first routing iteration from 18:36; its first 10 % took 11 min 16 s with
  no violation, on a machine at load average 25 to 31 (the router's three
  threads got about half a core). At 18:56, 47 min 57 s into the step, the
  kernel's out-of-memory killer stopped the router (6.8 GB resident; the
  machine's 23 GB were taken by the router and other simulation
  builds), so the target failed in detailed routing. The same target was
  started again on the same clone at 19:04 (``make`` redoes detailed
  routing onwards from ``5_1_grt.odb``; the figures above stand).

Fourth layout, the two-block INT8 MAC group: ``make pnr PART=lsn_part_macgrp
PNR_CFG=dm PNR_CORES=3`` (``nice -n 5`` at the start, later reniced to 0)
on a clone of commit 3cf02f0 (source hash ``047c3b109dd6``: the MAC group of
two INT8 MAC blocks with operand isolation on the banks' codeword-zero flag
and the banks' ECC decode in the SRAM stage), started at 23:29 UTC on
2026-12-19, the only flow on the machine, beside other
simulations (load average 22 to 34 on 8 cores). Figures of the flow's logs
and metrics (``logs/.../*.json``) as the steps ended:

* Synthesis (flat): 19,591 cells (``synth_stat.txt``) with 8 macros
  (``fakeram7_256x32``, two per bank half); Yosys 2 min 18 s.
* Floorplan (``2_1_floorplan.json``) 1 min 15 s: 19,877 standard cells
  (2,727 um2) and 8 macros (2,809 um2), utilization 0.402, die 14,763 um2
  (about 121.5 um square); setup worst slack +500.7 ps at WC before
  placement (ideal clocks, no wire), above the +300 ps of architecture
  section 12; hold -61.5 ps before any repair.
* Macro placement 3 min 55 s; tapcells and power grid 36 s; pin placement
  (a placement without pins, then the pins) 2 min 7 s; global placement
  (``3_3_place_gp.json``) 9 min 22 s: 20,618 standard cells,
  utilization 0.402, setup +243.8 ps at WC (placement parasitics, ideal
  clocks), hold -46.0 ps; resizing 2 min 55 s (same figures); detailed
  placement 2 min 21 s, no violation, setup +230.3 ps, hold -46.6 ps (272
  hold violations before the clock tree).
* Clock tree and repair (``4_1_cts.json``) 3 min 52 s: 21,908 standard
  cells with 987 hold buffers (274 endpoints with hold violations before
  the repair), no setup buffer; setup worst +200.9 ps, hold worst
  +0.034 ps.
* Global route and its repair (``5_1_grt.json``) 36 min 38 s (peak
  0.9 GB): wire length 145,674 um, no overflow (0 in every layer and in
  total, 10.1% of the routing resource used, ``5_1_grt.log``), no antenna
  violation; no setup
  violation to repair, 13 hold buffers; 21,921 standard cells; setup worst
  +144.2 ps, hold worst +0.167 ps (global-route parasitics). The third
  layout (INT16 group of four) had +26.5 ps here.
* Detailed route (``5_2_route``): started at 00:36 with pin access; the
  first routing iteration began at about 00:59 and ended at about 01:35
  with 5,675 violations, the next ones left 896, 9 and then 0 (``Number of
  violations = 0``); 6,526 s in all, router peak 7.9 GB.
* Fill, the flow's final report and extraction, then ``syn/pnr_sta.tcl``
  and ``syn/pnr_report.py`` (the make target's last two commands); the
  target ended at 02:29 with exit status 2 on the report's verdict::

    pnr lsn_part_macgrp dm src 047c3b109dd6: cells 19591, macros 8, util 41.5%,
    setup WC wns 226.3 ps tns 0.0 ps, hold BC ws -6.9 ps, setup BC wns 456.3 ps,
    hold WC ws 59.9 ps, drc 0, unrouted 0, time 2:58:16, peak 7.9 GB:
    NOT MET (hold slack < 0)

  ``pnr_signoff.rpt``: 60 hold violators at BC, none at WC, no setup
  violator at either corner. Every one of the 60 is an output port
  ``hand_data`` (worst ``hand_data[6]`` -6.9 ps, then ``[4]`` -6.7 ps,
  ``[7]`` -6.5 ps; a query of the routed database outside the make target,
  ``find_timing_paths -path_delay min -corner BC``): the MAC blocks'
  hand-off flops against the output hold budget (partitions page, Layout
  budgets). The flow repairs hold after the clock tree (+0.034 ps) and after
  global routing (+0.167 ps), each time to a margin of zero, and not after
  detailed routing, whose parasitics then moved these outputs by up to
  7 ps. The next attempt sets a hold margin for those repairs
  (``HOLD_SLACK_MARGIN`` in ``syn/pnr.mk``), which changes the source hash
  and so needs a layout of its own.
* Netlist smoke test: ``make pnr-smoke PART=lsn_part_macgrp`` in the
  layout's clone (commit 3cf02f0) failed to build its bench: the flat
  netlist has no parameters and lsn_part_slice passes six
  (``PINNOTFOUND``). With the bench's netlist mode dropping them (and
  checking the ports), the command of the target
  (``dv/tests/run_top.py --config dm --test directed --case dir3x3
  --netlist lsn_part_macgrp=<6_final.v>``) on the landing tree with this
  layout's netlist (same source hash): TEST PASSED, the scoreboard and
  ``check_case.py`` agreeing (4,634 bytes, output CRC 0x6caba7dd), busy
  18,843 core cycles, every MAC group of the 16 the netlist. The
  simulation has no delays.

Fifth layout, the same MAC group with a hold margin: ``make pnr
PART=lsn_part_macgrp PNR_CFG=dm PNR_CORES=5`` on a clone of commit 3bccac0
(source hash ``f01024505fe0``: the RTL of the fourth layout and
``HOLD_SLACK_MARGIN`` = 20 ps in ``syn/pnr.mk``, so that the repairs after
the clock tree and after global routing aim 20 ps above zero), started at
04:17 UTC on 2026-12-20, the only flow on the machine, beside a two-core
CI run and other simulations (load average 18 to 40 on 8 cores;
the flow's scheduling group was raised to nice -10 during global routing).
Figures of the flow's logs and metrics as the steps ended:

* Synthesis (flat) 1 min 19 s: 19,591 cells, 8 macros (as before).
* Floorplan: 19,877 standard cells, utilization 0.402, setup +500.7 ps at
  WC before placement, hold -61.5 ps before any repair (as before).
* Global placement 5 min 9 s: setup +243.8 ps, hold -46.0 ps.
* Clock tree and repair 3 min 41 s: 303 endpoints with hold violations
  (20 ps margin), 1,490 hold buffers (987 in the fourth layout), 22,411
  standard cells; setup worst +200.9 ps, hold worst +20.0 ps.
* Global route and repair 41 min 24 s (peak 0.9 GB): 61 endpoints below
  the margin, 51 hold buffers; 22,462 standard cells; setup worst +144.9
  ps, hold worst +20.3 ps.
* Detailed route 1 h 35 min 38 s (peak 9.3 GB), the violation count
  falling to 846, 563, 20, 4, 4 and 0 in its last iterations.
* The make target's last two commands (``syn/pnr_sta.tcl`` on the final
  database with its parasitics, propagated clocks, then
  ``syn/pnr_report.py``) ended at 06:58 with exit status 0::

    pnr lsn_part_macgrp dm src f01024505fe0: cells 19591, macros 8, util 41.8%,
    setup WC wns 224.0 ps tns 0.0 ps, hold BC ws 12.7 ps, setup BC wns 431.2 ps,
    hold WC ws 59.7 ps, drc 0, unrouted 0, time 2:39:16, peak 8.9 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations. Detailed routing took 12.8 ps of
  the 20 ps margin at BC (+20.3 ps after global routing, +12.7 ps
  routed). The MAC-group partition meets every figure of architecture
  section 12 on this source hash, which is the hash of the landing tree's
  MAC group (syn/pnr_report.py --hash-only).
* Netlist smoke test: the command of ``make pnr-smoke PART=lsn_part_macgrp``
  (``dv/tests/run_top.py --config dm --test directed --case dir3x3
  --netlist lsn_part_macgrp=<this layout's 6_final.v>``) on the tree of
  commit 0a17fbd (every MAC group of the 16 the routed netlist with the
  ASAP7 cell models, no delays): TEST PASSED, the scoreboard and the Python
  path agreeing (4,634 bytes, output CRC 0x6caba7dd), busy 18,843 core
  cycles, as with the RTL. The run in the layout's own clone was stopped
  for this one.

The macros have one Liberty view, read for WC and again for BC; OpenSTA warns
that the library already exists (STA-1140) on the second read, and whether
the BC corner then times the macros with that view was not checked.

Runs: lsn_part_sctl, driver-monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice controller (``lsn_part_sctl``: ``lsn_ctrl``, the lane-link
receiver, the per-group copies of the broadcast and of the hand-off control,
the slice clock gate) has 2,078 ports on about 3,500 cells. The first run
(``make pnr PART=lsn_part_sctl``, commit 5d3cc5c, ``CORE_UTILIZATION`` 40)
stopped at pin placement: ``PPL-0024``, 2,078 pins against 1,556 positions
on a die perimeter of 155.5 um, which asks for at least 199.5 um. The
partition's die is set by its pins, not by its cells: ``syn/pnr_parts.txt``
gives it ``CORE_UTILIZATION=20`` (about 220 um of perimeter), with that
reason on its line; the Makefile passes a partition's settings from that file
to the flow and ``syn/pnr_report.py`` adds them to the partition's source
hash (a partition without a line, such as the MAC group, keeps the hash of the
flow files alone, so ``f01024505fe0`` is unchanged).

``make pnr PART=lsn_part_sctl PNR_CORES=6`` on a clone of commit ca6d732
(source hash ``e42a880b140a``), started at 09:25 UTC on 2026-12-20, one
layout on a machine loaded by eight other jobs (the flow's scheduling group
at nice -10). Figures of the flow's logs and metrics:

* Synthesis (flat) 13 s: 3,468 cells, no macro.
* Floorplan: 3,688 standard cells, utilization 0.205, setup +451.3 ps at WC
  before placement, hold -61.5 ps before any repair.
* Global placement 3 min 53 s: 5,540 standard cells (the flow's buffering),
  setup +223.9 ps, hold -47.5 ps.
* Clock tree and repair 54 s: 202 endpoints with hold violations (20 ps
  margin), 389 hold buffers, 6,675 standard cells; setup +217.8 ps, hold
  +10.1 ps.
* Global route and repair 2 min 2 s: 3 endpoints below the margin, 3 hold
  buffers; 6,678 standard cells, setup +176.8 ps, hold +20.2 ps.
* Detailed route 13 min 5 s (peak 4.2 GB).
* The make target ended at 09:51 with exit status 0::

    pnr lsn_part_sctl dm src e42a880b140a: cells 3468, macros 0, util 29.4%,
    setup WC wns 222.3 ps tns 0.0 ps, hold BC ws 8.6 ps, setup BC wns 454.8 ps,
    hold WC ws 82.1 ps, drc 0, unrouted 0, time 0:25:43, peak 4.0 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations. Detailed routing took 11.6 ps of
  the 20 ps hold margin at BC (+20.2 ps after global routing, +8.6 ps
  routed), as in the MAC group's layout (12.8 ps).
* Netlist smoke test: ``make pnr-smoke PART=lsn_part_sctl`` in the
  layout's clone (commit ca6d732; both slice controllers the routed netlist
  with the ASAP7 cell models, no delays): TEST PASSED, the scoreboard and the
  Python path agreeing (4,634 bytes, output CRC 0x6caba7dd), busy 18,843 core
  cycles and every performance counter as with the RTL.

Runs: lsn_part_alloc, driver-monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The allocator partition (``lsn_part_alloc``: ``lsn_alloc`` with its lane
FIFOs, the lane senders to both slices, the allocator's idle flop), first
layout. ``make pnr PART=lsn_part_alloc PNR_CORES=5`` on a clone of commit
ca6d732 (source hash ``041e17e02114``; no line in ``syn/pnr_parts.txt``),
started at 09:55 UTC on 2026-12-20 beside eight other jobs (load average
about 26 on 8 cores; the flow's scheduling group at nice -10). The partition
alone before placement (``make synth-unit UNIT=lsn_part_alloc``, same
commit): 18,767 cells, core slack +718.5 ps. Figures of the flow's logs and
metrics:

* Synthesis (flat) 1 min 28 s: 19,111 cells, no macro.
* Floorplan: 19,228 standard cells, utilization 0.40, setup +499.7 ps at WC
  before placement, hold -61.5 ps before any repair.
* Global placement 2 min 15 s: setup +204.1 ps, hold -43.5 ps.
* Clock tree and repair 1 min 40 s: 88 endpoints with hold violations (20
  ps margin), 27 hold buffers, 20,037 standard cells; setup +187.6 ps, hold
  +15.2 ps.
* Global route and repair 7 min 39 s: one endpoint below the margin, one
  hold buffer; 20,038 standard cells, setup +145.0 ps, hold +20.5 ps.
* Detailed route 46 min 25 s (peak 7.1 GB), the violation count falling to
  554, 390, 12 and 0 in its last iterations.
* The make target ended at 11:03 with exit status 0::

    pnr lsn_part_alloc dm src 041e17e02114: cells 19111, macros 0, util 41.9%,
    setup WC wns 167.3 ps tns 0.0 ps, hold BC ws 15.5 ps, setup BC wns 455.7 ps,
    hold WC ws 83.8 ps, drc 0, unrouted 0, time 1:06:33, peak 7.2 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations.
* Netlist smoke test: ``make pnr-smoke PART=lsn_part_alloc`` in the
  layout's clone (commit ca6d732; the allocator the routed netlist with the
  ASAP7 cell models, no delays): TEST PASSED, the scoreboard and the Python
  path agreeing (4,634 bytes, output CRC 0x6caba7dd), busy 18,843 core
  cycles, as with the RTL.

Runs: lsn_part_penc, driver-monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder partition (``lsn_part_penc``: ``lsn_pre_out`` with the aligner,
the 16-pixel encoder and the word packer, behind the chunk link's receiving
skid buffer, and the word stream's sending skid buffer), first layout.
``make pnr PART=lsn_part_penc PNR_CORES=5`` on a clone of commit 58d05b8
with ``rtl/top/lsn_part_penc.v`` of commit 34ae796 (a comment naming the
chunk link's new sender, lsn_part_pact; source hash ``f84cb3bcd3a2``, the
landing tree's; no line in ``syn/pnr_parts.txt``), started at 11:07 UTC on
2026-12-20 beside other jobs (load average 12 to 29 on 8 cores; the flow's
scheduling group at nice -10). A first start on main's file (hash
``d2c76ca877fd``) was stopped after about a minute, when the comment change was
found in the branch to land. The partition alone before placement (``make
synth-unit UNIT=lsn_part_penc``, commit 92030f6, section Partitions alone
before placement): 21,007 cells, core +1,030.5 ps, +478.2 ps with the layout's
budgets. Figures of the flow's logs and metrics:

* Synthesis (flat) 1 min 15 s: 20,957 cells, no macro.
* Floorplan: 20,991 standard cells, utilization 0.40, setup +487.5 ps at WC
  before placement, hold -61.5 ps before any repair.
* Global placement 3 min 7 s: setup +308.2 ps, hold -45.3 ps.
* Clock tree and repair 1 min 59 s: 138 endpoints with hold violations (20
  ps margin), 51 hold buffers, 21,720 standard cells; setup +304.6 ps, hold
  +12.9 ps.
* Global route and repair 6 min 35 s: 4 endpoints below the margin, 4 hold
  buffers; 21,724 standard cells, setup +277.5 ps, hold +20.6 ps.
* Detailed route 1 h 2 min (peak 7.6 GB), the violation count falling to
  9,726, 2,201, 1,830, 58 and 0.
* The make target ended at 12:31 with exit status 0::

    pnr lsn_part_penc dm src f84cb3bcd3a2: cells 20957, macros 0, util 41.5%,
    setup WC wns 283.3 ps tns 0.0 ps, hold BC ws 16.2 ps, setup BC wns 453.1 ps,
    hold WC ws 75.7 ps, drc 0, unrouted 0, time 1:23:07, peak 7.8 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations.
* Netlist smoke test: ``make pnr-smoke PART=lsn_part_penc`` in the
  layout's clone (the encoder the routed netlist with the ASAP7 cell
  models, no delays): TEST PASSED, the scoreboard and the Python path
  agreeing (4,634 bytes, output CRC 0x6caba7dd), busy 18,843 core cycles,
  as with the RTL.

Runs: lsn_part_bus, driver-monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bus partition (``lsn_part_bus``: the bus halves of the AXI and APB
crossings with the AXI crossing's output skid buffers, the port registers,
the register block, the Q-channel and the safety unit; the only partition
with both clocks), third layout, of the present sources: the Q-channel's
accept waits for ``pin_pend`` (Q-channel page, Pin levels at the accept),
with the bounded wait for it and the enables ``pend_en`` of the pending
terms. ``make pnr PART=lsn_part_bus PNR_CFG=dm PNR_CORES=4`` on a clone of
commit e2425bb (source hash ``fecbb4dbfa56``, the present tree's), 11:29 to
13:42 UTC on 2026-12-21 beside simulations and a CI run (load average about
13 to 17 on 8 cores). A run of commit e738584, an earlier state of the
same mend, was stopped in global placement (11:10 to 11:22 UTC), before any
layout figure, when a review changed lsn_qch and lsn_safety; commits b412e43
and a380360 were timed by ``make synth-unit`` only (section Crossing bounds:
the bus partition). Figures of the flow's logs and metrics:

* Synthesis (flat): 31,962 cells, no macro.
* Floorplan 1 min 19 s; global placement 5 min 0 s: 35,159 standard cells,
  setup +355.8 ps, hold -68.7 ps before any repair.
* Clock tree and repair 2 min 26 s: 38,096 standard cells, setup +288.8 ps,
  hold -18.5 ps (repaired in the global route step).
* Global route and repair 14 min 54 s: 38,409 standard cells, setup +273.9
  ps, hold +19.9 ps.
* Detailed route 1 h 37 min, the violation count falling to 7,959, 641,
  337, 7, 5, 2, 2 and 0.
* The make target ended at 13:42 with exit status 0::

    pnr lsn_part_bus dm src fecbb4dbfa56: cells 31962, macros 0, util 44.9%,
    setup WC wns 292.0 ps tns 0.0 ps, hold BC ws 8.3 ps, setup BC wns 460.5 ps,
    hold WC ws 60.0 ps, drc 0, unrouted 0, crossings 395 core->bus 227
    bus->core ws 1576.0 ps, time 2:12:57, peak 11.7 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations. ``pnr_cdc.rpt`` (propagated
  clocks, the flow's parasitics): every crossing endpoint bounded by the
  2,000 ps maximum delay, core to bus 395 endpoints (worst slack +1,576.0
  ps at WC, +1,809.0 ps at BC), bus to core 227 (+1,581.7 ps at WC,
  +1,813.4 ps at BC), no violator.
* Netlist smoke test: ``make pnr-smoke PART=lsn_part_bus`` in the layout's
  clone (the routed netlist with the ASAP7 cell models, no delays): TEST
  PASSED, the scoreboard and the Python path agreeing (4,634 bytes, output
  CRC 0x6caba7dd), busy 18,867 core cycles, as with the RTL. With the same
  netlist in place, on the tree of commit 6c6492e (the same partition
  sources, the later benches; ``dv/tests/run_top.py --config dm --netlist``,
  outside the make targets, seed 1): ``top_qch_stop`` passed (15 cases,
  ``qactive`` one bus cycle after PSEL with the core clock stopped, PREADY
  10 to 11 bus cycles after PSEL) and ``top_qch_irq`` passed (91 stops, cases A and B 4 each and the two
  sweeps 29 and 54, every one with ``irq`` high for the whole stop).

Earlier sources (source hash ``3b93b9478308``, before the accept waited for
the pins), second layout: ``make pnr PART=lsn_part_bus PNR_CFG=dm
PNR_CORES=4`` on a clone of commit 109177a, 05:57 to 08:03 UTC on 2026-12-21
beside simulations and a CI run (load average 9 to 15 on 8 cores); a run
of commit f6d8899 (the same logic, comments since changed, so another
hash) was stopped in placement when the comments were corrected. Figures
of the flow's logs and metrics:

* Synthesis (flat): 31,834 cells, no macro.
* Floorplan 1 min 13 s; global placement 3 min 7 s: 34,975 standard cells,
  setup +351.3 ps, hold -70.0 ps before any repair.
* Clock tree and repair 3 min 1 s: 37,931 standard cells, setup +293.0 ps,
  hold -18.4 ps (repaired in the global route step).
* Global route and repair 12 min 52 s: 38,157 standard cells, setup +281.8
  ps, hold +20.2 ps.
* Detailed route 1 h 30 min (peak 12.2 GB), the violation count falling to
  7,604, 660, 390, 1 and 0.
* The make target ended at 08:03 with exit status 0::

    pnr lsn_part_bus dm src 3b93b9478308: cells 31834, macros 0, util 44.7%,
    setup WC wns 287.6 ps tns 0.0 ps, hold BC ws 8.9 ps, setup BC wns 458.8 ps,
    hold WC ws 56.2 ps, drc 0, unrouted 0, crossings 395 core->bus 227
    bus->core ws 1586.8 ps, time 2:02:41, peak 11.6 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations. ``pnr_cdc.rpt`` (propagated
  clocks, the flow's parasitics): every crossing endpoint bounded by the
  2,000 ps maximum delay, core to bus 395 endpoints (worst slack +1,586.8
  ps at WC, +1,814.8 ps at BC), bus to core 227 (+1,599.9 ps at WC,
  +1,819.2 ps at BC), no violator; ``qactive`` is not among them (its setup
  false paths).
* ``qactive`` on the routed design, read by hand outside the make target
  (OpenSTA on the run's ``6_final.odb``, ``6_final.sdc`` and
  ``6_final.spef`` with the slow-corner RVT libraries, propagated clocks):
  the core view +310.0 ps, the bus view +432.4 ps (from the APB crossing's
  activity flop through the NAND2, hold buffers and the port buffer, 307.4
  ps from its clock pin); hold +173.8 / +175.5 ps at that corner.
* Netlist smoke test: ``make pnr-smoke PART=lsn_part_bus`` in the layout's
  clone (the routed netlist with the ASAP7 cell models, no delays): TEST
  PASSED, the scoreboard and the Python path agreeing (4,634 bytes, output
  CRC 0x6caba7dd), busy 18,867 core cycles, as with the RTL; again with the
  bench of commit 7831030 (tb_top's gated core clock), the same command
  (``dv/tests/run_top.py --netlist``): the same figures. With the same
  netlist in place, ``top_qch_stop`` at driver-monitor (seed 1, the test's
  command with ``--netlist``, outside the make targets) passed: every case
  with ``qactive`` one bus cycle after PSEL with the core clock stopped,
  PREADY 10 to 11 bus cycles after PSEL.

Earlier sources (source hash ``4b7027ee4627``, before ``qactive`` took the
bus-domain flop), first layout: ``make pnr PART=lsn_part_bus PNR_CFG=dm
PNR_CORES=4`` on a clone of commit fb658e4 (its line in
``syn/pnr_parts.txt``: the layout constraints ``syn/lsn_part_bus.sdc`` with
the crossing bounds, and the crossing report ``syn/pnr_cdc.tcl``), 00:04 to
02:48 UTC on 2026-12-21 beside simulations and a CI run (load average 4 to
22 on 8 cores). Figures of the flow's logs and metrics:

* Synthesis (flat): 31,746 cells, no macro.
* Floorplan 1 min 15 s; global placement 4 min 24 s: 34,920 standard
  cells, setup +355.7 ps, hold -71.5 ps before any repair.
* Clock tree and repair 3 min 12 s: 38,425 standard cells, setup +297.0 ps,
  hold +20.0 ps (20 ps margin).
* Global route and repair 13 min 6 s: 38,445 standard cells, setup +271.1
  ps, hold +20.2 ps.
* Detailed route 2 h 6 min (peak 12.3 GB; its pin access alone about 38
  min), the violation count falling to 7,988, 651, 360, 2 and 0.
* The make target ended at 02:48 with exit status 0::

    pnr lsn_part_bus dm src 4b7027ee4627: cells 31746, macros 0, util 45.0%,
    setup WC wns 281.3 ps tns 0.0 ps, hold BC ws 12.2 ps, setup BC wns 451.0 ps,
    hold WC ws 55.3 ps, drc 0, unrouted 0, crossings 395 core->bus 227
    bus->core ws 1582.3 ps, time 2:41:25, peak 11.7 GB: MET

  ``pnr_signoff.rpt``: no setup or hold violator at either corner, 0
  unrouted nets; 0 router DRC violations. ``pnr_cdc.rpt`` (propagated
  clocks, the flow's parasitics): every crossing endpoint bounded by the
  2,000 ps maximum delay, core to bus 395 endpoints (worst slack +1,585.4
  ps at WC, +1,813.8 ps at BC), bus to core 227 (+1,582.3 ps at WC,
  +1,811.6 ps at BC), no violator.
* Netlist smoke test: the command of ``make pnr-smoke PART=lsn_part_bus``
  (``dv/tests/run_top.py --netlist``) on a clone of commit a6ea337 with the
  bench change of the next commit (tb_top's probe of the safety unit's
  error events left out with this netlist in place), the routed netlist of
  this run with the ASAP7 cell models, no delays: TEST PASSED, the
  scoreboard and the Python path agreeing (4,634 bytes, output CRC
  0x6caba7dd), busy 18,867 core cycles, as with the RTL of the same tree
  (top_3x3_directed@dm).

Not run
-------

* Driver-monitor whole-chip synthesis and timing (make synth-dm) of the
  present tree: a run on commit fefd538 (``SYNTH_HIERARCHICAL=1``, the
  landing RTL) started at 12:35 UTC on 2026-12-20 and was stopped at 13:12,
  unfinished (about 130 of about 380 kept modules mapped by ABC), so that it
  would not run past the session; the whole-chip figures are of commit
  a0c070f, before the pixel-memory and PRE cuts and the loader change.
* Front-camera synthesis and timing of the present tree (the run above read
  the tree before the partition wrappers).
* Flat synthesis (``SYNTH_HIERARCHICAL=0``) of either configuration.
* Layout of every partition other than the MAC group, the slice
  controller, the allocator, the encoder and the bus partition (section
  Layout, one run each).
* Whole-chip timing of ``lsn_npu`` with the crossing bounds and the port
  budgets of ``syn/lsn_npu.sdc``: only the black-box synthesis above.
* Timing with buffered reset and high-fanout nets: the OpenROAD
  ``repair_design`` on the unplaced netlist (tried once outside the make
  target) inserted no buffer, so no buffered pre-placement figure exists.
