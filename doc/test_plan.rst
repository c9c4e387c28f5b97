Test plan
=========

What is verified, how, and where. Every test is registered in a
``tests.txt`` file (``dv/unit/<unit>/`` or ``dv/tests/``) and run by
``make test`` through ``dv/run_tests.py``; ``python3 dv/run_tests.py --list``
prints the current set. A test is self-checking and runs on fixed seeds with
assertions on (Verilator ``--assert``, the bound checkers of ``dv/sva``).
Expected values come from the reference models or independent Python
implementations, never from the design: the SystemVerilog reference model
(``dv/model``), the Python golden path of the top-level cases
(``tests/cases``, NumPy, ``scipy.signal.correlate`` and ``zlib.crc32``) and
per-unit Python references written from the unit pages.

The column "status" says what exists now: *runs* (in the suite and passing
at the last full run), *fails* (in the suite, failing on the RTL named in
the section "Tests of the RAM, validation and DMA changes"; also listed in
the known-issues list), *written* (in the suite, not yet run against the
RTL it needs), *planned* (not written yet; also listed in the known-issues
list).

Levels
------

Common cells
  Randomized self-checking tests per cell against behavioural models: FIFO
  ordering and full/empty under random push/pop and both clock ratios for the
  asynchronous FIFO, SEC-DED exhaustive single-bit correction and double-bit
  detection, CRC-32 against ``zlib.crc32``, arbiter fairness and one-hot
  grants, RAM wrappers with MBIST raw access and scan hold.

Units
  One test bench per unit, written from the unit page independently of the
  RTL, with behavioural models of the neighbouring units,
  random back-pressure, error injection and reset under traffic where
  meaningful.

Top level
  The class-based environment (``dv/agents``, ``dv/env``, ``dv/tests``):
  APB agent, AXI memory agent (latency, back-pressure on every channel,
  out-of-order responses, SLVERR/DECERR and withheld responses by address
  range), constrained-random layer and chain sequences, the end-to-end
  scoreboard against the SystemVerilog reference model, covergroups, and
  directed cases checked by the Python golden path.

Features and corner cases
-------------------------

================================================  ===================================  =======
feature or corner case                            test(s)                              status
================================================  ===================================  =======
SV reference model vs Python golden path          ref_xcheck                           runs
synchronizers, reset synchronizer, clock gate     common_sync_*, common_rst_sync,      runs
                                                  common_clk_gate
async FIFO: order, full/empty, no bubble          common_async_fifo                    runs
sync FIFO, skid buffer, round-robin arbiter       common_sync_fifo, common_skid_buf,   runs
                                                  common_rr_arb
RAM wrappers, scan hold, MBIST raw access         common_ram_*                         runs
SEC-DED: every single and double error            common_secded, common_ram_*_ecc      runs
ECC RAM codeword-zero flag: rcode_nz / rd_nz      common_ram_1p_ecc (fc),              runs
with every read against the stored codeword;      kmem_kbank, kmem_kbank_halves
zero words with single and double injection;      (fc, dm)
MBIST all-zero and one-bit codewords read
functionally; both bank halves
CRC-32 against zlib.crc32, partial beats          common_crc32_w32/w64/w128            runs
APB and AXI crossings, one beat per bus cycle     common_apb_cdc, common_axi_cdc       runs
descriptor validation, every rule                 tb_seq_bad_desc (tb_seq_*: one       runs
                                                  bench, tb_seq, the case chosen by
                                                  +test=<case>)
descriptor region rules, both sides of 2^40:      tb_seq_end_in, tb_seq_end_kernel,    runs
input, kernel blob, output                        tb_seq_end_out (fc, dm)
layer and pass fields of descriptor chains        tb_seq_chain                         runs
job queue, doorbell while full                    tb_seq_jobq, tb_regs_access          runs
fence, abort, drain time-out, layer errors        tb_seq_fence, tb_seq_abort,          runs
                                                  tb_seq_drain_tmo, tb_seq_layer_err
abort in every cycle across a descriptor's        tb_seq_abort_load (fc, dm)           runs
fetch, load, copy and layer_start: a chain head
after another chain, the prefetched second
descriptor of a chain, WAITD after an OK layer
descriptor fetch error, descriptor parity         tb_seq_fetch_err, tb_seq_parity      runs
descriptor slot RAM: MBIST raw access, entry      tb_seq_mbist, tb_seq_parity          runs
layout, parity address {slot, word}               (fc, dm)
pass-done levels stale after pass_start           tb_seq_stale_done (fc, dm; run with  runs
                                                  the sequencer tests only, not yet
                                                  in a full run)
registers: reset values, access types, PSTRB      tb_regs_access, tb_regs_irq (one     runs
                                                  bench, tb_regs, the case chosen by
                                                  +test=<case>)
fault output within 16 cycles, each source        tb_safety_errors (the tb_safety_*    runs
                                                  tests: one bench, tb_safety, the
                                                  case chosen by +test=<case>)
injection, watchdog, performance counters         tb_safety_inject, _watchdog, _perf   runs
performance-counter snapshot at a low-half wrap   tb_safety_perf_wrap                  runs
Q-channel accept, deny, accept after chain        tb_qch_random, tb_seq_qch_hold       runs
qactive with ``clk`` stopped after an accept:     tb_qch_random (stopped-clock         runs
follows ``apb_active_bus`` with no clock edge,    phases; fc, dm)
no other output changes without ``clk``
qactive rules of lsn_qch_chk: ``a_qactive_work``  tb_qch_random (fc, dm); bound in     runs
and ``a_qactive_idle`` on ``clk``;                every top_* test
``a_qactive_bus`` (``apb_active_bus`` implies
``qactive``), deferred, without a clock
qactive high at every ``clk_bus`` edge from the   lsn_npu_qch_chk, bound in every      runs
cycle after an APB transfer's setup cycle         top_* test (not in the netlist
through its PREADY cycle, at lsn_npu's pins       smoke test)
Q-channel accept held by ``pin_pend``: a request  tb_qch_random (fc, dm; pin_pend      runs
with the work idle and ``pin_pend`` high held     driven by the bench)
pending with either CTRL.QCH_ACCEPT_AFTER_CHAIN
setting; accepts in ST_PEND delayed by it;
QACCEPTn falls only after a cycle with it low
deny of a pending request at the 16th cycle of    tb_qch_random (fc, dm; 20 of each    runs
its wait for the pins, counted since the chain    kind)
ended, in a row or interrupted by APB or
busy-unit cycles (with ``pin_pend`` high or low
in them); accepts after 15 cycles of it
register polling with ``pin_pend`` high: every    tb_qch_random (polling phases; fc,   runs
request pending, then denied within 40 cycles     dm; 10 requests)
pin_pend and wait rules of lsn_qch_chk:           tb_qch_random (fc, dm); bound in     runs
``a_accept_settled``,                             every top_* test
``a_pin_pend_holds_request``, ``a_pend_accept``,
``a_pend_pin_pend``, ``a_pend_wait_deny``,
``a_pend_wait_bound``
``irq_pend`` of the register block: per source    tb_regs_irq (fc, dm); the model's    runs
enabled, disabled and with ``irq`` high;          irq_pend in every tb_regs test
IRQ_STATUS and IRQ_ENABLE writes that do and do
not change ``irq``; ``a_irq_pend_event``,
``a_irq_pend_complete``
``fault_pend`` of enabled CE and UE events only,  tb_safety_errors,                    runs
``pend_en`` equal to ERR_ENABLE's CE and UE bits  tb_safety_watchdog (fc, dm); the
(byte lanes, write timing);                       model's fault_pend and pend_en in
``a_fault_pend_event``, ``a_fault_pend_cause``,   every tb_safety test
``a_fault_pend_levels``,
``a_fault_pend_pulses``, ``a_pend_en``
read DMA: order, 4 KB, IDs, errors, timeout       tb_rdma_* (one bench, tb_rdma,       runs
                                                  the case chosen by +test=<case>)
read DMA: stray R beats, RLAST early or missing   tb_rdma_protocol (fc, dm)            runs
read DMA: R utilization with 1, 2, 4 and 8        tb_rdma_util_groups (fc, dm)         runs
groups at 150-cycle latency, >= 90%
read DMA head-buffer RAM: SEC-DED, injection,     tb_rdma_hbr_ecc, tb_rdma_mbist       runs
address, MBIST raw access                         (fc, dm)
read DMA: flush, in_grp_done, kd_stop and a       tb_rdma_clr_flush, _clr_grp,         runs
kernel or group start 0 to 4 cycles after a       _clr_kstop, _clr_start (fc, dm)
grant or 0 to 4 cycles before a beat is taken,
reads outstanding, immediate restart
read DMA: clears at random points under AR        tb_rdma_clr_rand (fc, dm)            runs
back-pressure, immediate restart
read DMA: grants every third cycle with slots     tb_rdma_idreuse (fc, dm)             runs
freed and taken again, no ID reused while
outstanding
write DMA: bursts, WSTRB, bytes, CRC, bound       tb_wdma_* (one bench, tb_wdma,       runs
                                                  the case chosen by +test=<case>)
write DMA: stray B, no burst retired early        tb_wdma_protocol (fc, dm)            runs
write DMA: early B (before the AW or last W       tb_wdma_early_b (fc, dm)             runs
handshake), no burst retired early
unpacker: line alignment, groups, format errors   unpack_*                             runs
free-space stall, overflow, ring wrap             unpack_stall, unpack_ovf,            runs
                                                  unpack_wrap
pixel memory arbitration, ECC, MBIST              pixmem_* (one bench, tb_pixmem,      runs
                                                  the case chosen by +test=<case>)
tracker row starts, tail, resident input          trk_* (one bench, tb_trk, the case   runs
                                                  chosen by +test=<case>)
tracker lookup and tail latency (keep_row change  trk_* (trk_latency.svh, every cycle    runs
n: tail in n+5), tail_stable, no unbounded wait   of every tracker test)
tracker ``rd_busy`` against a model every cycle,  trk_busy (fc, dm); lsn_trk_chk in    runs
ECC events of reads a flush cancelled, each       every trk_* and top_* test
event in a cycle after one with ``rd_busy`` high
(``a_ev_busy``)
all-zero segments, rows and maps                  idp_zero_*, unpack_zero, pre_zero    runs
decoder catching the unpacker on a stripe         idp_slow_writer                      runs
IDP fetch look-ahead bound within the row length  idp_* and every top_* bench          runs
                                                  (lsn_idp_rowfsm_chk)
7x7 padding at all four borders                   idp_7x7_borders, ctrl_7x7_borders,   runs
                                                  top case pool7x7 (private bench)
pooling on odd sizes, floor and ceil              pre_pool_floor, pre_pool_ceil,       runs
                                                  ctrl_7x7_borders_ceil
PRE column buffers and chunk FIFO: SEC-DED,       pre_ecc_cb_ce, _cb_ue, _ck_ce,       runs
injection, addresses; MBIST of every              _ck_ue, pre_mbist (fc, dm)
PRE RAM, stored codewords
PRE pool-state RAMs: single and double errors     pre_pool_mb_ce, _mb_ue, _inj_ce,     runs
(MBIST), held and ONCE injection into pool-state  _inj_ue, _once_ce, _once_ue,
writes, no event for a forwarded read, addresses  pre_i8_pool_mb_ue_range,
0x140 + 32h + g, the event window; MBIST of both  pre_mbist (fc, dm)
halves, stored codewords
PRE pool-state forwarding: units of one group     pre_pool_fwd (fc, dm)                runs
one and two cycles apart at full hand-off rate,
G = 1, 2, 3 and 2C (INT8), flush under traffic
PRE errors in words of two RAMs in one cycle:     pre_ecc_order (fc, dm)               runs
a column-buffer and a pool-state word decoded
together give one event, the column buffer's
PRE ONCE injection into the hand-offs of every    pre_ecc_cb_two, pre_mbist_inj        runs
slice in one cycle; MBIST writes under an         (fc, dm)
injection request are not corrupted
PRE ONCE injection across the PRE-side            pre_side_once (fc, dm; bench of      runs
partitions: one write cycle (hand-offs of two     lsn_part_preside, tb_pre_side)
slices), none after; without ONCE every write
cycle
cluster reduction when Nout < M                   pre_k2/k4/k8, ctrl_cluster           runs
kernel load, placement, kernel CRC                kmem_loader*, kmem_kbank             runs
tap iteration, hand-off, credits, lockstep        ctrl_*, mac_*                        runs
unassigned slices discard every lane entry, one   ctrl_idle_slices (each slice behind  runs
a cycle, compute nothing; lane rate, no stall     its own lane link, as in the block)
3x3 layer end to end through lsn_npu              top_3x3_directed                     runs
random layers, back-pressure, error responses     top_random_s1, top_random_s2         runs
every possible bin of the layer covergroup        top_cover                            runs
chain of two layers                               top_chain2                           runs
abort with reads outstanding, immediate restart   top_abort_restart                    runs
abort one bus cycle later each time from the      top_abort_load (fc, dm)              runs
doorbell on, across the fetch, load and copy of
a chain's first descriptor; once mid-layer
top-level drain time-out, only reset leaves it    top_drain_tmo                        runs
top-level drain with a late answer, next job      top_drain_release                    runs
reset under traffic                               top_reset_traffic                    runs
MBIST port: one RAM per partition, read latency   top_mbist                            written
ONCE kernel-bank injection: one beat of slice 0   top_inj_once_kbank                   runs
in the array (MBIST scan of every written word)
ONCE parity injection: controller 0 only, idle    top_inj_once_par                     runs
and mid-layer; without ONCE every controller
PRE injection with ECC_INJECT rewritten during    top_inj_pre_rewrite_s1, _s2          runs
a layer, ONCE set and cleared over a held
request: output exact, CE only; after ONCE over
a held request one write cycle injected
resident input: later passes read no input; an    top_resident                         runs
input above the pixel memory is read every pass
datapath fault to fault output within 16 cycles   every top_* bench (lsn_npu_chk)      runs
unassigned slice pops its head in the same cycle  every top_* bench                    runs
                                                  (lsn_part_slice_chk, lsn_ctrl_chk)
at most one inj_done per ONCE request, slice 0    every top_* bench (lsn_npu_chk)      runs
ECC CE and UE of each RAM kind through lsn_npu    top_err_{pm,trk,rob,wbuf}_{ce,ue}    runs
PRE SEC-DED through lsn_npu                       top_err_pre_ce, top_err_pre_ue       runs
ONCE kernel-bank injection: slice 0 only          top_err_km_ce, top_err_km_ue         runs
parity: descriptor, controller, bias file         top_err_desc_par, _ctrl_par,         runs
                                                  _bias_par
format errors: padding bit, short stride          top_err_fmt_pad, _fmt_stride,        runs
                                                  _fmt_early
pixel-memory overflow at the top                  top_err_pm_ovf                       runs
zero IN_GROUP_STRIDE (every group region          top_err_zs_min, _max, _grp, _i8,     runs
empty): format error at IN_BASE, no watchdog;     _pass2 (fc, dm)
one and several groups, INT8, two passes; the
chain ends, then a good layer
five-layer 64x64 two-channel event-histogram      top_wl_evhist (fc, dm)               runs
classifier, sparse input, 5x5 first layer
36x36 face detector, four layers                  top_wl_face36 (fc, dm)               runs
mixed kernels 1x1 to 7x7, square and not, 16 to   top_wl_mixed (fc, dm)                runs
128 output maps, floor and ceil pooling
256 input maps in two groups, 256 output maps in  top_wl_vgg256 (fc)                   runs
two passes
512 input maps, 4,608-weight clusters (K = 2)     top_wl_vgg512 (fc)                   runs
3x3, 128 in, 128 out, 32x32 map                   top_wl_l3x3_128 (fc, dm)             runs
7x7 padding at all four borders, ceil pooling on  top_pool7x7 (fc, dm)                 runs
odd sizes, at the top
cluster reduction with Nout < M at the top        top_cluster (fc, dm)                 runs
decoder catching the unpacker on the last rows    top_slow_input (fc, dm)              runs
of a stripe, at the top (slow input region)
performance counters against the layer: MAC       every top_wl_*, top_pool7x7,         runs
products, zero-skip bounds, R and W beats, busy   top_cluster, top_slow_input,
cycles, kernel stall                              top_cnt_* (check_case.py)
output stall and column-barrier stall counters    top_cnt_write (fc, dm)               runs
zero-skip counter on zero rows and column runs,   top_cnt_zero (fc, dm)                runs
kernel stall at 150-cycle latency
watchdog fire mid-layer with reads outstanding,   top_watchdog (fc, dm)                runs
immediate restart
Q-channel: idle accept (both register choices),   top_qch (fc, dm)                     runs
qactive on APB, no AXI while accepted, exit,
deny while running, accept after the chain
Q-channel with ``clk_core`` stopped after the     top_qch_stop (fc, dm)                runs
accept, restarted only on qactive: an APB read,
an IRQ_ENABLE write and a DOORBELL while
stopped; ID, the written register and the chain
checked
pins final at a Q-channel accept                  every top_* bench (not the netlist   runs
(lsn_part_bus_qch_chk): nothing on its way to     smoke test)
``irq``, ``fault_ce`` or ``fault_ue`` in the
decision cycle, levels equal to their status at
the accept; no event and no pin change without a
register write while QACCEPTn is low
Q-channel with ``clk_core`` stopped at the edge   top_qch_irq (fc, dm)                 runs
that lowers QACCEPTn: ``irq`` and the fault
outputs constant and equal to IRQ_STATUS,
ERR_STATUS and FAULT_STATUS while stopped, for
chains ended by a data-burst B error and by
CTRL.ABORT (accept after the chain), and QREQn
swept from -16 to +8 core cycles across such a
chain's end with both settings
INT8 models: SV reference model vs Python golden  ref_xcheck (i8_* cases, INT8 sweep)  runs
path on INT8 layers (stream decode/encode, pad
byte, int8 products, saturation to [-128, 127])
INT8 3x3 layer end to end (32 maps, one pass)     top_i8_3x3 (fc, dm)                  runs
chain of three INT8 layers (INT8 streams between  top_i8_chain (fc, dm)                runs
layers, two passes, floor pooling, 1x1)
INT8 7x7 padding at all four borders, ceil and    top_i8_pool7x7 (fc, dm)              runs
floor pooling on odd sizes
INT8 cluster reduction, K = 2 with 2*M/K maps     top_i8_k2 (fc, dm)                   runs
INT8 cluster reduction, K = 8 with 2*M/K maps     top_i8_k8 (fc)                       runs
constrained-random INT8 chains, back-pressure,    top_i8_random_s1, top_i8_random_s2   runs
error responses
every possible INT8 mode bin (mode, INT8 crosses  top_i8_cover (fc, dm)                runs
with kernel height, pooling, K, NP above M/K)
INT8 stream errors at the top: non-zero pad byte  top_err_i8_padbyte, _padbit          runs
(its byte address), set padding bit
INT8 bit in a VERSION 0x01 descriptor:            top_err_i8_version                   runs
RSVD_CTRL, descriptor address and tag captured
================================================  ===================================  =======

Workloads and top-level corner cases
  The directed cases of ``tests/cases/gen_case.py`` run through the top level
  (``lsn_test_directed``) and are checked twice: by the scoreboard against the
  SystemVerilog model and by ``tests/cases/check_case.py`` (NumPy,
  ``scipy.signal.correlate``, ``zlib.crc32``) on the dump. Each prints its busy
  core cycles and MAC-active fraction (MAC-block products over M x busy
  cycles, loads included). K and NP come from ``lsn_case.redistribute``, the
  workload redistribution of the NullHop paper, section III-C and V-A: with
  fewer output maps than MAC blocks, K = M/NOUT (a power of two, at most C);
  with more, K = 1 and passes of M maps; a kernel larger than a bank raises K
  until it fits. SHIFT is chosen from the case's own sums so that the maps
  keep their information from layer to layer. The shapes:

  * top_wl_evhist, after RoshamboNet (NullHop, section V-C; the DVS
    integration paper, section IV): a 64x64 two-channel histogram of 2,000
    events around three centres (ON and OFF counts; 17% of the pixels
    non-zero), 5x5 to 16 maps, 3x3 to 32, 64 and 128 maps, each of the four
    with 2x2 pooling, and a 1x1 layer to 4 classes. Front-camera K = 8, 4, 2,
    1, 8; driver-monitor K = 2, 1, 1, 1, 2 with 1, 1, 2, 4, 1 passes. Full
    size of the reference input.
  * top_wl_face36, after the face detector (NullHop, section V-D): a 36x36
    one-channel event frame, 5x5 without padding to 16 maps, 3x3 to 16 and
    32 maps, three pooled layers, 1x1 to 2 outputs (2.6 MOp against the
    reference's 1.98). Full size.
  * top_wl_mixed: a chain of eight layers on a 16x16x8 input, kernels 1x1,
    3x5, 7x7 (pooled), 5x5, 1x7, 7x1, 4x6 and 2x2 (ceil pooling on an
    8x8 map with padding bottom and right), 16, 24, 32, 64, 128, 16, 32 and
    16 output maps.
  * top_wl_vgg256 (front-camera only: 2,304 weights per bank exceed the
    driver-monitor bank and K = 4 exceeds its two slices): 256 input maps in
    two groups of 128, 3x3, 256 output maps in two passes of 128, 50%
    density, on an 8x8 map instead of VGG19's 56x56 (simulation time: each
    pass is 74,000 broadcast cycles on 8x8).
  * top_wl_vgg512 (front-camera only): 512 input maps in four groups, 3x3,
    so 4,608 weights per output map, K = 2 (2,304 per bank), 64 maps per
    pass, 128 maps in two passes, 50% density, 8x8 map instead of VGG19's
    28x28 and 14x14 (simulation time, as above).
  * top_wl_l3x3_128: 3x3, 128 in, 128 out, 32x32 map at 25% density
    (front-camera K = 1, one pass; driver-monitor K = 2, 16 maps per pass,
    eight passes, the input re-streamed each pass). 25% rather than 50%
    density keeps the driver-monitor run (1.1 million broadcast cycles)
    within the time budget.
  * top_pool7x7 and top_cluster: the cases of the SystemVerilog/Python
    cross-check (ref_xcheck), also run through the top level.
  * top_slow_input: 3x3, 64 in, 16 out, 16x16, 50%; the AXI memory model
    answers reads of the input region only 4,000 bus cycles after their AR
    (8,000 on driver-monitor), at full rate once due, the kernel blob at the
    normal latency, so the input arrives at no more than 256 beats per
    latency and the row FSMs wait on the writer for the last row of each
    stripe; STALL_INPUT must be at least 30% of that arrival time (measured:
    21,793 of 31,181 busy cycles on front-camera). A run with the region
    holding RVALID low in 95% of its cycles instead showed why the case
    delays only the first beat: the memory model never interleaves bursts,
    so every kernel burst waited behind a slow input burst and the kernel
    load, not the input, held the layer (STALL_KERNEL 29,496 of 40,210,
    STALL_INPUT 5,051, below its bound).
  * top_cnt_write: 1x1, 3 in, 16 out, K = 8, dense positive input, WREADY in
    50% of the cycles: STALL_OUTPUT at least half of the difference between
    the write time and PRE's time for the output; STALL_BARRIER at least half
    of the write time of the output words that do not fit downstream of the
    barrier (the credited columns, PRE's chunk slots, encoder and pack, the
    word-stream skid buffers, the write DMA's buffers and the AXI W FIFO)
    less the lead slice's broadcast cycles (the case's comment gives the
    derivation); ZERO_SKIP zero.
  * top_cnt_zero: 3x3, 16 in, two passes, zero rows and a zero column band,
    150-cycle read latency: ZERO_SKIP within the bounds the stream implies.

  Counters (``lsn_case.chain_counters``; every directed case): the bench
  reads the nine PERF counters after the chain and writes them, with the AXI
  memory model's R and W handshake counts and the chain's bus cycles, into
  the dump. Checked, from the layers and the specification: MAC_ACTIVE
  exactly (16 per assigned slice, ceil(Np'/16) slices per lane, per non-zero
  pixel and valid tap, rows of the row pairs only); ZERO_SKIP between the
  largest number of (zero-segment run, line) pieces of a stripe's rows and
  the number of zero segments read (IDP page, Row FSM); WR_BEATS equal to the
  output beats plus one 16-byte write-back per layer and to the W handshakes
  seen; RD_BEATS equal to the R handshakes seen and at least the descriptors,
  blob and input once; STALL_KERNEL at least the read latency per pass; BUSY
  within 3% + 200 cycles of 1.25 x the bus cycles from the doorbell to the
  interrupt; every stall at most BUSY.

  top_watchdog (lsn_test_watchdog) and top_qch (lsn_test_qch) are described
  in their headers: the watchdog fires (WATCHDOG_LIMIT 2,000) on the held
  layer of the drain tests with one read response withheld, the drain ends
  when the read is answered, and the directed layer and a random chain run
  at once after it; the Q-channel test drives ``qreq_n`` from the bench
  (``lsn_tb_if``) through idle accept with both register choices, qactive on
  an APB read, a doorbell while accepted with no AXI request, the exit, a
  deny while a chain runs and an accept after the chain with a second head
  queued, every chain checked by the scoreboard. top_qch_stop
  (lsn_test_qch_stop) stops ``clk_core`` through tb_top's clock gate (enable
  ``lsn_tb_if.clk_core_en``, taken on the falling edge of the core clock
  source, so the gated clock stops and starts only while low; with the enable
  high, as in every other test, it is the source itself). Its model of the
  SoC's clock controller samples on the falling edge of ``clk_bus`` through
  two-flop synchronizers of its own, lowers ``qreq_n`` with the block idle
  (12 bus cycles without APB), stops the clock 3 core cycles after it sees
  QACCEPTn low, restarts it only when it sees ``qactive`` high, then raises
  ``qreq_n``. Cases: an APB read of ID (0x4C534E01, registers page), a write
  of IRQ_ENABLE (read back after the exit: bits 4:0) and a DOORBELL with
  JOB_HEAD written before the request (a 12x12 3x3 layer, checked by the
  scoreboard, LAST_STATUS OK), each with the setup cycle 4, 17, 60 and two
  seed-drawn (4 to 60) bus cycles after the stop. Checked in every case: the
  accept within 24 bus cycles and QDENY low; ``qactive`` low while stopped
  before PSEL and high within 2 bus cycles of PSEL with no core clock edge
  since the stop; PREADY within 24 bus cycles of PSEL (without it by 48 the
  test ends with TEST FAILED, below the APB interface checker's 64-cycle
  bound); no AR or AW while the clock is stopped (for the doorbell, none
  before QACCEPTn rises); QACCEPTn low until ``qreq_n`` rises and high within
  24 bus cycles after; ``qactive`` low within 8 core cycles of PREADY (read,
  write), or high until the doorbell's chain has ended and low within 40
  core cycles of its last B response (the test's own bound; no page gives a
  figure), never with a burst outstanding; STATUS.QCH_STATE run at the end.
  top_qch_irq (lsn_test_qch_irq) stops ``clk_core`` at the core edge that
  lowers QACCEPTn and checks ``irq``, ``fault_ce`` and ``fault_ue`` while
  it is stopped against IRQ_STATUS, ERR_STATUS and FAULT_STATUS read after
  the restart, in its cases A (data-burst B error), B (CTRL.ABORT) and C
  (QREQn swept across the chain's end with both settings); the Q-channel
  page (Verification) gives its model, cases and checks, and what it does
  not cover.

The slice-array bench (``dv/unit/ctrl``, every ``ctrl_`` test) runs C
``lsn_part_slice`` (the block's slice: ``lsn_part_sctl`` and eight
``lsn_part_macgrp``), each slice behind its own lane link (``lsn_bnd_lane_tx``
after ``lsn_alloc``, as in ``lsn_part_alloc``), with the boundary latencies of
the partitions page around the slices: one kernel-write copy register
(``lsn_part_kload``'s) before the slices, ``credit_ret`` with no stage, the
slice index put in front of the kernel-bank event address and used as the
parity address (the host side's combining), ``mac_active`` one cycle after
the broadcast and the kernel-bank ``inj_done`` two cycles after the injected
write (the partitions' output flops). The cases, the layers, the model and
its expected values are those the bench had on the slice module it used
before (which repeated the partitions' logic and was removed); the checks
are the same, with those latencies, and every case now also checks that the
lane links are idle at the end of a pass. Run on commit 78220c3 (``python3
dv/run_tests.py -k '^ctrl_'``, both configurations): 36 of 36 passed.

ctrl_idle_slices feeds each slice of the slice-array bench through its own
lane link (the partitions page's lane cells, as in the block), on
layers whose Np' leaves slices of a lane without a map (1x1 and 3x3, K = 1,
2 and, on front-camera, 4, passes with different Np'): every slice pops
every entry of its lane, an unassigned slice pops each valid head in the
cycle it appears with ``slice_active`` low and broadcasts, counts and
reports nothing, the assigned slices' hand-offs match the model, and on a
dense 1x1 stripe the lane moved 505 entries in 505 cycles after
``kl_pass_done`` (one per cycle) beside six (front-camera) or one
(driver-monitor) unassigned slices. top_inj_once_kbank checks ONCE
kernel-bank injection with an MBIST scan of every written kernel-bank word
against the SEC-DED code of the common cells page, on a K = C 1x1 layer
(slices written by consecutive kernel writes) and a K = 1 3x3 layer,
CE_COUNT against the model's reads of the corrupted word, and a per-slice
count of the partitions' events (``dv/tests/lsn_inj_probe.sv``, bound to every slice
partition). top_inj_once_par injects into an idle block and mid-layer.
top_resident records every AR: its resident three-pass layer read 64
(front-camera) and 128 (driver-monitor) input beats, one pass's worth,
against at least 180 and 360 for a run that re-streams; its two-pass layer
whose input exceeds the pixel memory read 65,826 and 16,596 beats, every
pass. These four tests were run with ``dv/run_tests.py -k
'ctrl_|top_inj_once|top_resident|top_cover' --timeout 3600`` (both
configurations, with the other ``ctrl_`` tests, top_cover and top_err_ctrl_par):
46 of 46 passed; top_cover hit every possible bin, pass_resident included.
Before the controllers' discard and slice 0's ONCE filter were in the RTL
(run on a copy of the tree then), ctrl_idle_slices failed in both
configurations (the lane stalled behind an unassigned slice's full
receiver), top_inj_once_par in both (every controller flipped its parity)
and top_inj_once_kbank on front-camera (slice 1's first kernel write also
took the request); on driver-monitor top_inj_once_kbank passed, as slice
1's first kernel write comes two 64-bit beats after slice 0's and the
cleared request arrives first.

top_inj_pre_rewrite_s1 and _s2 (``lsn_test_inj_pre_rewrite``; 8x8 3x3
layers of 8 to 16 input maps on slice 0, K = 1, Np' = 16) write ECC_INJECT
during a layer, as the registers page allows: SINGLE[PRE] with ONCE clear
before the layer, then every 0 to 30 bus cycles SINGLE[PRE] again, a third
of the writes with ONCE, never zero, with CE_COUNT and ERR_STATUS read in
between (scoreboard; CE_COUNT never falling and equal to the PRE_CE cycles
at the safety input; PRE_CE the only source; fault_ue never high). The exact
count: with SINGLE[PRE] held (ONCE clear) the layer stalls on a withheld
input burst and settles; ONCE is written over the held request and the
stream released; the next write cycle, one hand-off of slice 0 read by one
unit (PRE page, Injection), must be the only one injected: CE_COUNT one above
its stalled value at the end, SINGLE[PRE] cleared. With the filter models
of commit 42d8ab3, s1 fails in both configurations and s2 at driver-monitor
(not run at front-camera) at ``lsn_part_pcol_inj_chk`` ``a_pcol_req`` ("the
filter passes 01, the write-cycle model 00"): the filter models of
``lsn_part_pact_chk`` set their mask on every done, ``lsn_bnd_inj`` only on
a done with ``once`` high (safety page, Injection routing), as the models
now do. The other models of
the filter (tb_bnd_inj's, ``lsn_npu_chk``'s ONCE episodes,
``lsn_part_slice_chk``) set no mask on a done without once; tb_bnd_inj now
also sets once over held requests (a cell that masks on every done fails
it). Run on commit 9041b15: ``dv/run_tests.py -j 2 -k
'^(top_inj|top_err_pre|tb_bnd_inj|pre_side|top_err_.*_ce)'`` (both
configurations): 45 of 45 passed; corrected events from the stall to the
end 68 -> 69 and 50 -> 51 (front-camera), 72 -> 73 and 64 -> 65
(driver-monitor). The rest of the suite was not run.

The two drain rows are top-level tests of architecture section 9. The AXI
memory agent withholds, by address range, one read response (16 bytes at
three quarters of the input stream of a 3x3, 16x16, 16-in, 32-out layer) or
one B response (the first output burst); a software abort (CTRL.ABORT) or
the fault of the response time-out starts the drain. top_drain_tmo checks,
per the registers page and the sequencer page: the interrupt at DRAIN_LIMIT
core cycles after the abort write or after fault_ue (at most 40 cycles early
and 64 late), IRQ_STATUS, LAST_STATUS code DRAIN_TMO with the layer's tag,
LAST_DESC, no write-back, ERR_STATUS and ERR_FIRST for the fault, STATUS
with DRAIN_TIMEOUT and BUSY set and IDLE clear, no AR or AW from 100 bus
cycles after the flush on and no AXI handshake for 3,000 bus cycles, a
second abort that raises nothing and a doorbell that queues but does not
start; then reset, the reset values, and a directed layer checked by the
scoreboard. top_drain_release answers the withheld burst 3,000 bus cycles
after the abort (DRAIN_LIMIT 20,000): the block must still be draining
before the answer, then end with status ABORTED, clean idle and nothing
outstanding, and the next job (the directed layer, no reset) runs and is
checked. The look-ahead row: the row FSM checker parses every kept
pixel-memory answer with the stream format and asserts that the look-ahead
bound never exceeds the row length proven by the lines received (the true
row length once every segment is parsed), that no line past it is requested
and that a cursor's answers skip no line; a row is not checked past an
uncorrectable line. Both drain tests (both configurations), the idp unit
tests and top_3x3_directed (driver-monitor) were run with these checks on
their own, not in a full ``make test``. The checks were also run against
copies of the RTL with one fault put in each: the look-ahead bound one word
high per segment and the look-ahead fetch compare 8 words too wide (idp_3x3
and idp_g3 on front-camera and idp_rand1 on driver-monitor failed with both;
the logs read show the new assertions firing), the sequencer leaving the
drain-timeout state for idle and the drain limit doubled (top_drain_tmo on
driver-monitor failed).

The two abort-sweep rows check the sequencer page (Events) and the
descriptor page (Status codes) for an abort at every point of a descriptor's
fetch, load and copy. top_abort_load: a fresh one-layer chain A' runs before
each abort (scoreboard); chain B (one 3x3 layer) is kicked on a fixed phase
of the two clocks and CTRL.ABORT written k bus cycles after the doorbell
write, k = 0 .. max(60, B's last descriptor beat + 40) from a reference run
of B (memory latency 20; AR at 8 and last beat at 36 bus cycles on
front-camera, 8 and 44 on driver-monitor: k up to 76 and 84), and once 24
cycles after B's first kernel read. For every k: LAST_DESC B's head,
ABORTED, tag 0 or B's (never A's, B's for every k after the first that gives
it), totals zero without a kernel read or a write, no write-back,
IRQ_STATUS, ERR_STATUS, clean idle. tb_seq_abort_load does the same at the
unit's ports one core cycle at a time, each k with sw_abort and with
fault_abort (FAULT; fetch latency 12): the chain head (k up to 80 / 93), the
prefetched second descriptor of a chain (0 .. 57 / 62 cycles after the first
layer's end), and three aborts in WAITD of a second descriptor not yet
fetched (totals zero, not the first layer's). On the sequencer before its
change (commit d326fd9; the unit bench of a46c829 in an exported copy) both
failed in both configurations: LAST_DESC the previous descriptor with the
new tag at top level for k = 43, 44 (front-camera) and 51 .. 56
(driver-monitor), in the unit bench for 3 / 7 k of the head and of the
second descriptor, and the previous layer's totals for the three WAITD
aborts. On the merge with the sequencer change (commit 7dffabc; the unit
bench of a46c829), ``-j 2``: both passed in both configurations (simulation
20 s and 19 s at top level, about 1 s in the unit bench), as did every
tb_seq_* test (42 of 42, the abort sweep then without its fault_abort runs)
and top_abort_restart, top_chain2 and top_err_desc_par (6 of 6); the status
*runs* of the two rows means passed in these runs, not in a full
``make test``.

The sequencer, register block and safety unit tests are the cases of one
bench per unit (``tb_seq``, ``tb_regs`` and ``tb_safety`` in
``dv/unit/<unit>``), built once per configuration. A test's line in its
``tests.txt`` selects the case with ``+test=<case>``; the case's messages
and verdict carry the test's name (``TEST PASSED tb_seq_chain``). Each case
runs in an initial block of its own with its own seeding statement, its
always blocks act only when it is the selected case, and a missing or
unknown ``+test`` fails (TEST FAILED, exit status 1). The 36 runs of these
18 tests (``dv/run_tests.py -k 'tb_seq|tb_regs|tb_safety'``, both
configurations) were run on their own: 36 passed. On front-camera they were
also run against copies of the RTL with one fault each, and the case aimed
at failed each time: seq_busy low with one head queued
(tb_seq_chain_active), no fence before pass 0 (tb_seq_fence), no pass-done
blank and a blank one cycle longer (tb_seq_stale_done), no PSLVERR on a
doorbell while job_full (tb_regs_access), a clearing write winning over an
event in IRQ_STATUS (tb_regs_irq), ECC injection cleared without ONCE
(tb_safety_inject), a snapshot of the low count that includes the cycle's
input (tb_safety_perf). A snapshot of the high count without the carry of
the cycle before was not detected by tb_safety_perf; tb_safety_perf_wrap,
added after that run, detects it. The safety and register pages offer no way
to load a counter, and a low half takes up to 2^32 cycles to wrap, so the
bench deposits a preset into each counter's LO and HI registers (white-box)
and into the model count. Under random traffic planned in advance, every
counter's low half then wraps on the input of cycle W-1+d, d from -3 to +3,
around a write in cycle W of SNAPSHOT, SNAPSHOT and CLEAR, CLEAR, or ENABLE
off (for ENABLE off d up to 0 and zero inputs from W on, as the safety page
gives no cycle from which an input stops counting), with the high halves at
2^32-1 in part of the trials; the shadows are read against the model, and
the test fails when a (counter, d) case was not reached. The tb_safety_*
tests (10 runs, both configurations) were run on their own: 10 passed.
Against a copy of the RTL with that fault, tb_safety_perf_wrap failed on
both configurations and the other four safety cases passed. On front-camera
it also failed against eight other one-line faults of the counters, five of
which tb_safety_perf passed: the high shadow with the carry added twice, a
pending carry kept or added to HI over a CLEAR, and a pending carry dropped
or kept while disabled.

The rows on the Q-channel's answer to ``pin_pend``, ``irq_pend``,
``fault_pend`` and ``pend_en``, the tracker's ``rd_busy``, the pins at an
accept (``lsn_part_bus_qch_chk``) and top_qch_irq were run on commit dbd041a
(``dv/run_tests.py -j 3``, both configurations), on their own:
tb_qch_random, tb_regs_irq, tb_safety_errors, tb_safety_watchdog, trk_busy
and trk_ecc, 12 of 12 passed; top_qch, top_qch_stop and top_qch_irq, 6 of 6
passed, no assertion fired. tb_qch_random ended after 104,999 cycles (both
configurations) with 317 polling requests denied, the longest after 25
cycles. In top_qch_irq every stop of A, B and C had ``irq`` high (A and B 4
each; C 37 and 66 stops at front-camera, 29 and 54 at driver-monitor, with
the settings 0 and 1); with the setting 0 the requests from -16 to -7 core
cycles were denied and those from -6 on accepted (at driver-monitor -6 gave
both); no stop ended on ``qactive``. ``lsn_part_bus_qch_chk`` counted 111
and 91 accepts in top_qch_irq, 4 in top_qch and 15 in top_qch_stop at each
configuration. The status *runs* of these rows means passed in these runs,
not in a full ``make test``; the rest of the suite was not run, and none of
these runs was made against a copy of the RTL with a fault put in.

Tests of the RAM, validation and DMA changes
--------------------------------------------

Written from the descriptor, sequencer, read DMA, write DMA, PRE and IDP
pages (the versions committed with the RAM, validation and DMA changes),
independently of the RTL; expected values from ``dv/model/desc_ref.py``
and ``lsn_ref_desc.svh`` (region rules), the SEC-DED reference of the
common-cell tests (``dv/unit/common/secded_ref.svh``) and the pages'
address and layout tables.

Sequencer. ``tb_seq_end_in``, ``tb_seq_end_kernel`` and ``tb_seq_end_out``
run chains from ``tests/cases/seq/seq_end_<region>_<cfg>.txt``: a region
ending 16 bytes below 2^40 and exactly at 2^40 (valid, the layer runs) and
16 bytes past it (DESC_ERR, rule 37, 38 or 39); sizes that a check
truncating the size or the sum would pass (NGRP*IN_GROUP_STRIDE = 2^32 and
8*(2^32-16); NPASS*OUT_GROUP_STRIDE = 2^40, and about 2^42 with base 0; a
kernel blob of 64 passes), on both sides; the largest size at the top base;
zero strides at the top base and at 0 (valid). The generator's valid
descriptors now respect the region rules, so every vector file was
regenerated. ``tb_seq_mbist`` reads the descriptor slot RAM raw (idle
read-back; the page's entry layout of the descriptors fetched ahead of a
held layer, parity and flag entry included) and inverts one parity bit by
MBIST: the load reports ``{slot 2, word}``. ``tb_seq_parity`` and
``top_err_desc_par`` expect the ``{slot, word}`` parity address.

Write DMA. ``tb_wdma_early_b`` sends B responses for issued bursts whose
last W handshake has not happened (under traffic with W back-pressure, with
W held low on every issued burst and a write-back, and before the AW
handshake with AW held low): one ``berr_ev`` each with the burst's address
two cycles after the B, no ID reused, no ``wd_pass_done``, ``wd_idle`` or
``wb_done`` before the burst's own B, memory, byte count and CRC exact.

Read DMA. ``tb_rdma_util_groups`` measures R handshakes over the cycles from
the first AR to the last R at 190 core cycles (150 bus cycles) of latency
with the input consumer parsing rows group after group: the read DMA page's
loads (16 KB kernel, N groups of 64/N KB, rows of 16, 144/N and 256 beats)
and the 3x3 layer's initial load of 128 channels as N groups, N = 1, 2, 4
and 8; each must reach 90%. ``tb_rdma_hbr_ecc`` corrupts one head-buffer
RAM write (the injection raised after the last ROB write of a pass) and
checks the class, the ``0x800 + row`` address and the delivered data;
``tb_rdma_mbist`` reads the head-buffer RAM and the ROB raw, checks the
staged beats as their codewords and a flipped bit corrected on the
functional read.

PRE. ``pre_ecc_cb_ce``/``_cb_ue`` corrupt the first hand-off of a pass (row
pairs for the single error) and check one event per unit reading a
corrupted slice, its address ``{slice, 0, RAM 4r, word 0}`` and its cycle
window; ``pre_ecc_ck_ce``/``_ck_ue`` corrupt the first chunk of a pass
(address ``0x100``); ``pre_mbist`` writes and reads every PRE RAM by
identifier and field and reads the column buffers and bias banks after a
pass as the page's codewords. ``top_err_pre_ce``/``_ue`` raise PRE_CE and
PRE_UE through ``lsn_npu`` (a K = 2 layer whose lane 1 hands off first:
address 0x200) with the checks of the other top-level error tests;
``top_mbist`` also reads the descriptor slots, the head-buffer RAM and
PRE's RAMs.

MBIST bus copies (partitions page, MBIST bus copies: the pixel-memory,
column and PRE reduction partitions register their own copies of the
block's MBIST port). No test was written for them (their designer writes
none). Run on commit fe2404e (the copies) and d6dfe1d (the PRE-side bench's
file list), both configurations: the units with ``MB_NCP`` = 1, as their
benches drive them (``pixmem_*``, ``trk_*``, ``pre_mbist``,
``pre_i8_mbist``, ``pre_mbist_inj``: 20 of 20 passed), ``pre_side_once``
(``lsn_part_preside`` with the copies; its MBIST reads of both slices' set-0
column buffers reach copies 0 and 1 of each column partition: 2 of 2
passed) and ``top_mbist`` (every pixel-memory bank's copy, the tracker's,
copy 0 of the first and the last column partition and the chunk FIFO's
copy, read latency 4: 2 of 2 passed); ``make lint`` (fe2404e) and ``make
elab`` (d6dfe1d, every boundary check PASS in both configurations, the
input side's output bit counts as before the copies) passed. No
test reaches copies 2 and 3 of a
column partition (the set-1 RAMs), the pool state's copy through
``lsn_part_pred`` or the cell ``lsn_bnd_mbcp`` alone.

PRE pool state (``dv/unit/pre/tb_pre_pool.svh``, case ``pool_ecc``: pool
passes with row pairs in stripe 0, G = 1, 2 and 2C in INT8). In each pass the
slices hand column 0 only, whose units all write the state. ``pre_pool_mb_ce``
and ``_mb_ue`` read both halves of every group by MBIST (each a clean
codeword), invert one or two random bits in half 0, half 1 or both halves of
every group and let column 1 read them (no forwarding after the gap): one
event per group at ``0x140 + 32h + g`` (half 0 when both fail) inside the
window of column 1's units (decode in s7+LV, event two cycles later).
``pre_pool_inj_ce``/``_ue`` hold ``inj_ecc`` over column 0's G*R pool-state
writes: ``inj_ecc_done`` in exactly those cycles, the words stored
with code bit 0 (or bits 0 and 1) inverted, no event for the reads of column
0's second row (forwarded), G events from column 1. ``pre_pool_once_ce``/``_ue``
drop the request after its first write: the corrupted word is read only
forwarded and written again, so the pass has no event and exact words in both
classes. ``pre_i8_pool_mb_ue_range`` makes two pixels of an INT8 pool word
16384 or more; the uncorrected state reaches a chunk (the PRE page: such a
chunk may lie outside the INT8 range), and the bound checker must stay quiet
after the uncorrectable read. ``pre_pool_fwd`` runs pooled passes at
full hand-off rate and two G = 1 passes with random hand-off gaps (expected
words from ``pre_model.py``, cross-checked with ``dv/model/pre_ref.py``); from
the columns' ``credit_ret`` cycles (a column's units are issued in the GR
cycles before it) it counts how far apart the last unit of an even column and
the first of the next odd column were issued when G = 1, and needs at least
one read of the state written one cycle and one written two cycles before
(both forwarded).
Units of a column come g = 0..G-1 and, for each g, r = 0 then 1 (the PRE
page, Pool state), so a unit (g, 1) reads the state written one cycle before
(forwarded) for every G, INT8 with 2C groups included.
``pre_ecc_order`` inverts a bit of pool-state word 0 by MBIST after column 0,
then has columns 1 to c handed one per cycle with ``inj_ecc`` in column c's
hand-off cycle only, so that column 1's first unit (pool-state decode in
s7+LV) and a unit of column c issued LV+4 cycles later (column-buffer decode
in s3) decode in one cycle; the issue cycles are taken from the columns'
``credit_ret`` and the test fails if they miss. Expected: one PRE_CE for that
cycle, with the column buffer's address, no pool-state event. The chunk FIFO
is not part of that case.
``pre_side_once`` (``dv/unit/pre/tb_pre_side.sv``) runs ``lsn_part_preside``
with the kernel path idle on a K = 2 pooled layer whose two slices hand every
column in the same cycle: with ``inj_once`` and a request held over the pass,
one ``inj_done_pre``, the two events of column 0's units (lowest lane: slice
0) and, by MBIST, column 0's words of both slices corrupted and every later
buffer clean (single and double request, the second after the request was
seen low); without ``inj_once`` all 12 write cycles (4 hand-off cycles, 8
pool-state or chunk writes) are corrupted. Output words and bias parity are
not checked there (no kernel pass, no bias write).

Run on commit fa21d59 (the partitioned PRE of commit 7124e5e with the bound
checker of commit dd713f9 and these tests), ``python3 dv/run_tests.py -k
'^(tb_pre|pre_)'``, both configurations: 135 tests, all passed, among them the
12 that the PRE page's cut had changed (``pre_ecc_cb_ce``, ``_cb_ue``,
``pre_i8_ecc_cb_ce``, ``_cb_ue``, ``pre_mbist``, ``pre_i8_mbist``), every new
pool-state, order and partition case, and ``pre_rate@fc``, ``pre_i8_rate@fc``,
``pre_i8_rate256@fc`` at 8.000 words per cycle; ``pre_pool_fwd`` reached
cross-column distances of one and two cycles (driver-monitor 38 and 4,
front-camera 37 and 2). Before the checker change (commit b839672)
``pre_i8_pool_mb_ue_range`` failed in both configurations on ``a_int8_range``
and the other 133 passed. Not run: the top-level tests.

IDP. The IDP page adds no RAM (IDP_CE, IDP_UE, LSN_INJ_IDP and
LSN_MB_ID_IDP stay unused), so there is no IDP error test.
``idp_rate_g4`` and ``idp_rate_g8`` run the front-camera 3x3 target
layer's 128 channels as 4 and 8 groups against the 1/3 pixel per cycle the
IDP page gives for that layer.

What was run (scratch merges of this test branch with one designer branch
each, through ``dv/run_tests.py`` unless stated): against the write DMA and
sequencer commits b8d7598 and 8f0bcaf, every ``tb_wdma_*`` (22 runs) and
``tb_seq_*`` (32 runs, the new cases included) passed; against main
(291d078) ``tb_wdma_early_b`` failed in both configurations (an early B
freed the ID, which the next AW reused), ``tb_seq_end_*`` and
``tb_seq_bad_desc`` failed (a region past 2^40 started its layer), and
``tb_rdma_util_groups`` failed (front-camera: 93.5% with one group of the
3x3 layer's load, 57.3%, 30.4% and 9.7% with 2, 4 and 8; of the read DMA
page's loads N = 2 with L = 72 and 256, N = 4 with L = 36 and 256 and
N = 8 at every L below 90%). ``idp_rate``, ``idp_rate_g4`` and
``idp_rate_g8`` passed on main (front-camera: 2.906, 2.393 and 1.748
pixels per cycle on the writer-ahead run). Against the PRE commit 2e84dd3
every ``pre_*`` test passed in both configurations (61 runs, the five new
cases included; front-camera cb_ce: 6 PRE_CE events for three corrupted
groups of two rows, cb_ue 4 PRE_UE, ck_ce and ck_ue one event at 0x100),
after two bench faults found in the first run were fixed (the uncorrectable
cases compared the words of their pass; three MBIST addresses drawn
negative). Against the read DMA commit 0bdec5b ``tb_rdma_util_groups``
passed on front-camera: 92.7% to 96.4% over the read DMA page's twelve
loads and 93.5% to 94.6% over the 3x3 layer's four (against main: 9.7% to
94.6%), ``tb_rdma_util_groups``, ``tb_rdma_mbist``, ``tb_rdma_hbr_ecc`` and
``tb_rdma_ecc`` passed in both configurations and the ten earlier
``tb_rdma_*`` cases on front-camera (the other nine on driver-monitor were
not run); ``tb_rdma_hbr_ecc`` after two bench faults were fixed (it waited
for the event with the consumer stalled, and a double-error beat may be
delivered in the cycle of its event). Each of its six injections was
reported at the head-buffer row of beat 61 of its group, 0x800 + 256*g +
61. Against the IDP commit c918491 all 72 ``idp_*`` runs passed (both
configurations, rate_g4 and rate_g8 included): 2.850 and 2.737 pixels per cycle with 4 groups, 2.761 and 2.611
with 8 (main: 2.393 and 2.204, 1.748 and 1.593).

Top level, front-camera, on the merge of this branch with the sequencer and
PRE commits 5344c15 and 2e84dd3 (``dv/tests/run_top.py``, one bench build):
``top_err_pre_ce`` passed (ERR_STATUS only PRE_CE, ERR_FIRST source 21 with
the layer's tag, ERR_FIRST_ADDR 0x200, CE_COUNT 1, fault output 3 cycles
after the event at the safety input, the following good layer checked), as
did ``top_err_pre_ue`` (PRE_UE, 0x200, FAULT) and ``top_err_desc_par``
(DESC_PAR at 0x20, slot 1, word 0). ``top_mbist`` failed only on the read
DMA's head-buffer RAM (identifier 0x0C read zero): that merge holds no read
DMA change; the descriptor slot RAM and PRE's RAMs read back. The first run
of ``top_err_pre_ce`` had failed on the bench: ``lsn_tb_if`` carried only 21
error-source bits, so the probe saw no PRE_CE event; it carries all 25 now.
Not run: the top-level tests in driver-monitor, ``top_mbist`` with the read
DMA commit, and the other top-level tests on the merged tree.

Tests of the kernel path of the next release
--------------------------------------------

Written from the descriptor page (INT8 and compressed weights, Validation),
the kernel memory page (INT8 and compressed blobs, lsn_kmem_loader), the read
DMA page (Kernel client) and the sequencer page (Kernel passes and next-pass
prefetch), independently of the RTL. Expected values: ``dv/model/desc_ref.py``
(VERSION 0x02 fields and rules, layer and pass buses, kernel-pass commands),
``dv/unit/kmem/kload_ref.py`` with the encoder ``tests/cases/lsn_wcomp.py``
(loader writes, CRC, part ends, format errors), the SystemVerilog model
(``lsn_ref_kernel``: dense INT16, dense INT8 and compressed blobs, the format
checks) and the Python golden path for the directed top-level cases.

================================================  ===================================  =======
feature or corner case                            test(s)                              status
================================================  ===================================  =======
VERSION 0x02 validation: a chain per rule and     tb_seq_bad_v2 (fc, dm)               runs
variant (reserved masks per version,
KBYTES_ZERO, NP_LANES with and without INT8,
KBYTES_REGION, VERSION 0x01 descriptors using
INT8, WCOMP, KERNEL_BYTES or OUT_CFG bit 17)
LC_INT8, LC_WCOMP, LC_KBYTES, 8-bit NP-1, INT8    tb_seq_chain_v2 (fc, dm)             runs
pass sizes, PC_KHALF, kernel-pass commands
KBYTES_REGION on both sides of 2^40; dense KBLOB  tb_seq_end_kbytes (fc, dm)           runs
past 2^40 valid in VERSION 0x02
kernel passes and prefetch: loader model of the   tb_seq_kpass (fc, dm)                runs
done levels, prefetch timing and half, WCOMP
region from kl_kend, abort during a prefetch
INT8 dense blob placement, K = 1..C, Np' to 2M/K  kmem_kload_int8 (fc, dm)             runs
WCOMP expansion at 0/25/50/100% weight density,   kmem_kload_wcomp (fc, dm)            runs
odd chunk count, stale beats, kd_stop, kl_kend,
KERNEL_CRC of the parts
prefetch into the other half, done levels over    kmem_kload_pf (fc, dm)               runs
pass_start before, during, after the load
format errors PADB, PADV, PADW, PAST (dense       kmem_kload_err (fc, dm)              runs
INT16, dense INT8, compressed, KERNEL_BYTES not
a multiple of 16), SHORT, with addresses
expansion rate: one chunk per cycle out, one      kmem_kload_rate (fc, dm)             runs
beat per cycle in
multi-pass layers without prefetch whose kernel   kmem_kload_nopf (fc, dm)             runs
needs more than half a bank (the top_kpath_nopf
shape, dense then compressed; INT8, K = 2, an
odd chunk count, 7x7 with K = C): bank addresses
past half a bank, kl_kend and CRC pass by pass
overrun of a compressed part: the last part       kmem_kload_ovr (fc, dm)              runs
(PAST at KERNEL_BYTES rounded down), an earlier
part (the shifted parse's first failing check)
a flush or a layer_start in every cycle of a      kmem_kload_abort (fc, dm)            runs
load (INT16 pairs, INT16 halves, INT8, dense
INT16 and INT8; no gap and random gaps): writes
a prefix, none after, idle the next cycle, the
same layer then exact
a stall of the stream (1, 2, 5 cycles) before     kmem_kload_stall (fc, dm)            runs
every beat of a part, compressed at
0/25/50/100%, dense: writes, CRC, kl_kend, done
level, cycles within the rate bound plus the
stall
each format error (PADB, PADV, PADW, PAST, PAST   kmem_kload_errstall,                 runs
with KERNEL_BYTES not a multiple of 16, SHORT)    kmem_kload_shortstall (fc, dm)
with the stream idle, offered or taken in the
failing cycle n: address, no write from n+2, no
beat taken from n+1
kd_stop with 0..3 beats of the region still       kmem_kload_stop (fc, dm)             runs
arriving, the next kernel pass 1..6 cycles after
the done level, stale beats after it
expander structure: every step kind at every      kmem_kload_struct (fc, dm)           runs
buffer offset, every gather input of every
output, INT8 pair lengths 1..9 x 1..9, padding
of 0..7 words (bins counted from the parts)
the kernel-loader partition lsn_part_kload: the   kmem_part_kload_* (fc, dm)           runs
cases above and the compressed, prefetch, error
and rate cases through its skid buffer, slice
copies, output flops and clear windows; bound
checker lsn_part_kload_chk
bias file answering requests while the loader     kmem_part_kload_bias (fc, dm)        runs
writes the other bank or another group of the
same bank (INT16 and INT8, dense and compressed)
read DMA kernel passes: kp_start regions,         tb_rdma_kstream (fc, dm)             runs
kd_stop, kd_gen, dropped regions, flush
compressed weights at 0/25/50/100% density, INT8  top_wcomp_d0, _d25, _d50, _d100,     runs
compressed weights, all-zero kernel               top_wcomp_i8, top_kzero (fc, dm)
multi-pass layers with and without prefetch       top_kpass_pf, top_kpass_nopf,        runs
                                                  top_kpath_pf, top_kpath_nopf
the layers of top_kpath_nopf as a directed        top_kpass_nopf_grp (dm)              runs
chain: dense, then compressed reading two input
groups; kernel more than half a bank
random compressed chains (INT8 and INT16, every   top_kpath_rand_s1, _s2 (fc, dm)      runs
density, prefetch eligible or not)
abort during a prefetch, immediate restart        top_kpath_abort_pf (fc, dm)          runs
format errors through lsn_npu with capture        top_kfmt_padb, _padv, _padw, _past,  runs
                                                  _short (fc, dm)
overrun of the last compressed part through       top_kfmt_ovr (fc, dm)                runs
lsn_npu: PAST, capture, no watchdog, next layer
compressed load: <= 40% of the dense bytes and    top_perf_kernel (fc, make perf)      runs
<= 45% of the dense load's cycles; MAC-active
>= 90% on a two-pass layer with prefetch
================================================  ===================================  =======

The kernel-loader cases drive the records of ``tb_kmem_loader.sv`` (layer with
INT8, WCOMP, KERNEL_BYTES and KERNEL_BASE; command cycles with ``pass_start``
and/or ``kp_start``; kernel streams offered beat by beat with ``kd_gen``,
dropped at ``kd_stop`` or a format error) and compare the log in
``kload_ref.py``: the writes of each kernel pass in order (slice, enables,
address, ``kw_half``, data; biases with ``bias_bank``), the bank image by the
placement rule, the beats of the part taken, ``kd_stop`` after a part that
ends before its region, ``kl_kend`` at each part's end, zlib.crc32 of the
parts, ``kl_pass_done`` cycle by cycle from the commands and the ends of the
loads, ``kf_ev`` once with its address, and for the rate case the load cycles
against max(chunks, beats) plus a latency allowance of 32 cycles. The
top-level tests observe the loader through ``dv/tests/lsn_kload_probe.sv``
(kernel-pass starts alone or with their pass, last writes, beats taken) for
the prefetch checks and the load-cycle figure; every result comes from the
scoreboard and the Python golden path.

What was run (on the integration tree ``int`` 6de691a with this branch's
tests, commit be4964b, ``dv/run_tests.py -j 2``; front-camera and
driver-monitor for the unit tests, front-camera for the top level):

* Unit: every ``kmem_*``, ``tb_seq_*`` and ``tb_rdma_kstream`` run, 64 runs:
  63 passed. ``tb_rdma_kstream@dm`` failed on the read DMA's bound checker
  (``a_kd_stable``): a ``kp_start`` that drops a region whose beat was offered
  and not taken, which the read DMA page allows (no kernel beat from the
  ``kp_start`` until the clear); the checker change is a designer commit not
  in that tree. On a merge of this branch with the kernel-path, validation and
  environment branches of 18:00 the 88 ``kmem_``, ``tb_seq_`` and ``tb_rdma_``
  runs gave the same verdicts. The compressed-load rate case measured the
  pairs of the expander: 2,336 INT16 chunks in 1,184 write steps and 2,508
  cycles at 100% weight density (2,480 beats), 1,189 cycles at 0%.
* Top level, front-camera: top_wcomp_d50, top_wcomp_i8, top_kzero and
  top_kfmt_past passed (both checks for the directed cases). Every
  compressed layer with more than one pass (and every format error but
  PAST) ended on the skid-buffer checker at the kernel stream's partition
  boundary (``u_part_host.u_kd_skid`` or ``u_part_pre.u_kd_skid``,
  ``a_in_hold``: valid or data changed before ready): top_wcomp_d0, _d25,
  _d100, top_kpass_pf, top_kpass_nopf, top_kpath_rand_s1, _s2, top_kpath_pf,
  top_kpath_nopf, top_kfmt_padb, _padv, _padw, _short. Next-pass prefetch is
  built but off at the top of that tree (``lsn_host_engines`` PREFETCH = 0):
  top_kpath_abort_pf found no prefetch to abort, and top_perf_kernel failed
  its prefetch check. Its figures: MAC-active 91.39% over the two-pass
  layer from the first product to the last (no prefetch; target at least
  90%), compressed load 89,984 of the dense blob's 295,424 bytes read
  (30.46%, target at most 40%) in 11,493 core cycles against the dense
  load's 26,886 (42.75%, target at most 45%).
* Not run: the top-level tests in driver-monitor (a run was started at the
  end of the session), and every top-level test with prefetch on.

Run on this branch at commit df8c8c1 (``dv/run_tests.py -j 2``, not a full
run; the RTL of main at 2f2af17):

* kmem_kload_nopf, kmem_kload_ovr, kmem_kload_err: passed on both
  configurations. kmem_kload_nopf loads the shape of top_kpath_nopf on
  front-camera (two 332,288-byte compressed parts after a dense layer of
  the same shape) with every write, ``kl_kend`` and the CRC as the model
  gives them, so that test's fault was not the loader's: the memory builder
  of the top-level environment placed the dense layer's 1,180,672-byte blob
  over its own input and output regions (pass 1 then read pass 0's output as
  its kernel part); the builder now starts the map regions past the room of
  the chain's blobs. Every ``kmem_*`` test (26 runs) also passed on a copy of
  the tree with the kernel loader of the overrun-check commit ceb73bc.
* Top level, driver-monitor: top_kpass_nopf_grp, top_kfmt_ovr,
  top_cnt_write and top_kpath_rand with seeds 1 to 6 passed, every
  kernel-path cover bin hit on every seed (top_kpath_rand_s3 to _s6 through
  ``dv/tests/run_top.py --seed N``, not registered).
* Top level, front-camera: top_kpath_nopf (with the builder's new layout),
  top_kfmt_ovr, top_cnt_write (STALL_BARRIER 478 against the derived bound
  of 324) and top_kpath_rand with seeds 1 to 4 passed, no kernel-path cover
  bin missed on any seed (seeds 3 and 4 through ``dv/tests/run_top.py``).

Tests of the read DMA cut
-------------------------

Written from the partitions page (section Read DMA: request side, response
side and staging side: hazards and what a test must see) and the read DMA
page, in the unit bench ``tb_rdma`` (ports of ``lsn_rdma`` only).

* Clears after a grant (``tb_rdma_clr_flush``, ``_clr_grp``,
  ``_clr_kstop``, ``_clr_start``). The grant is internal; the read DMA page
  places it two cycles before the burst's first AR cycle (grant register,
  allocation, AR buffer) when AR is always ready. Each case runs a fixed
  scenario once from reset (a 16 KB kernel region, three input groups of
  4 KB, a descriptor fetch while they stream; memory latency 60 or 190
  cycles, R whole bursts in the order they fall due, every client ready, the
  input consumer parsing rows of 16 beats), so the run is a function of the
  stimulus alone, and takes its grants from the AR log. For target grants
  of the cleared client (an early one, the first grant of a reused ID, the
  reused ID granted soonest after its previous burst completed, the middle
  one and the last one) it repeats the scenario from reset with the clear
  in cycle G + d: flush (d = 0..4, then pass_start with a new kernel region
  two cycles later, before the dropped bursts have drained); in_grp_done of
  the granted group (d = 0..4, then pass_start one cycle later); kd_stop
  (d = 0..4, then kp_start of a new region one cycle later); kp_start with
  the kernel stream starting in G + d (d = 0..5); pass_start with the
  granted group starting in G + d (d = 0..4). A grant comes right after a
  slot's last beat was read, when its client may have no beat in the read
  pipeline, so each case also takes target beats of the first run (the
  tenth and the middle beat taken by the cleared client) and puts the clear
  from four cycles before the beat up to the beat's own cycle, while beats
  of the client are in the read pipeline, the staging region and the output
  FIFO. For flush, in_grp_done and kd_stop each beat target runs with the
  immediate restart and with the restart twelve cycles later: a beat of the
  cleared client that reaches an output FIFO after the clear is offered
  then, where the clear of a restart right after would drop it unseen. A
  replay whose ARs up to the clear differ from the first run's fails. Checked by the harness: no AR of
  a cleared region in the three cycles after the clear took effect, at most
  two before it (allocated before it), none of their beats delivered (data
  against the memory image, order, ``in_end``, ``kd_last``, ``kd_gen``); no
  client beat from two cycles after a flush; ``in_avail`` of a stopped group
  low from the next cycle until its restart; the restart exact; ``rd_idle``
  at the end of every run (every slot free, the dropped ones included).
* ``tb_rdma_clr_rand``: 80 passes under random knobs (AR ready 40 to 100%,
  latency 1 to 190 cycles, R gaps and interleaving, client ready 30 to
  100%, ``in_sel`` switching, 1 to 8 groups), each with one to three clears
  at random cycles: flush (the pass restarted on the same regions once AR
  has been seen idle, at least two cycles after the flush), in_grp_done of
  a running group, kd_stop (kp_start of a new region one to five cycles
  later) or kp_start of a new region. With AR back-pressure the AR buffer
  may still hold two bursts allocated before a clear: an AR of a cleared
  region after the clear is accepted only while AR has been presented in
  every cycle since the clear and among the first two ARs taken since it;
  none of their beats may be delivered. Required: every kind of clear
  happened.
* ``tb_rdma_idreuse``: 500 passes back to back (the next ``pass_start`` as
  soon as the previous pass is delivered), 1 to 8 groups of one to three
  16-byte units at random offsets (short bursts, some split at a window),
  kernel regions of one to four units, descriptor fetches, latency 1 to 6
  cycles (1 to 20 with AR ready 70% in the second phase), R interleaved.
  Checked: no AR with an outstanding ID (memory model, and ``a_ar_id_unique``
  of ``lsn_rdma_chk``), the burst rule, the data; required: at least 300 ARs
  three cycles after the previous one and at least 100 ARs of an ID that
  completed its previous burst at most eight cycles before.
* Bound checkers of the slot policy and the staging regions, bound to
  ``lsn_rdma_policy`` and ``lsn_rdma_stage`` (present before and after the
  cut, so they run on both and at the top level):
  ``lsn_rdma_policy_chk`` keeps each slot ID's state from the allocations
  and the free mask (pending until the mask shows it taken, taken until it
  shows it free) and asserts that no pending or taken ID is allocated, that
  the mask shows an allocation within two cycles and that the mask the
  arbiter searches when it grants shows no pending ID free; it keeps its
  own count of each group's requested beats (``len + 1`` at each
  allocation, less the lease returns, zero at the group's clear) and asserts
  that a group allocates only with 16 beats of lease free, that the count
  stays within the 256-beat lease, that no lease return comes with nothing
  requested, and that the policy's lease register is the lease less the
  count. ``lsn_rdma_stage_chk`` asserts that no beat is written into a
  staging region holding 256 beats, that a region holds at most 256, that
  the read scheduler reads only staged beats and that a lease return follows
  each read by one cycle. The designer's checkers of the three sides
  (``lsn_rdma_req_chk``, ``_rsp_chk``, ``_stg_chk``) run beside them.

What was run (``dv/run_tests.py -j 2 -k '^tb_rdma'``, both configurations):

* The bench of commit 952a956 (20 cases): on the read DMA before the cut
  (main c074cbe RTL with this bench and the two checkers) 40 of 40 passed;
  on the cut (the RTL of commit 1e2341d, the ``rtl/`` and ``dv/`` trees of 952a956)
  40 of 40 passed; on the integration tree ``int`` 31986f8 (the same read
  DMA RTL) 40 of 40 passed. ``tb_rdma_clr_rand`` made 32 flushes, 32
  in_grp_done, 37 kd_stop and 43 kp_start clears on front-camera (7 ARs of
  dropped bursts), 42, 39, 38 and 40 on driver-monitor (5).
* ``tb_rdma_clr_flush``, ``_clr_grp`` and ``_clr_kstop`` with the later
  restart of the beat targets (run in scratch copies of the tree in the
  build folder, both configurations): 6 of 6 passed on the cut and 6 of 6
  before the cut (main c074cbe RTL). The rest of the suite was not run
  again with them (its files are unchanged).
* The bench of commit 3421e79 (19 cases, the clear cases with grant targets
  only): 38 of 38 passed before the cut (main 3bccac0 RTL) and on the cut.
* Read utilization (``tb_rdma_util_groups``, ``tb_rdma_util``), identical
  before and after the cut, figure for figure: front-camera 92.7% to 96.1%
  over N = 1, 2, 4, 8 and the row lengths (lowest N = 1, L = 144), 94.1% to
  94.6% for the 3x3 layer's initial load; driver-monitor 96.8% to 98.2%,
  94.6% to 97.4%; one group and the kernel 96.2% (front-camera) and 98.1%
  (driver-monitor).
* The AR sequence (cycle, ID, address, length) of the same stimulus on both
  (a comparison of ``+verbose`` logs in the build folder, not a test):
  identical for tb_rdma_stream, _restream, _starve, _errors, _util_groups,
  _clr_grp and _clr_kstop on both configurations; tb_rdma_flush and
  tb_rdma_kstream agree up to their first wait on ``rd_idle``, which rises
  one cycle later after the cut, and diverge after it (random stimulus drawn
  in other cycles).
* Faults put into scratch copies of the cut RTL (driver-monitor, not
  registered as mutants): the free mask one flop later at the request side
  fails every case at ``a_pick_mask_current`` and, with assertions off, at
  the memory model's ID check (an ID reused while outstanding); the
  allocation's cancel removed fails the four clear cases at the side checkers'
  ``a_al_no_clr`` / ``a_no_alloc_in_flush`` and, with assertions off, at
  the harness's AR-after-clear check, while tb_rdma_idreuse, _stream and
  _util_groups pass (no clear fell on an allocation cycle in them:
  ``a_al_no_clr`` did not fire).
* A fault that lets a beat of a cleared client through the ROB's delivery
  (its generation compare removed, scratch copy of the cut, driver-monitor):
  ``tb_rdma_clr_grp`` and ``_clr_start`` fail (``a_ret_owed`` of the policy
  checker, a lease return for a beat never requested; with assertions off,
  a stale group beat delivered), ``tb_rdma_clr_rand`` fails (a stale kernel
  beat delivered) and ``tb_rdma_kstream`` fails; ``tb_rdma_clr_flush`` and
  ``_clr_kstop`` of commit 952a956 passed: the stale kernel beat enters the
  kernel output FIFO one cycle after the clear, and the immediate restart's
  own clear (the kernel start two cycles after the stop) drops it before it
  is offered. With the later restart of the beat targets both fail (a
  kernel beat beyond the expected stream), with and without assertions.
* Top level (``dv/tests/run_top.py`` binds every ``dv/sva`` checker, these
  two included): top_3x3_directed and top_abort_restart on driver-monitor
  passed on commit 1e2341d with these checkers (a scratch export of
  that tree in the build folder, ``dv/run_tests.py`` through the top-level
  slot). No other top-level test was run with them.

Tests of the IDP-control cut
----------------------------

The input side's pixel-memory partition is cut into ``lsn_part_pmem`` and
``lsn_part_idp`` (partitions page, section Input side, IDP-control
partition). The checkers and tests below are written from that subsection,
the Row FSM and Unpacker boundaries of the same section, the IDP page
(Pipeline, stage MG; Row FSM; Errors) and the unpacker page (Interfaces:
``trk_wr_valid``, writer position); of the RTL only the port lists of
``lsn_part_idp`` and ``lsn_part_input`` and the field layout of the pixel
FIFO's write port (``{eor, eoc, pix[1:0], chan1, chan0, value1, value0}``)
were read, to bind them.

Bound checkers (in every top-level build, ``dv/tests/run_top.py`` takes
every ``dv/sva/lsn_*_chk.sv``):

* ``lsn_bnd_px_chk``, bound to ``lsn_part_idp``: the row FSMs' entry links
  into the pixel FIFOs, the pops returned to the row FSMs and the pixel bus
  to the allocator. A shadow occupancy per FIFO (entries written, the
  merge's pops) never reaches past ``LSN_BND_PX_DEPTH`` on a write and a pop
  takes only an entry written before; a shadow of each row FSM's credit
  count (entries sent, pops not yet returned) never passes the FIFO's depth;
  a returned pop only for an entry sent; every returned pop is the merge's
  pop of the cycle before. Clear: the window of two cycles from the
  partition's flush or pass start drops entries sent in it; no bundle on the
  bus in the two cycles after it; a pass start with an entry of the last
  pass not yet on the bus fails. Bus: payload held until ready, every bundle
  with pixels or ``px_eoc``, ``px_eos`` only with ``px_eoc``. Scoreboard:
  each row FSM's entries are queued in send order with the stripe and
  column they belong to (counted from the FSM's own ``eoc`` and ``eor``
  markers); every pixel on the bus must be the next entry of the row FSM
  its ``px_row`` names, of the stripe and column on the bus, all of that
  entry's pixels in the same bundle (in either slot order), at most two row
  FSMs and one entry per FSM in a bundle; a bundle with ``px_eoc`` only when
  every used row FSM has ended the column (``eoc``, or ``eor`` for it and
  every later column; the last column only by ``eor``) and none of its
  pixels of the column is left; ``px_eos`` exactly on the last column;
  ``eoc`` without ``eor`` on the last column is an error. Cover properties:
  a FIFO full (``LSN_BND_PX_DEPTH`` entries), a row FSM without credit, a
  push and a pop of one non-empty FIFO in one cycle, bus back-pressure, a
  flush with entries in flight.
* ``lsn_bnd_idp_chk``, bound to ``lsn_part_input`` (it sees both ends of
  every link of the cut; the control copies and tracker writes at both
  partitions through their instances' ports): both partitions see flush, pass start and
  ``layer_cfg`` in the same cycle and every tracker write; a shadow of the
  write queue (entries pushed, lines written seen as ``wq_credit`` one cycle
  later, cleared by flush, a streamed pass start and ``wq_err``) holds at
  most ``LSN_BND_WQ_DEPTH`` lines and returns no credit without a line;
  ``wq_busy`` is high in every cycle in which the queue holds a line and is
  exactly the queue's not-empty level or push of the cycle before (not in
  the cycle after a clear); ``inp_idle`` is never high while the queue holds
  a line or held one in the cycle before; the writer position moves to a
  pair (y, g) with y < H only after the tracker write of (y, g) reached
  ``lsn_part_idp`` in an earlier cycle since the last restart;
  ``idp_pass_done`` only after ``unp_pass_done`` was high in the cycle
  before, and low two and three cycles after the partition's pass start or
  flush. It counts, and reports at the end of a run, the cycles in which the
  queue holds a line while ``unp_idle`` is high (the case the ``wq_busy``
  flop is for) and the flushes that come with lines queued; these are not
  cover properties, since the runs below reach the first never and the
  second once (known-issues page).

Not checked by simulation: that each crossing leaves a flop (``make elab``'s
boundary check does that); the fixed priority of the merge between row FSMs
(the IDP page leaves the order within a column free, so the scoreboard
accepts any order of row FSMs within a column and any slot order within an
entry).

================================================  ===================================  =======
feature or corner case                            test(s)                              status
================================================  ===================================  =======
pixel FIFO credits, occupancy, pops, pop return,  top_* benches (lsn_bnd_px_chk)       runs
clear window, merge order against the row FSMs'
entries
write-queue busy and idle, writer position after  top_* benches (lsn_bnd_idp_chk)      runs
its tracker write, pass done across the cut
back-pressure at the allocator from slow slices   top_px_backpressure (fc, dm)         runs
(dense 7x7, K = 1) and a slow write channel
(WREADY 25%): FIFOs full, bus held
zero rows and column runs of single groups at     top_px_grp_zero (fc, dm),            runs
the group switch (3 groups of 16; 8 groups of 2   top_px_grp8_zero (fc, dm)
with row pairs and an undecoded last row)
flush mid-stripe with entries in flight across    top_px_flush (fc, dm)                runs
the cut, then an immediate new layer; twice
tracker and bank MBIST at LSN_MBIST_RD_LAT        top_mbist                            runs
tracker and pixel-memory ECC injection, events    top_err_trk_ce, _trk_ue, _pm_ce,     runs
and addresses                                     _pm_ue
pass done and residency after an abort and an     top_abort_restart, top_resident,     runs
immediate restart                                 top_px_flush
================================================  ===================================  =======

Existing tests and what they already covered (read in ``dv/tests/tests.txt``
and the table above, then counted by the checkers in the runs below):
back-pressure at the allocator occurs in every dense layer (top_3x3_directed
on driver-monitor: 16,291 cycles with the pixel bus held and 17,420 with a
pixel FIFO full, 1,926 bundles) and the slices are held by the write side in
top_cnt_write (not run here); zero rows and column runs are in top_cnt_zero
(one group) and several groups in top_wl_vgg256 and top_wl_vgg512 (random
data, no zero rows), none with zero rows at a group switch, hence
top_px_grp_zero and top_px_grp8_zero; flushes with entries in flight across
the cut come in top_abort_restart (two in each configuration), in most
top_err_* tests (one each) and in top_random_s2, but at no chosen point in a
stripe and with no new layer checked right after each, hence top_px_flush
(the probe ``lsn_px_probe`` sees the boundary's ports only and decides
when to abort: in stripe 2 and stripe 9, four bundles in, 25 entries in
flight, every pixel FIFO of the five row FSMs full).

Run on the tree of commit 737eb0b (the cut, commit f16b659, with these
checkers and tests), ``LSN_TOP_JOBS=2``; the rest of the top-level suite was
not run with these checkers, and the status *runs* below means passed in
these runs:

* ``python3 dv/run_tests.py -k
  '^top_(3x3_directed|random_s[12]|i8_3x3|err_.*|abort_.*|resident|mbist|px_.*)@dm$'
  -j 2``: 33 of 33 passed (one step before 737eb0b: the two counters of
  ``lsn_bnd_idp_chk`` were cover properties then and the push-and-pop count
  of ``lsn_bnd_px_chk`` did not exist; no assertion differs).
* The same filter with ``@fc$``: 33 of 33 passed on 737eb0b itself.
* ``-k '^top_(3x3_directed|px_.*)@dm$'`` again on commit 4bc51b0 (the
  checkers as committed): 5 of 5 passed.
* Counts of the checkers over these runs: a pixel FIFO full (so a row FSM
  without credit) in every run with pixels; pixel bus held (top_px_backpressure:
  81,289 of 86,148 busy cycles on driver-monitor, 78,558 of 83,387 on
  front-camera); push and pop of one non-empty FIFO in one cycle (counted on
  front-camera: 89 in top_3x3_directed, 6,616 in top_px_flush); flushes with
  entries in flight: 2 in top_px_flush, top_abort_restart; a queued line
  while ``unp_idle`` is high: none; a flush with lines queued: one
  (top_abort_restart@fc).
* Cycle counts across the cut: top_3x3_directed@dm took 18,843 busy core
  cycles (15,084 bus cycles from the doorbell to the interrupt) on the
  tree before the cut (commit ca6d732 with ``lsn_bnd_px_chk`` bound to the
  former ``lsn_part_pmem``, which also passed) and after it: the same. No
  other test was run on the tree before the cut.
* top_px_backpressure: 86,148 busy core cycles on driver-monitor (83,387 on
  front-camera); top_px_grp_zero 14,023 (6,358); top_px_grp8_zero 3,798
  (3,032; on front-camera the pixel bus was never held in this layer).

Planted faults. Each fault was planted in a scratch copy of the tree of
commit 737eb0b outside the repository (never committed), behind a plusarg of
that copy (``+fault_fNN``), so that one driver-monitor build of the copy
runs each fault alone; the copy's run without a plusarg passed
top_3x3_directed. Each fault ran with the tests named, with
``+verilator+error+limit+40`` so that every assertion that fires in the run
is reported, not only the first:

=====  ====================================  ======================  ==============================
fault  planted (one line)                    test(s)                 checks that fired (count)
=====  ====================================  ======================  ==============================
F01    row FSM credit: ``committed <=``      top_px_backpressure     a_credit (12), a_fifo_depth
       ``PXD`` instead of ``<`` (one entry                           (11) of lsn_bnd_px_chk;
       more than the FIFO holds)                                     lsn_idp_rowfsm_chk a_px_credit
                                                                     (13), a_wr_hold (4)
F02    pops returned unregistered            top_3x3_directed        a_pop_lat (20),
       (``f_ent_pop = ent_pop``)                                     a_pop_ret_nonempty (20)
F03    merge also pops empty FIFOs of used   top_3x3_directed        a_pop_nonempty (22),
       row FSMs                                                      a_pop_ret_nonempty (18)
F04    pixel FIFO drops a fifth entry (acts  top_px_backpressure     a_bus_pixels (26),
       as four deep)                                                 a_bus_order (10), a_bus_lost
                                                                     (4)
F05    pixel FIFO clear window one cycle     top_px_flush,           none (not caught)
       (``fifo_clr = clr``)                  top_abort_restart,
                                             top_err_pm_ue,
                                             _trk_ue, _fmt_pad,
                                             _pm_ovf
F06    merge's skid buffer not cleared       top_px_flush            a_clr_bus_empty (4),
                                                                     a_bus_sent (4)
F07    column barrier removed (entries of    top_3x3_directed        a_bus_order (40, the limit)
       FSMs that ended the column taken)
F08    slot 3's channel from the other       top_3x3_directed        a_bus_pixels (40)
       entry
F09    column end without row FSM 0          top_3x3_directed        a_bus_pixels (27), a_bus_order
                                                                     (6), a_bus_lost (5), a_bus_eoc
                                                                     (2)
F10    ``wq_busy`` without the push of the   top_3x3_directed        a_wq_busy_exact (20),
       cycle before                                                  a_wq_busy_held (20)
F11    ``inp_idle`` ignores ``wq_busy``      top_3x3_directed,       none (not caught)
                                             top_px_grp8_zero
F12    ``idp_pass_done`` without             top_px_grp8_zero        none (not caught)
       ``unp_pass_done``
F13    writer position moves without its     top_3x3_directed,       a_wpos_after_trk (2; 8)
       tracker entry counted                 top_px_grp_zero
F14    ``idp_pass_done`` held across a pass  top_px_flush            a_done_and (38), a_done_clr
       start                                                         (2)
=====  ====================================  ======================  ==============================

Every assertion group of the two checkers fired on a fault: credits and
occupancy (F01), pops and their return latency (F02, F03), the clear window
on the bus (F06), the merge-order scoreboard (F04, F07, F08, F09), the write
queue's busy level (F10), the writer position (F13) and pass done (F14).
With the raised error limit a run goes on after an assertion and the bench
still prints its pass line (F06, F13: the runner saw exit 0); in the
suite's runs Verilator stops at the first assertion and the test fails, as
F06 did in a first round with the default limit. Not caught, listed on the
known-issues page: F05 (no test sends an entry in the second cycle of the
clear window), F11 (no test has a line queued while the unpacker reports
idle), F12 (in no test does the IDP control finish a pass before the
unpacker's last line, so the AND with ``unp_pass_done`` is never needed). The
first round of the same copy used one-digit names, and ``+fault_f1``
also matched ``+fault_f10`` to ``+fault_f14`` (``$test$plusargs`` matches a
prefix); its F01 to F09 results agree with the table, its F10 to F14 runs
are not counted.

Partition boundary cells
------------------------

Unit tests of the boundary cells of the partitions page (``dv/unit/bnd``),
written from that page's sections "Clear windows", "Group stream", "Lane
links", "Events, injection, performance and MBIST" and "Boundary cell
ports", with the cells' port lists only. The bound checkers
``lsn_bnd_grp_chk`` and ``lsn_bnd_lane_chk`` (one module per link, bound to
both of its cells) keep shadow credit counters and receiver occupancies from
the ports and the clear windows; the group and lane benches also check that
credits at the sender, the link, the receiver FIFO and the returning credit
add up to the depth outside the clear windows. The group and lane tests
share one bench, ``tb_bnd`` (one build per configuration), the case chosen
by ``+test=<case>``; the bench of the other link stays in reset during a
run. tb_bnd_clr and tb_bnd_inj have benches of their own.

================================================  ===================================  =======
feature or corner case                            test(s)                              status
================================================  ===================================  =======
group stream: per-group order, data, in_end       tb_bnd_grp (fc, dm)                  runs
group end by in_grp_done, early or after in_end   tb_bnd_grp (fc, dm)                  runs
parsed group first, rsv_grp, in_grp_done          tb_bnd_grp (fc, dm)                  runs
group credits within 0..DEPTH, conservation       tb_bnd_grp, tb_bnd_grp_flush         runs
group flush mid-stream: host T, input side T+1    tb_bnd_grp_flush (fc, dm)            runs
idle and full credits after flush, then traffic   tb_bnd_grp_flush (fc, dm)            runs
group stream reset under traffic                  tb_bnd_grp_flush (fc, dm)            runs
group stream one beat per cycle, one group        tb_bnd_grp_rate (fc, dm)             runs
lane links: slice s gets lane s mod K in order    tb_bnd_lane (fc, dm)                 runs
K = 1, 2, 4, 8 up to C; sl_pop zero for s >= K    tb_bnd_lane (fc, dm)                 runs
lane flush, idle, reset under traffic             tb_bnd_lane (fc, dm)                 runs
lane links one entry per cycle, K = C and K = 1   tb_bnd_lane_rate (fc, dm)            runs
clear window length, back-to-back pulses, reset   tb_bnd_clr                           runs
injection request masking, with and without       tb_bnd_inj                           runs
once, and once set over a held request
================================================  ===================================  =======

These tests were run on their own with the shared bench
(``dv/run_tests.py -k '^(trk_|pixmem_|tb_bnd)'``, both configurations,
with the pixel-memory and tracker unit tests): 12 of 12 passed; the rest of
the suite was not run with them. Measured rates: group stream 500 beats in
500 cycles (1.0000 beats per cycle, required 0.98) in both configurations;
lane links 1.0000 entries per cycle for the slowest slice with K = C and
with K = 1 in both configurations. Not checked: round-robin fairness
between groups other than the parsed one (only that some group is picked
whenever one is eligible and that no stream stalls for 400 cycles).
Formal proofs (``make formal``, the formal page) cover the arbiter, the
synchronous FIFO, the skid buffer, the slice controller's credit counter and
the pulse synchronizer; the same properties run as bound SVA in the
formal_* simulations.

Kernel loader under aborts and stalls, and its partition
--------------------------------------------------------

Written from the kernel memory page (lsn_kmem_loader: kernel passes, done
levels, beats taken, ``kd_stop``; Format errors; Compressed path: Word
buffer, H's copy, X's structure, Rates), the partitions page (PRE side,
Clear windows, Kernel-write bus) and the PRE page (Bias file), with the
loader model ``dv/unit/kmem/kload_ref.py`` and the encoder
``tests/cases/lsn_wcomp.py``; none of them reads the RTL. The cases drive
``tb_kmem_loader.sv``, which also builds as a bench of the kernel-loader
partition (``+define+LSN_TB_PART``, ``run_kmem.py --part``):

* ``kload_abort``: for each kind of load (compressed INT16 whose segments
  pair, compressed INT16 in halves with an odd chunk count, compressed INT8,
  dense INT16 and dense INT8), a flush and a ``layer_start`` in every cycle
  from the cycle after ``kp_start`` to past the end of the model's load
  bound, with no gap and with random gaps: the writes up to the abort are a
  prefix of the part's writes, none after it, no done level, ``kd_stop`` or
  ``kf_ev`` after it, ``kl_idle`` high in the three cycles after it, and the
  same layer then loads exactly. The checker requires, per kind, runs that
  cut the load in its middle.
* ``kload_stall``: ``kd_valid`` low for 1, 2 or 5 cycles before every beat
  of a part, for the five kinds and compressed parts at 0% and 100% weight
  density (at 0% the expander's writes set the rate and the loader
  back-pressures the stream): every run checked as a normal load and its
  cycles within the rate bound plus the stall.
* ``kload_errstall`` and ``kload_shortstall`` (SHORT of a compressed part):
  each format error with a stall of 1 to 32 cycles before each beat of a
  window around the failing byte. The bench traces ``kd_valid`` and
  ``kd_ready``; for the cycle n in which the check fails (``kf_ev`` - 4) the
  checker requires runs with the stream idle and with a beat offered (the
  padding checks and SHORT of a compressed part), idle (PAST with the region
  ended), the last beat offered and not taken (PAST with KERNEL_BYTES not a
  multiple of 16) or taken (SHORT of a dense part, which ends on its last
  beat); in every run the address, no write from n+2 and no beat of the
  region taken from n+1 until the flush.
* ``kload_stop``: after each compressed part but the last, 0 to 3 beats of
  the region still offered after the part's end, the next kernel pass 1, 2,
  3 or 6 cycles after ``kl_pass_done``, then 0 or 2 beats of the stopped
  region with the old generation.
* ``kload_struct``: compressed parts whose maps are chosen so that every
  step kind (INT16 pair, halves h = 0 and h = 1, INT8 segment, bias, padding
  of 0 to 7 words) occurs at every buffer offset ``hp`` mod 32, every gather
  output i takes every input ``pa(i)`` = 0..i (INT16 whole segment, both
  halves, both INT8 segments of a pair) and INT8 pair candidates have every
  pair of lengths 1..9; the bins are counted from the parts by the page's
  parse rules, and the test fails if one is not reached.
* ``kmem_part_kload_*``: the compressed, prefetch, error and rate cases and
  the five cases above through lsn_part_kload (its receiving skid buffer,
  the slice copies, the output flops; a flush as ``kd_clr`` in cycle T and
  the partition's flush in T+1, the sender withdrawing its beat from T+1).
  The log is of the loader's frame one cycle later, so the same timing
  rules are checked. ``kload_bias`` (partition only): bias requests in about
  7 cycles of 10 (random groups among those written, random counts) while
  next-pass prefetch writes the other bias bank (INT16 with Np' = M, INT8
  with Np' = 2M, dense and compressed) and while a pass of at most 16 maps
  writes group 0 of the bank read; every answer, LEAD = LV + 4 cycles after
  its request, compared with the biases written before the RAM read (LEAD -
  2 cycles after the request), and no bias parity event.
* Bound checkers: ``lsn_part_kload_chk`` (the kernel beat held until taken
  except from ``kd_clr``, at most one slice copy a cycle and only of its
  slice, every slice's done copy equal to ``kl_pass_done``, no write of the
  running pass after its done level, no write while the partition reports
  idle, single ``kd_stop`` and ``kf_ev`` pulses) and ``lsn_kmem_wexp_chk``
  (a beat written only with room, at most 32 words buffered, the write
  pointer at a beat slot, a step only with its words buffered, padding of at
  most 7 words, a single ``ex_done``, nothing left after a clear).

What was run (``dv/run_tests.py -j 2``, both configurations):

* On main at c074cbe (the expander before the kernel-loader cut): every
  ``kmem_*`` test and ``pre_side_once`` passed (28 runs) before the new
  tests; the new loader tests all passed but ``kmem_kload_shortstall``
  (below).
* With the kernel-loader cut merged (a147743, the smaller expander): every
  ``kmem_*`` test passed but ``kmem_kload_shortstall`` (below). With the cut
  and the loader fix (3b38730) merged, at 8ed949f with
  ``lsn_kmem_wexp_chk``: every ``kmem_*`` test (the 29 of
  ``dv/unit/kmem/tests.txt`` on both configurations) and ``pre_side_once``
  passed, 60 of 60. ``kmem_kload_rate`` kept its bound with the figures of
  the expander before the cut (front-camera: 2,336 INT16 chunks in 1,184
  write steps, 1,189 cycles at 0% weight density and 2,508 at 100% against
  bounds of 1,216 and 2,547; INT8 613 and 1,348 cycles); through the
  partition one cycle more (1,190 at 0%). ``kmem_part_kload_bias`` compared
  21,579 bias entries in 2,548 answers on front-camera (420 answers while the
  other bank was written, 26 while another group of the same bank was), 13,016
  in 1,546 on driver-monitor (225 and 28). ``kmem_part_kload_abort`` cut a
  load in its middle in 114 to 320 runs per kind of load (driver-monitor).
* Top level with ``lsn_part_kload_chk`` and ``lsn_kmem_wexp_chk`` bound
  (they are compiled into every top-level bench): ``top_wcomp_d25``,
  ``top_kpath_abort_pf``, ``top_kpath_pf``, ``top_kpath_rand_s1``,
  ``top_kfmt_padw`` and ``top_kfmt_short`` passed on driver-monitor on
  8ed949f with ``lsn_kmem_wexp_chk`` (the sources of the commit that adds
  it); no other top-level test was run with them, and none on
  front-camera.
* The same stimuli of the 13 loader cases (``kload_int8`` .. ``kload_struct``)
  on the expander of c074cbe and on that of a147743, both configurations:
  the bench logs (every write with its data, every beat handshake, the done
  level, ``kd_stop``, ``kf_ev``, ``kl_kend``, the CRC and, for the error
  cases, the stream trace) are identical cycle for cycle (a comparison of
  the two designs on these stimuli, not a proof of equivalence).
* ``kmem_kload_shortstall`` (fc, dm) failed on main and on a147743: SHORT
  of a compressed part failed its check in cycle n, but the loader entered
  DONE in n+1 (its state did not yet see the registered error) and took and
  dropped a beat of the region in that cycle, where the kernel memory page
  says that from n+1 the loader takes no beat (the beat was past the part
  and the flush dropped the region anyway). It passes with the loader fix
  3b38730.
* Three one-line faults, each applied to a copy of the tree at 8ed949f (the
  kernel-loader cut and the loader fix merged) with ``lsn_kmem_wexp_chk``,
  and run against the kernel-loader tests named
  (driver-monitor; a check of these tests, not rows of the mutation table):
  the expander's chunk valid not cleared by a clear (found by
  ``kmem_kload_abort`` through ``lsn_kmem_wexp_chk``; ``kmem_kload_wcomp``,
  ``_err``, ``_pf``, ``_ovr`` and ``kmem_loader_flush`` passed with it), the
  partition's kernel-stream receiver cleared without the window of
  ``kd_clr`` (found by ``kmem_part_kload_abort`` and ``kmem_part_kload_err``
  through the skid buffer's checker; ``_bias``, ``_wcomp`` and ``_pf``
  passed), and the bias file's LEAD one cycle longer (found by
  ``kmem_part_kload_bias`` only).

Tests of the PRE activation cut and of the loader's beat decision
-----------------------------------------------------------------

Written from the partitions page (section PRE side: the reduction
partition ``lsn_part_pred`` cut at the bias-add register from the
activation partition ``lsn_part_pact``: unit link, chunk-slot return,
activation events, ``pact_idle``, ``wr_cycle``, chunk link, injection with
ONCE, clear windows, status), the PRE page (Rescale arithmetic, Pool state,
Injection) and the kernel memory page (section Beat decision timing), not
from the RTL: the RTL was read for port and instance names only, to bind
the checkers. Expected values: ``dv/unit/pre/pre_model.py`` (cross-checked
by ``gen_pre.py`` with ``dv/model/pre_ref.py`` and
``tests/cases/lsn_case.py``), ``dv/unit/kmem/kload_ref.py``, and the
checkers' own models of the pages.

================================================  ===================================  =======
feature or corner case                            test(s)                              status
================================================  ===================================  =======
the gen_pre.py cases through lsn_part_preside     pre_side_flush, _backpressure,       runs
(all five PRE-side partition kinds and their      _rand1, _rand_abort1, _pool_fwd,
links; biases written by MBIST into the bias      _parity, _i8_rand_abort1,
file): every word, one ``wd_last``, credits,      _i8_backpressure (fc, dm)
bias parity addresses, ``pre_idle``, flush and
reset under traffic, encoder back-pressure
a flush in every cycle (0..23 after the last      pre_side_flush_sweep (fc, dm)        runs
hand-off) of a unit's way from pred's bias-add
register to pact's chunk register and sender,
single rows (G = 1) and row pairs (G = 2) with
the encoder refusing; the next pass exact
the unit link and chunk-slot loop at one unit     pre_side_rate, pre_side_i8_rate      runs
per cycle through the partitions: 8 words per     (fc)
cycle (dense 16 maps, K = C; INT8 32 maps)
ONCE injection at a chosen write cycle: a         pre_side_once (fc, dm;               runs
hand-off and a pact write (a chunk) in one        tb_pre_side.sv)
cycle, a hand-off followed by a pact write, a
pact write followed by a hand-off: one
``inj_done_pre`` in the cycle after, the words
of that cycle only corrupted (events, MBIST of
the column buffers)
MBIST of the chunk FIFO and the pool state        pre_side_once (fc, dm)               runs
through pact's bus copies, read latency exact
a column-buffer and a pool-state word decoded     pre_ecc_order (fc, dm)               runs
in one cycle, aimed at s8+LV
bound checker of the cut (lsn_part_pact_chk,      every test that builds               runs
lsn_part_pcol_inj_chk), below                     lsn_part_preside (pre_side_*,
                                                  top_*)
the loader's parts ending at every word of the    kmem_kload_beat,                     runs
padding unit and of the beat (INT16 pairs,        kmem_part_kload_beat (fc, dm)
INT16 halves, INT8), part after part with
``kd_stop``; SHORT of such a part with a stall
before each of its last beats; the next kernel
pass in the cycle after the done level and one
later, with 0..2 beats of the stopped region
and stale beats; dense INT16 and INT8 passes
back to back, dense SHORT with stalls
a stall of 1 or 2 cycles before every beat of     kmem_kload_beatstall (fc, dm)        runs
parts that chain the stored lengths (INT8
pairs at 75% and 100%, INT16 halves, INT16
pairs at 75%)
the expander's stored lengths and part offset     lsn_kmem_loader_chk (every kmem_*    runs
(lsn_kmem_loader_chk)                             and top_* test)
================================================  ===================================  =======

The PRE-side bench. ``tb_pre.sv`` built with ``LSN_TB_SIDE``
(``run_pre.py --side``) runs the gen_pre.py cases on ``lsn_part_preside``
with the kernel loader idle: before each ``pass_start`` the pass's bias
beats are written into the bias file as MBIST raw words (entry e of bank k
in RAM e mod 16 at word {k, e >> 4}, even parity, inverted for the entries
of a beat marked ``inj_par``). The words, ``wd_last``, credits, parity
addresses and the abort rules are those of the unit bench. What the
partition boundaries change, from the partitions page: ``pre_pass_done``
clears in the second cycle after ``pass_start``; it rises one or more
cycles after the last ``credit_ret`` and at most two after the wd_last
handshake (the encoder partition reports the bundle when its sending skid
buffer takes it, so under back-pressure the rise comes before the port's
handshake: the order at the block is kept by the write DMA, partitions page,
Kernel stream and word stream); ``pre_idle`` is checked 4 cycles after a
flush and from 4 cycles after the first hand-off. Not checked there:
``stall_output`` (its encoder term is the stall behind the skid buffer,
not the port's refusal) and the SEC-DED scenarios of ``tb_pre_ecc.svh``
(``lsn_pre`` only). gen_pre.py's ``flush_sweep`` case gives the flush as a
delay after the last hand-off (``abort_at`` from 2,000,000).

ONCE at a chosen cycle (``tb_pre_side.sv``, passes after the four of
before): probe passes of 16 columns (K = 2, Np' = 16, row pairs; each
slice idle 0 to 5 cycles after each hand-off, and once for the first
hand-off's distance to the first pact write plus one cycle, which moves
the hand-offs against pact's writes) record, per cycle after the start,
the hand-offs, ``wr_cycle`` (pact's crossing to the column partitions) and
whether the write is a chunk (a unit with *last* on the unit link three
cycles before; a chunk is taken where one fits). The next identical pass (its write cycles compared with the
probe's) raises the ONCE request between the edges that end the cycle
before the chosen one and the chosen one. Expected: ``inj_done_pre`` once,
in the cycle after; a corrupted hand-off of column n gives one event per
unit of the column at {slice 0, RAM 4r, word n mod 4} and leaves buffer n
mod 4 of both slices corrupted unless a later column rewrote it; a
corrupted chunk gives one chunk-FIFO event; nothing written later is
corrupted. The test fails when no probe has a cycle of a kind. The bench
ends with MBIST of the chunk FIFO (``LSN_MB_ID_PRE + 8``) and the pool
state (``+ 10``) through pact's bus copies: 16 raw words written at the
block's port and read back, each on ``mbist_rdata`` of the PRE side
exactly three cycles after its read (pact's register; the host side's
makes the block's ``LSN_MBIST_RD_LAT``) and zero in the cycles around.

``pre_ecc_order`` (``tb_pre_pool.svh``, ``lsn_pre``) is aimed again at the
pipeline with pact's receiving register (PRE page, Pipeline: the
pool-state word decoded in s8+LV, one stage later than before the cut):
column c = 1 + (LV+5)/2, its unit (0, (LV+5) mod 2) issued LV+5 cycles
after column 1's, whose pool-state read it meets in one decode cycle; the
pool-state event window of the other pool cases is t1 - GR + LV + 10 ..
t1 + LV + 9.

``lsn_part_pact_chk`` (bound to ``lsn_part_preside``; ``dv/sva``):

* unit link: the tag's cnt is min(16, Np' - 16g), g below the pass's unit
  groups, pass end only with *last* and no unit after it in the pass;
* latency: every unit kept by pact (no flush in its cycle or the two after)
  gives ``wr_cycle`` three cycles after it crossed, and ``wr_cycle`` comes
  only so;
* chunk order and value: each chunk on the chunk link is the next of the
  units with *last*, in order, equal in {pass end, row end, cnt} and in its
  pixels below cnt to the checker's model of pact (rounding, shift,
  saturation to INT16 or INT8, ReLU, the pool state of its group: PRE
  page, Rescale arithmetic and Pool state), until an uncorrectable word of
  pact's RAMs may be in the pass (an uncorrectable request or an
  uncorrectable activation event);
* chunk slots: slot returns never more than the chunks that crossed as
  units, at most two ahead of the chunks out (the sender's two entries), a
  return only with a chunk in the sender; pred's slot counter equals 32
  minus the window-ending units issued and not yet returned (a return in
  cycle n counted in the counter seen in n+1), never above 32, full two
  cycles after a flush;
* events: an activation event gives the PRE-side event in the next cycle
  (also across a flush), its address carries bit 8, and a chunk or
  pool-state address at the output is pact's of the cycle before;
* injection: ``inj_done_pre`` equals the registered write-cycle term
  (``|hand_valid`` or ``wr_cycle`` outside a flush cycle, AND the request
  the filter passes, AND not ``scan_en``) with the ONCE mask (set by a done
  in a cycle with ``once`` high, cleared by an all-zero request in a later
  cycle, holding the request back only while ``once`` is high; a done with
  ``once`` low sets no mask); ``lsn_part_pcol_inj_chk``, bound to each
  column partition, checks that its filter passes the request of that
  model in every cycle;
* flush: no unit on the link, no chunk offered, no slot return, no
  ``wr_cycle`` and no activation event in the next cycle; ``pact_idle``
  two cycles after;
* status: ``pre_idle`` and ``pact_idle`` low in the cycle after a unit on
  the link, ``pre_idle`` low in the two cycles after a slot return;
* cover points: flush with a unit on the link, with a unit in pact's
  receiving register, with a chunk refused by the encoder, with a slot
  return; a slot return while the chunk link is refused; an injecting write
  cycle with a hand-off and a pact write; adjacent write cycles under ONCE;
  a column-buffer and an activation event in one cycle; back-to-back units
  of one group; the slot counter below 24.

``lsn_kmem_loader_chk`` gains, from the kernel memory page (Beat decision
timing): in the cycle after a beat is written into the expander's buffer,
the stored ``seglen`` of each of its words is that of a whole segment
starting there (INT8 1 + ceil(popcount/2), INT16 1 + popcount) and
``lenlo`` that of an INT16 half 0 (1 + popcount of bits 7:0); the part
offset of ``hp`` kept one step behind has ``hp`` as its low six bits.

Faults planted to show that each new check can fail (one line each, in a
scratch copy of the tree outside the repository, never committed;
driver-monitor; the tests named were run on each copy):

=====  ===========================================  ====================================
fault  one-line change                              found by
=====  ===========================================  ====================================
L1     expander: the INT8 stored segment length     ``a_seglen`` (lsn_kmem_loader_chk) in
       without the ceil (1 + floor(popcount/2))     kmem_kload_beat and _beatstall
L2     expander: the stored half-0 length from the  ``a_lenlo`` in kmem_kload_beat and
       count of the whole map                       _beatstall
L3     loader: SHORT compared with the other beat   kmem_kload_beat and _beatstall
       offset (with and without the cycle's beat    (``kf_ev`` on valid blobs, done
       swapped)                                     levels); no assertion
L4     expander: the part offset of hp one word     ``a_hp_offset`` in kmem_kload_beat
       ahead after each step                        and _beatstall
P1     pact: ``wr_cycle`` from the rounding stage   ``a_wr_ux`` (lsn_part_pact_chk) in
       (one cycle early)                            pre_side_flush_sweep and
                                                    _backpressure
P2     rescale: rounding constant 2^(SHIFT-2)       ``a_cx_pixel`` in
                                                    pre_side_flush_sweep (its pooled
                                                    passes shift by 2);
                                                    pre_side_backpressure passed (its
                                                    passes shift by 0)
P3     pact: the slot-return flop not cleared by    ``a_flush_clear`` in
       flush                                        pre_side_flush_sweep
P4     pact: its filter's write cycle without the   ``a_inj_done`` in pre_side_once
       hand-offs
P5     pact: its idle without the unit link         ``a_idle_ux`` in pre_side_flush_sweep
P6     column partition: its filter's write cycle   ``a_pcol_req``
       without ``wr_cycle``                         (lsn_part_pcol_inj_chk) in
                                                    pre_side_once
P7     rescale: the receiving register not cleared  ``a_flush_idle`` in
       by flush                                     pre_side_flush_sweep
=====  ===========================================  ====================================

A failing assertion ends the simulation, so the table names the first one
that fired. The benches' own checks, with lsn_part_pact_chk left out of the
build: P7 fails pre_side_flush_sweep (``pre_idle`` low 4 cycles after a
flush, then words), P2 fails it on the words (0x0529 expected, 0x0528
read) and P4 fails pre_side_once (8 ``inj_done_pre`` in a pass without
ONCE where its 12 write cycles give 12). L3 has no assertion and is found
by the tests' model.

What was run (``python3 dv/run_tests.py -j 2``, in a copy of commit
5d81e01 outside the repository, which holds the loader change at 26f7e53
and the PRE cut at 1d8fffd):

* ``-k '^(pre_|tb_pre|kmem_)'``, both configurations: 219 of 219 passed,
  among them every test of this section, the 133 other PRE unit tests on
  ``lsn_pre`` with its pipeline of the cut (``pre_ecc_order`` included) and
  every ``kmem_*`` test. ``pre_side_rate@fc`` and ``pre_side_i8_rate@fc``
  8.000 words per cycle (as ``pre_rate@fc`` on ``lsn_pre``);
  ``pre_side_flush_sweep`` 48 flushed passes per configuration, each
  followed by an exact pass; ``pre_side_once`` reached all three kinds on
  both configurations with a chunk write in kinds 0 and 2 (kind 2 at
  hand-off gap 12 on driver-monitor, 2 on front-camera);
  ``kmem_kload_beat`` 224 layers on driver-monitor, 199 on front-camera,
  part ends at every word of the padding unit in each mode and at every
  word of the beat (4 and 8).
* Again in a copy of commit 5f83525 (the loader's 7eb432d, the word buffer
  written for every beat offered into a free slot, and the PRE cut's
  6276188 merged): ``-k '^(kmem_|pre_side)'``, both configurations, 86 of 86
  passed.
* Before, on the tree before the cut (ca6d732 with these benches): the
  side-mode cases passed (24 cases on driver-monitor, 15 on front-camera);
  ``kmem_kload_beat`` and ``_beatstall`` passed on the loader before the
  beat-decision change. ``kmem_*`` passed, 64 of 64, with the loader's b1fe09c
  merged (3f54a72).
* Cover points of lsn_part_pact_chk (one coverage build, ``LSN_COVERAGE``,
  of pre_side_flush_sweep, _backpressure, _pool_fwd and _once on
  driver-monitor, commit 5d81e01): c_flush_ux 24, c_flush_recv 25,
  c_flush_cx 1, c_flush_ret 15, c_ret_refused 25, c_inj_hand_wr 2,
  c_inj_once_adjacent 6, c_ux_same_g 829, c_slots_low 328; c_ev_cb_act 0
  (no test of this section decodes a column-buffer and an activation word
  in one cycle; known-issues page).
* The 15 loader cases ``kload_int8`` .. ``kload_beatstall`` on the loader of
  ca6d732 and on those of b1fe09c, 26f7e53 and 7eb432d, both
  configurations: the
  bench logs (every write with its data, every beat handshake, the done
  level, ``kd_stop``, ``kf_ev``, ``kl_kend``, the CRC, the traces) are
  identical cycle for cycle (a comparison on these stimuli, not an
  equivalence proof).
* Top level, in a copy of commit 5f83525 (``/work/bin/topslot python3
  dv/run_tests.py -k
  '^top_(3x3_directed|random_s[12]|i8_3x3|kpath_.*|err_.*|inj_.*)@(dm|fc)$'
  -j 2``, every checker of ``dv/sva`` compiled into both benches,
  lsn_part_pact_chk, lsn_part_pcol_inj_chk and the loader checker's new
  terms among them): 66 of 66 passed (33 per configuration). The other
  top-level tests were not run with these checkers.

Unit tests of INT8 mode
-----------------------

Written from the stream format page (INT8 streams), the unpacker, IDP
manager, MAC array, kernel memory (lsn_kbank, the two halves) and PRE pages
(INT8 mode), independently of the RTL, in the existing unit benches (no new
runner). Expected values: the INT8 encoder and decoder of
``dv/model/stream_ref.py`` (pad-byte check and address) with the
generators' own INT8 encoders as second opinion, ``dv/model/idp_ref.py``
(sign-extended bytes), the MAC model of ``dv/unit/mac/run_mac.py`` (two
accumulator sets, the halves of the bank word), the two-half bank model of
``dv/unit/kmem/run_kmem.py`` and ``dv/unit/pre/pre_model.py`` cross-checked
with ``dv/model/pre_ref.py`` in INT8 mode (the PRE page's INT8 worked
example is in its self-test). The INT16 cases of these benches keep their
stimulus (the INT8 cases are seeded after them); the MAC, bank and PRE
benches take the new ports (``in_int8`` and the 128-bit hand-off,
``rd_half``/``wr_half``, the 128-bit hand-off per block and ``bias_bank``),
so their INT16 tests need the INT8 RTL as well.

================================================  ===================================  =======
feature or corner case                            test(s)                              status
================================================  ===================================  =======
INT8 rows: odd and even counts 0..16, lists       unpack_i8_rand1/2, _small, _groups,  runs
crossing beats, groups, shapes                    _counts (fc, dm)
INT8 all-zero segments, rows and maps             unpack_i8_zero, idp_i8_zero          runs
non-zero pad byte in the same and in a later      unpack_i8_fmt_padbyte (fc, dm)       runs
beat, error address (pad byte), clean pass after
INT8 padding bit, read past the stride            unpack_i8_fmt_pad, _fmt_stride       runs
INT8 flush under traffic, INT16 and INT8 passes   unpack_i8_flush, unpack_i8_mixed     runs
in turn
INT8 ring wrap, free-space stall, overflow        unpack_i8_wrap, _stall, _ovf         runs
unpacker INT8 beat rate (bound of the unpacker    unpack_i8_rate (fc, dm)              runs
page, as unpack_rate), random back-pressure
IDP INT8 byte extraction, sign extension          idp_i8_basic, idp_i8_sign            runs
IDP INT8 borders, row pairs, groups, resident     idp_i8_borders, _pair, _groups       runs
IDP INT8 random layers, flush, reset, UE          idp_i8_rand1/2, idp_i8_abort1/2      runs
IDP INT8 cycles no more than the same layer in    idp_i8_rate, idp_i8_rate_g4 (fc)     runs
INT16 mode; bus rate >= 1/3 pixel per cycle
MAC INT8 dual products, extremes (-128 x -128,    mac_i8_rand, mac_i8_rand2,           runs
-128 x 127), both sets and zero flags, 128-bit    mac_i8_ring (fc, dm)
hand-off, hand-off and product in one cycle,
flush, reset
INT16 and INT8 layers in turn: set 1 of INT16     mac_i8_mixed, and every mac_* test   runs
hand-offs zero, prod1_s2 held in INT16 mode       (bench probe)
operand isolation: op_a/op_b held without a       mac_isolation, and every mac_* test  runs
product on a non-zero bank word                   (bench probe)
kernel bank used whole; while MBIST selects the   kmem_kbank (fc, dm)                  runs
bank no functional access in either half
bank halves: read of one half with a write of     kmem_kbank_halves (fc, dm)           runs
the other in one cycle, ECC single and double
in both halves, error address {half, word},
MBIST of both halves
PRE INT8: two maps per block through the          pre_i8_k1, _k2 (fc, dm),             runs
reduction, K = 1, 2, 4, 8, Np' up to 2M/K         pre_i8_k4, pre_i8_k8 (fc)
PRE INT8 shift, ReLU, saturation at -128 and 127  pre_i8_shift, _relu, _sat            runs
PRE INT8 pooling floor and ceil on odd sizes      pre_i8_pool_floor, _pool_ceil        runs
PRE INT8 biases of 2M maps, parity                pre_i8_bias, pre_i8_parity           runs
PRE INT8 encoder words (odd counts, pad bytes),   pre_i8_zero, _dense, _rand1/2        runs
zero and dense maps
PRE INT8 write-side back-pressure, flush, reset   pre_i8_backpressure, _flush,         runs
                                                  _rand_abort1
PRE INT16 and INT8 layers in turn                 pre_i8_mixed                         runs
PRE INT8 rate: 32 maps K = 8, 256 maps K = 1,     pre_i8_rate, pre_i8_rate256 (fc)     runs
at least the write side's 6.4 words per cycle
PRE set-1 column buffers: SEC-DED injection and   pre_i8_ecc_cb_ce, _cb_ue, _ck_ce,    runs
addresses (a set-1 word: bit 4), MBIST (set bit    _cb_set1, pre_i8_mbist, pre_mbist
8), stored codewords
biases read from bank PC_KHALF, both modes        pre_khalf                            runs
================================================  ===================================  =======

Runs. On main (c59260b with these tests), before the INT8 RTL: every INT16
``unpack_*`` and ``idp_*`` test passed with the changed generators and
benches (106 of 106, both configurations); the INT8 tests failed there, as
INT8 streams are parsed as INT16 rows; the MAC, bank and PRE benches do not
build on main (new ports). On the integration tree 6de691a with these tests
(9ec2dc2), ``python3 dv/run_tests.py -j 2 -k
'^(mac_|kmem_kbank|unpack_|idp_|pre_)'``, both configurations: 289 of 289
passed (INT16 and INT8). Two test changes came from runs on the earlier
integration tree a573581: the bank model now follows the kernel memory
page's MBIST rule as clarified there (MBIST blocks the functional port of
both halves), and the unpacker's INT8 wrap, stall and overflow maps were cut
to at most 512 rows (the first map had 1,335 rows, past the 10-bit row
field). The rest of the suite (top level, other units) was not run with
these tests.

Figures of the 9ec2dc2 run (front-camera unless named):
``idp_i8_rate`` 3x3, 128 channels, 50%: 11,199 cycles in INT8 mode and
11,199 for the same map in INT16 mode (2.928 pixels per cycle, required
0.334); one row FSM, 1x1, 128 channels: full density 9,287 and 9,287 cycles
(1.764 pixels per cycle), 50% 5,438 against 5,439 (1.509); ``idp_i8_rate_g4``
(four groups) 11,229 against 11,437 (2.900). ``pre_i8_rate`` (32 maps, K = 8)
and ``pre_i8_rate256`` (256 maps, K = 1) 8.000 words per cycle (required
6.4; the bench's hand-off model has no controller credit delay).
``unpack_i8_rate`` 0.999, 0.952 and 0.993 beats per cycle on its three maps,
driver-monitor 1.000, 0.986 and 1.000, each within the unpacker page's
bound.

Measurements
------------

The targets of the requirements, measured in cycles at front-camera by
``top_perf`` (``make perf``; figures in the README, misses in the
known-issues list): MAC-active fraction after the initial load on the
3x3, 128-in, 128-out layer at 50% density (target at least 95%); the same
layer's cycles at 25% against 100% density (target at most 35%); write-beat
utilization on the 1x1, 3-in, 16-out layer (target at least 90%); read-channel
utilization at 150-cycle memory latency over the kernel and input loads
(from the first AR of the kernel or input region to the last R, the AXI
memory agent's phase counters; target at least 90%; the whole layer's
figure from the descriptor fetch is printed beside it); fault latency
per source (target at most 16 cycles, measured by the safety unit tests).
``make perf`` runs three measurement sets side by side (``+perf_part``):
top_perf (the figures above, and the MAC-active fraction after the initial
load of the 3x3 layer with 256 input maps in two groups of 128, 128 out,
50% density, 16x16, target at least 95%), top_perf_groups (read utilization
at 150-cycle latency of the 3x3, 128-in, 128-out, 50% layer with its input
in 1, 2, 4 and 8 groups, target at least 90% each) and top_perf_dens32 (the
25% against 100% density comparison on a 32x32 map, target at most 35%),
then the workload tests top_wl_* (front-camera), and prints the workload
table (busy cycles and MAC-active fraction of each) and every measured
figure (``dv/tests/perf_table.py``). The 32x32 comparison alone takes 1.5
million core cycles (the dense layer is 131,072 pixels of nine taps each),
so top_perf_dens32 exceeds the three-minute aim of a test; its map is the
one asked for and is not reduced.

INT8 mode (``top_perf_i8``, front-camera, in ``make perf``): products per
2*M x cycles after the initial load on the INT8 3x3, 128-in, 256-out layer
(one pass of 2*M maps, K = 1, 50% density, 16x16; the layer's products from
its own map, spread over the MAC_ACTIVE counts of the sampled window; target
at least 95%); that layer's cycles against the same layer (same map,
weights and biases) in INT16 mode, two passes of 128 maps (BUSY over each
chain; target at most 55%); write-beat utilization on the INT8 1x1, 3-in,
32-out layer (K = 8, 32x32, every output non-zero; target at least 90%).
The INT8 tests of the table above passed in both configurations (front-camera
only for top_i8_k8) on the integrated tree of commit 6de691a (dv/run_tests.py,
LSN_TOP_JOBS=2). top_perf_i8 (the test of ``make perf``, run alone through
dv/run_tests.py on the same tree, front-camera, seed 1; 185 s) passed every
target: INT8 products 99.93% of 2*M x cycles after the initial load
(34,551,040 products, MAC_ACTIVE 17,262,592 over 134,960 busy cycles of the
window); INT8 layer 161,071 core cycles against 321,279 for the INT16 layer
in two passes, 50.13%; INT8 write-beat utilization 99.87% (2,304 W beats in
2,307 bus cycles).

W ahead of AW (integration page, Bus attributes), a scratch probe outside the
suite on commit a6b9723: the AXI memory model held AWREADY low from reset
until no W handshake had come for 3,000 bus cycles, on the directed 3x3
layer (19 data bursts and the write-back): 224 W beats in 14 bursts (by
WLAST) before the first AW handshake in both configurations, as the page
counts (2 + 2 + 8 + 2 AW entries); both runs then passed the scoreboard and
the NumPy check. The probe is not a test of the suite.

Figures of ``make perf`` on commit eb968f2 (front-camera, fixed seed 1, the
tests named, three at a time on a shared machine; wall seconds of each test):

====================================================  ===============  ========  ============
figure                                                result           target    test (s)
====================================================  ===============  ========  ============
MAC-active after the initial load, 3x3, 128 in,       99.93%           >= 95%    top_perf
128 out, 50%                                                                     (380)
(16x16 map; MAC_ACTIVE / (M x BUSY cycles) from the
layer's first product to its last, as PERF snapshots
about every 100 bus cycles see them: the first with
products to the last in which MAC_ACTIVE grew)
same, 256 input maps in two groups of 128             99.97%           >= 95%    top_perf
25% against 100% density, 16x16 (94,545 / 300,483)    31.46%           <= 35%    top_perf
read utilization, 150-cycle latency, one group        91.96%           >= 90%    top_perf
(20,774 R beats in 22,590 bus cycles; whole layer
from the descriptor's AR 91.12%)
write-beat utilization, 1x1, 3 in, 16 out, K = 8      95.56%           >= 90%    top_perf
(2,176 W beats in 2,277 bus cycles; 32x32 map,
positive input, weights and biases, every output
non-zero; W handshakes of the output streams / bus
cycles from their first W to their last)
read utilization, 150-cycle latency, 2 groups         91.14%           >= 90%    top_perf_groups
(20,802 in 22,825; whole layer 90.31%)                                           (301)
same, 4 groups (20,804 in 22,470; whole layer         92.59%           >= 90%    top_perf_groups
91.73%)
same, 8 groups (20,912 in 22,791; whole layer         91.76%           >= 90%    top_perf_groups
90.91%)
25% against 100% density, 32x32 (310,608 /            26.40%           <= 35%    top_perf_dens32
1,176,619)                                                                       (676)
INT8 products / (2M x cycles) after the initial       99.95%           >= 95%    top_perf_i8
load, 3x3, 128 in, 256 out, 50%                                                  (224)
INT8 layer against INT16, two passes (161,120 /       54.19%           <= 55%    top_perf_i8
297,311)
INT8 write-beat utilization, 1x1, 3 in, 32 out        99.87%           >= 90%    top_perf_i8
(2,304 in 2,307)
compressed kernel load at 25% weight density,         30.46% / 42.41%  <= 40% /  top_perf_kernel
bytes / cycles (89,984 of 295,424; 11,522 of                           <= 45%    (280)
27,169)
MAC-active with next-pass prefetch, 128 in, 256 out   99.90%           >= 90%    top_perf_kernel
in two passes, 16x16, 50%
====================================================  ===============  ========  ============

Workloads (front-camera; busy core cycles from the doorbell to the end of
the chain, MAC-active = MAC-block products / (128 x busy cycles), kernel and
input loads included; make perf on commit eb968f2, except top_pool7x7,
top_cluster and top_slow_input, which are of an earlier tree):

==================  ===========  ==========  ==========
test                busy cycles  products    MAC-active
==================  ===========  ==========  ==========
top_wl_evhist       119,795      9,250,048   60.32%
top_wl_face36       20,067       672,112     26.17%
top_wl_mixed        115,107      7,594,736   51.55%
top_wl_vgg256       240,845      15,998,208  51.89%
top_wl_vgg512       241,729      15,814,016  51.11%
top_wl_l3x3_128     318,174      36,076,928  88.58%
top_pool7x7         9,087        132,672     11.41%
top_cluster         3,362        75,552      17.56%
top_slow_input      31,181       1,095,696   27.45%
==================  ===========  ==========  ==========

Driver-monitor (MAC-active over 32 x busy cycles), the same cases and seed,
on an earlier tree (not run on eb968f2):
top_wl_evhist 340,881 cycles, 84.80%; top_wl_face36 33,231, 63.20%;
top_wl_mixed 330,558, 71.80%; top_wl_l3x3_128 1,256,471, 89.73% (129 CPU s);
top_pool7x7 9,545, 43.44%; top_cluster 3,751, 62.94%; top_slow_input
113,411, 30.19%. Every directed case of both configurations matched both
checks and every counter rule (MAC_ACTIVE exactly). The directed and
test-class runs took about 420 CPU seconds on front-camera and 220 on
driver-monitor; the perf sets 820 (top_perf 399 with its two-group layer,
top_perf_groups 136, top_perf_dens32 284).

The small layers are dominated by the kernel and first-row loads (the
NullHop paper reports the same for its small networks, section V-C). The
8x8 VGG-style layers load 1.2 MB of kernels each, 37,000 beats per pass
at one beat per bus cycle (about 46,000 core cycles) before the pass can
compute its 62,000 broadcast cycles, so about 40% of their cycles are
kernel loads (STALL_KERNEL, the cycles the loader waits for a beat, is
41,500 of 240,616 on vgg256); the same two-group input on a 16x16 map
keeps the array 99.96% busy after the initial load (top_perf).

Cover points
------------

The top-level covergroups (dv/env; ``make test`` compiles them with
``--coverage-user`` and keeps the data for ``make coverage``; a run of
``make test COVERAGE=0`` prints only the environment's own hit counts) cover kernel height and width (1 to 7, square and
non-square), padding (none, partial, full), pass mode (one pass, several
passes, resident input), cluster mode (K = 1, 2, 4, 8 where
the configuration allows), pooling (off, floor, ceil) and density (0, 25%,
50%, 100%), with their plain crosses.

The resident-input bin (cp_resid, own count ``pass_resident``) is sampled
from a model of the architecture, unpacker and tracker pages
(``dv/env/lsn_resident.svh``), not from the design: a layer with several
passes is resident when pass 0 writes fewer than PM_LINES lines (every
(row, group) pair line-aligned from line 0, so no wrap and no row evicted).
The design's residency is an internal level that software cannot read, and
a bin sampled from it would be hit by a design that skips a re-stream it
owes; top_resident checks the design's reads against the same model. For
a layer that reads another layer's output the model uses the all-zero and
all-non-zero line counts and samples no bin when they disagree.

top_cover runs constrained-random chains whose targets come from the bins
still missed (inline constraints, and fixed values for the fields with a
``dist``) until every bin of the layer covergroup that the configuration
allows is hit, and fails if one is still missed after 48 chains; the
scoreboard checks every output as in top_random. The environment's count
keeps one name per bin: the coverpoints (padding per border), and every
cross (kernel height and pooling, K and pass count, padding and pooling,
density and kernel height). On driver-monitor (C = 2) K = 4 and K = 8 and
their crosses with the pass count cannot exist (descriptor validation requires
K <= C) and are reported as not possible, not as missed. The INT8 mode bins
(cp_mode crossed with kernel height, pooling and K; own counts ``mode_*``,
and ``mode_np_wide`` for an INT8 layer with NP above M/K) are counted in
every test and required only by top_i8_cover, which steers INT8 layers at
them; the kernel-path bins (compressed weights, weight density, prefetch
eligibility) are required only where a test sets ``kpath_bins``. The density bins
count a chain's first layer only: a layer reading another layer's output
has no chosen density. top_cover was run on both configurations (seed 1,
through ``dv/run_tests.py``; seeds 2 and 3 by hand): 28 chains each, every
possible bin hit, the scoreboard clean; it was not run in a full
``make test``.

Coverage
--------

One build serves the tests and the coverage. ``make test`` builds and runs
every registered test (unit and top level, both configurations, the same
seeds) with Verilator's ``--coverage-line`` and ``--coverage-user``
(``dv/run_tests.py --coverage``) and keeps each test's data in
``TEST_BUILD`` (default ``build/test``); ``make coverage`` only merges and
judges that data (``dv/coverage_report.py``), so ``make test coverage`` (and
``bash .ci/run``) builds each bench once. ``make test COVERAGE=0`` builds
without instrumentation and leaves no data. Each bench run writes its own
coverage file into the test's folder: the runner's own benches through
``+verilator+coverage+file+``, the Python drivers' benches through
``dv/lib/vbuild.py``, and the top-level bench, which ``dv/tests/run_top.py``
builds with its own command and the same coverage arguments (in a folder of
its own, ``top_sim_<cfg>_cov``). The runner's manifest
(``<TEST_BUILD>/coverage_manifest.json``) lists every test with its verdict,
time and coverage files, and a fingerprint of the sources the tests read
(``rtl/``, ``dv/`` but for the mutation-testing files and the coverage
report and exclusions, ``tests/``, ``sw/``, the known-issues list); the
report refuses data whose fingerprint differs from the tree's (data of an
older tree) and a run of part of the tests. A passing test that wrote no
coverage data fails the report, so a lost coverage file does not go
unnoticed. Only the data of passing tests is merged, by
``verilator_coverage --write`` (also ``--write-info``, lcov format, and
``--annotate``); the report checks its point counts against
``verilator_coverage --report summary`` type by type, and stops on any line
of either that it cannot parse.

What counts. ``--coverage-line`` inserts two kinds of point, and the report
keeps them apart:

- *line*: one point per block of straight-line statements: a process body,
  a case item, the body of an ``else if``. A point spans one or more source
  lines; the figure counts blocks, not source lines.
- *branch*: one point per arm of an ``if`` (an ``if`` without ``else`` has
  an implicit else arm) and per arm of each ``?:``, also in continuous
  assignments.

Case items are line points, not branch points. A continuous assignment
without ``?:`` has no point. Toggle, expression and FSM coverage are not
measured. Only elaborated code has points: a generate branch that no bench
elaborates, and the ``LSN_ASAP7`` macro tiling, which no simulation defines,
are neither counted nor reported as missed. The figures are over the files
under ``rtl/`` only. A point counts once per source location (file, line,
column, kind, arm) and is hit when any instance in any passing test hit it,
in either configuration; verilator_coverage's own summary, which counts each
instance of each bench apart and includes the testbench, is printed beside
it for reference. The targets are the requirements' (Verification and
sign-off): 90% of the line points and 90% of the branch points, in total and
per unit folder (``rtl/<folder>``), and every cover point hit.

Cover points are the bins of the top-level covergroup cg_layer (coverpoints
and crosses; Verilator names an array bin by its index, so ``cp_kh.k[0]``
is kh = 1) and the cover properties of the bound checkers (the sequencer
checker's five). The bins are merged over
both configurations, so K = 4 and K = 8 count as hit when front-camera hits
them. One item of the list above has no bin of its own: padding per
border (cp_pad takes the four borders in turn without telling them apart;
only the environment's own count does), so ``make coverage`` does not
measure it.

Exclusions are in ``dv/coverage_waivers.txt``, one a line with its reason:
a test that runs no bench (sw_check); RTL files without any point (the
shared include files, the platform's macro and cell models, the
``LSN_ASAP7`` macro tiling, and the structural files, made of instances
and continuous assignments only, each named with its reason in the waiver
file); and
line ranges, each with the text of its first line (the constant functions of
the SEC-DED encoder and decoder and of the CRC-32, called only in localparam
declarations, hence evaluated at elaboration: 22 line and 12 branch points).
A waiver that matches nothing or whose text no longer matches, a waiver on a
file that has points, and an RTL file without points or waiver fail the
report.

A figure under its target is reported as MISSED. With a line ``coverage:
<figure>`` in the known-issues list (figures ``line``, ``branch``,
``line/<unit>``, ``branch/<unit>`` and ``cover``) the report names that line
and the miss does not fail the target; without one it fails. The target also
fails when a test fails and is not listed, or when the report cannot run.

The latest complete figures are from the earlier form of the target, in
which ``make coverage`` ran the tests itself with the same instrumentation
(``make coverage JOBS=6``, a fresh clone of commit 351008c): all 400 test
runs passed and 399 wrote coverage data (429 files;
sw_check runs no bench). The run took 865 s wall time (853 s for the tests)
with six tests at a time on the 8-core machine, one synthesis job running
beside it; the build folder held 234 MB. Every figure is met.

======  ================  ====================  ===============
unit    line points       branch points         waived line/br.
======  ================  ====================  ===============
total   834/837 (99.64%)  1,289/1,294 (99.61%)  22/12
common  48/48 (100%)      114/114 (100%)        22/12
ctrl    51/51 (100%)      87/88 (98.86%)        0/0
host    53/54 (98.15%)    76/76 (100%)          0/0
idp     110/110 (100%)    164/164 (100%)        0/0
kmem    21/21 (100%)      41/42 (97.62%)        0/0
mac     7/7 (100%)        30/30 (100%)          0/0
pixmem  22/22 (100%)      28/28 (100%)          0/0
pre     108/108 (100%)    118/118 (100%)        0/0
rdma    64/64 (100%)      70/70 (100%)          0/0
safety  36/36 (100%)      55/56 (98.21%)        0/0
seq     121/121 (100%)    174/174 (100%)        0/0
top     51/51 (100%)      80/80 (100%)          0/0
trk     11/11 (100%)      36/36 (100%)          0/0
unpack  68/68 (100%)      111/112 (99.11%)      0/0
wdma    63/65 (96.92%)    105/106 (99.06%)      0/0
======  ================  ====================  ===============

Cover points: 107 of 107 hit (102 covergroup bins, the resident bin among
them, and 5 cover properties). The top folder's branch points, missed at
86.59% on commit 03db258 (the partition wrappers' error-address captures),
are all taken now that the top_err tests raise every error class through
the wrappers. The points never hit (3 line, 5 branch): the case default at
lsn_qch line 73, the ``else if`` bodies at lsn_wdma lines 421 and 425, the
else arms at lsn_ctrl line 243 and lsn_wdma line 426, the if arm at
lsn_kmem_loader line 164, the else arm of the ``?:`` at lsn_perf_counters
line 63 and the then arm of the ``?:`` at lsn_unpack_pack line 364. None is
waived. Earlier runs of the same target (commits af938c0, 8e6f992 and
03db258) are superseded by this one. Not run: lcov or genhtml on
``merged.info``.

Slow-down of the instrumentation (``dv/run_tests.py`` with and without
``--coverage``, the same tests side by side at ``-j 1`` each on the shared
8-core machine at a load average of 60 to 130): the bench build and run of
pre_k1 took 132.1 and 130.5 s plain against 191.8 and 182.1 s instrumented
(front-camera, driver-monitor), idp_3x3 108.8 and 128.5 s against 145.1 and
176.3 s, and the run alone of pre_rand1 (bench built) 8.2 and 5.7 s against
11.7 and 9.9 s: 513.8 s against 716.9 s in all, 40% more. The top-level
bench was not compared. One instrumented build for both steps costs less
than a plain build for ``make test`` and an instrumented one for
``make coverage``.

``bash .ci/run`` on a fresh clone of commit 78c2403 (the tree before main's
host, read DMA, IDP, PRE and partition merges), ``make test`` then
``make coverage`` at JOBS=8 on the shared machine (load average 30 to 60):
404 test runs passed (403 with data, 433 files; 1,843.5 s), the report took
9 s; line points 834/837 (99.64%), branch points 1,293/1,298 (99.61%), the
lowest folders wdma (line, 96.92%) and kmem (branch, 97.62%), cover points
107 of 107: every figure met. The merged tree has no coverage figure.

Mutation testing
----------------

``make mutants`` runs the mutation-testing table of the requirements'
Verification and sign-off paragraph: 30 one-line RTL faults, 15 in control
logic and 15 in the datapath, drawn once at random across the units. They are
deliberate test bugs: each is applied to a copy of the tree only, never to the
RTL of the repository.

How the table was drawn
  ``dv/mutants/draw.py`` lists every one-line candidate change of a statement
  line of the unit RTL (the unit folders and the common cells; not the top
  level, not the shared include files): ``&&``/``||``, binary ``&``/``|``,
  ``^`` to ``|``, ``==``/``!=``, ``<`` to ``<=`` and the other comparisons,
  binary ``+``/``-``, a dropped ``~`` or ``!``, a constant changed by one, a
  constant bit index off by one, an FSM state replaced by another of the same
  FSM, and a negated if condition. Declarations, parameters, generate
  conditions, bit-select and replication-count arithmetic and lines whose text
  is not unique in their file are not candidates. A candidate is control or
  datapath by the names and widths of its signals (state, handshake,
  counters, pointers, credits, enables and one-bit flags against data,
  values, addresses and codes; the rule is in the script's header). The draw
  (seed 7411) shuffles the candidates, takes them while their class has
  fewer than 15, at most one per file, and keeps only a mutant whose module
  passes ``verilator --lint-only`` in both configurations; the lint checks
  of the candidates the draw would take run in parallel, repeated until it
  takes no unchecked one, which gives the table of checking one at a time.
  The present table's header names the commit of each row's draw: 26 rows
  were drawn at commit d482e52 (5,073 candidates, every drawn mutant
  compiled). A drawn line that a later change removes makes its mutant ERROR
  in ``make mutants`` (the line is looked up by its text), which names it.
  ``draw.py --redraw <ids>`` then draws the named rows again on the present
  tree and keeps every other row: each named row, in id order, takes the
  first compiling candidate of its own unit folder and class, from a file
  that no other row names and with a line whose text no row holds, in an
  order shuffled with a generator seeded from the table's seed and the row
  id (``random.Random("7411:<id>")``), so the same rows on the same tree give
  the same table. The partition cuts removed or changed the lines of C04
  (kernel loader), D07 (PRE MBIST read-data OR), D08 (PRE column buffer,
  file removed) and D09 (PRE column decoder, file removed); they were
  redrawn at commit 31daf3e (``draw.py --redraw C04,D07,D08,D09 -j 3``,
  6 min 22 s; 5,240 candidates in 83 files, 253 kmem control and 79, 74 and
  63 PRE datapath candidates left for the three PRE rows, none skipped as
  not compiling). C04 is now the kernel loader's ``kd_use`` with a dropped
  ``!`` on ``layer_start``, D07 the PRE aligner's held-plus-incoming count,
  D08 the PRE encoder's word count of a group, D09 the OR of two MBIST read-data
  buses in ``lsn_pre``. By review, D07 and D08 are counts that feed control
  decisions, drawn as datapath by the script's rule. PRE's activation cut
  renamed one of D09's two buses (the chunk FIFO and pool state moved into
  ``lsn_pre_act``); D09 was redrawn at commit 72438e4 (``draw.py --redraw
  D09 -j 3``, 9 min 16 s on the loaded machine) and is the same fault on the
  moved line (``act_mbist_rdata | bias_mbist_rdata``, ``|`` to ``&``),
  killed by pre_mbist@dm on commit b32de7d (``run.py --only D09
  --lazy-baseline -j 2``, 597 s).

Table
  ``dv/mutants/mutants.tsv``, written by ``draw.py`` and not edited by hand:
  per mutant its id (C01-C15 control, D01-D15 datapath), the file, the
  line number at the draw (for reading only), the original line (whitespace
  stripped), the replacement line and the tests that run it (the unit's manifest; for a common cell the common-cell tests
  of that cell and their formal_* forms; for the AXI time-out cell the read
  and write DMA tests).

How it runs
  ``make mutants`` (``dv/mutants/run.py``, work in ``build/mutants``,
  ``MUT_BUILD``; ``MUT_JOBS`` tests at a time, by default ``JOBS``, the
  machine's core count). The unmutated verdicts come from the last
  ``make test`` of the same tree: its coverage manifest
  (``build/test/coverage_manifest.json``) holds every test's verdict, time
  and coverage files and a fingerprint of the sources, and is used only when
  that fingerprint matches the tree and it holds every test the table names.
  A test failing there and not listed as a known issue fails the target; a
  failing test is not run on the mutants. Without such a manifest (``make
  mutants`` alone, or ``--lazy-baseline``) an unmutated copy runs a test
  only when it fails on a mutant, once per test: the failure is a kill only
  when the test passes there, and a test that also fails there is dropped
  from every mutant (and fails the target unless it is a known issue). A
  survivor passed every test, so it needs no unmutated verdict. Each mutant: an rsync copy of the repository
  without ``build/`` in ``<MUT_BUILD>/<id>/tree``, the original line found
  by its exact text (an error unless found exactly once, so a line that
  changed since the draw is reported as ERROR instead of testing another
  line), the replacement applied with the line's indentation. Its tests are
  the row's (both configurations as the manifests say), ordered by the
  unmutated run's coverage data: first the tests that executed the mutated
  line (a line or branch point of it hit), then those that executed some
  other point of the file, then the rest, each group by its unmutated run
  time (without a manifest: in manifest order); the test that killed the mutant
  in an earlier run (``dv/mutants/killers.txt``, a copy of an earlier run's
  ``<MUT_BUILD>/killers.txt``, when present) goes before them all. One pool of
  ``MUT_JOBS`` workers runs (mutant, test) pairs, each a
  ``dv/run_tests.py -k '^<test>$' -j 1 --coverage`` in the mutant's copy; the tests of
  one mutant share its bench builds (the runner's file lock and stamp), and
  a worker starts a second test of a mutant only when no other mutant is
  waiting for its first. The first failing test ends the mutant: its running
  tests are stopped and the others not started. A test's time limit: for a
  Python driver, which builds its benches inside its run, the larger of
  1,800 seconds (a bench build on a loaded machine must fit) and four times
  its unmutated time; for a Verilator test, whose build has the runner's own
  build limit, the larger of 300 seconds and ten times its unmutated time,
  for the simulation alone (each Verilator simulation of ``make test`` of
  commit d3669c2 took at most 3 s of wall time). A test that runs out of time is neither a
  kill nor a pass: the mutant's other tests go on, and a mutant that none of
  them kills is TIMEOUT, which fails the target (a check that cannot decide
  fails; the summary line names the TIMEOUT mutants). A bench ends a hang of
  its DUT itself, by a check of the latency its unit page gives (the tracker
  bench: the tracker page, How it is tested), so that no verdict waits for
  the time limit. A mutant is
  KILLED (a test that passed unmutated failed by a check, not by a time-out;
  its name is recorded), SURVIVED (every test passed), TIMEOUT (above), or
  ERROR (line not found, no test selected, or a bench that does not build: a
  build error never counts as a kill). A survivor listed in ``dv/mutants/survivors.tsv`` as equivalent
  counts as EQUIVALENT only when ``dv/mutants/equiv.py`` proves it with eqy
  in that run, in both configurations (the mutated module against an
  unmutated copy, read with read_slang from the configuration's file list;
  sat, then sby strategy); one listed as waived (at most two) counts as
  WAIVED with its reason. The results table is ``<MUT_BUILD>/results.tsv``
  (with the line number found, the test order and the seconds per mutant);
  the target fails on an ERROR or a survivor not proved, waived or named in
  the known-issues list (a line ``mutant: <id>``), a third waiver or a test
  failing unmutated. The mutants build their benches as ``make test``
  does, coverage instrumentation included, so the unmutated verdicts are of
  the same binaries but for the mutated line, and ccache (as ``bash .ci/run``
  sets it) serves every file of a mutant's bench that the mutation leaves
  unchanged from ``make test``'s builds.

Checking the table
  ``dv/mutants/run.py --check`` runs no test: for every row it reports the
  line of this tree that holds its original line (an error unless found
  exactly once), that the replacement differs, and how many tests the row
  selects, and it fails when a row does not apply. It is the check of the
  table after a change moves RTL lines; a row that does not apply is drawn
  again with ``draw.py --redraw``.

Result
  Run on 2026-12-19 from 14:11 (``dv/mutants/run.py --lazy-baseline -j 8``,
  the code of ``make mutants`` without a manifest of the tree, on commit
  78c2403, the commit of the draw; 877 s of wall time on the shared 8-core
  machine at a load average of 30 to 60): 28 mutants killed (14 control, 14
  datapath), 2 survived, none in ERROR. 19 tests ran on the unmutated copy
  (each a test that failed on a mutant) and all passed there, so every
  failure is a kill. Most mutants fell to the first test of their unit; C06
  (ctrl_ecc_ce, after 30 passing runs), C07 (idp_slow_writer, after 36),
  C13 (unpack_fmt_pad, after 16), D05 and D07 (idp_g2, after 20) needed a
  later one. The survivors ran every test of their unit, both
  configurations (C15: the 20 write DMA runs; D11: the 10 safety runs).

  ====  =================================================  ====================
  id    survivor                                           verdict
  ====  =================================================  ====================
  C15   write DMA packer: reset value of the hold flag     waived
        (``hold_q``) set to one
  D11   performance counters: read value of a select       waived
        above the counter words set to 1
  ====  =================================================  ====================

  C15: the flag holds ``wd_ready`` low from the ``wd_last`` bundle to the
  next ``pass_start``; with a reset value of one it also holds it from reset
  to the first ``pass_start``, which the sequencer issues before PRE sends a
  word, and the write DMA page defines no ``wd_ready`` before it. D11:
  lsn_safety takes the counters' read data only for the 18 counter
  addresses (``perf_hit``) and reads zero elsewhere, so the default is never
  read. Both are equal to the original in every state reachable through the
  block's ports but not at their own module's ports, so no test written
  from a unit page can tell them apart. No eqy run was made on either (at
  the module's own ports they differ: C15 in the register's reset value,
  D11 for a free select input; a proof of D11 in the context of lsn_safety
  was not set up).
  Both waivers the requirements allow are used, each with its reason in
  ``dv/mutants/survivors.tsv``. New tests: none. The same run with the two
  waivers (commit d1d0956, from 14:25, 871 s at ``-j 8``, beside a CI run):
  28 killed by the same tests, C15 and D11 WAIVED, 18 tests run unmutated,
  all passing; the target passed.

  Main received the host, read DMA, IDP, PRE and partition branches from
  14:08 on, during and after the draw. In the tree with them (commit
  8684113) the line of C09 (the read DMA's AR request, ``lsn_rdma.v``) no
  longer exists, since the read DMA's slot policy was rewritten, so
  ``make mutants`` reports C09 as ERROR there; the other 29 original lines
  are each found once. The run above is of the tree of the draw; a run on
  the merged tree was started at 14:26 and stopped at 14:29, unfinished, to
  leave the machine to the rerun with the waivers: no result on the merged
  tree exists.

  The four redrawn rows, run alone (``dv/mutants/run.py --only
  C04,D07,D08,D09 --lazy-baseline -j 3``, nice 5, on the shared machine):
  on commit 8ded5a3, 393 s, manifest order: C04 killed by
  kmem_loader1@fc (after 2 passing runs), D07 and D08 by pre_k1@fc, D09 by
  pre_mbist@fc (after 61 passing runs); on commit d3adb79 (the host-side cut
  merged, no unit RTL or unit bench changed), 85 s, each row's killer of the
  first run started first: the same four kills; on commit b53bd03 (the
  kernel bank and ECC RAM bench changes merged, no RTL changed), 84 s, the
  same way: the same four kills. Each killing test passed on the unmutated
  copy. On d3adb79 and on b53bd03 each of the 30 original lines is found
  exactly once. The other 26 rows were not run on these commits.

  The whole table with the tracker bench's latency checks and the time-out
  rule (``dv/mutants/run.py --lazy-baseline -j 2``, nice 5 on six cores of
  the shared machine at a load average of 30 to 35, ccache in the run's own
  folder, start order from the killers of the run of commit d3669c2; commit
  919687a, from 04:50, 3,819 s of wall time): 29 killed (14 control, 15
  datapath), C03 waived, no TIMEOUT, no ERROR; 22 tests ran on the
  unmutated copy (each a test that killed a mutant), all passing; the run
  passed. C13 (tracker, lookups never issued) is killed by trk_ecc@dm's own
  check in 120 s, build included ("rd_ready low in cycle 461 with no tail
  lookup due", the 461st simulated cycle), where the run of commit d3669c2
  counted a time-out of 1,815 s as its kill. Each mutant's first test was
  its killer of that earlier run except for C04, D07, D08 and D09 (no kill
  there), which ran in manifest order: D09 passed 59 PRE tests before
  pre_mbist@dm killed it (959 s), D07 and D08 took 697 s and 504 s to
  pre_k1@fc. The killers of this run are ``dv/mutants/killers.txt``
  (written by ``run.py``), so that a later run starts every mutant with its
  killer. The same faults were not run with a manifest of ``make test``, so
  this run has no figure of ``make mutants`` in CI. The last one, 1,877 s
  at five jobs (commit d3669c2), was C13's time-out (1,815 s, the run's end)
  with the other rows done beside it, 7 to 89 s each; their time goes into
  each mutant's bench builds (a unit simulation takes seconds; the first
  test on a mutant builds its bench, 20 to 45 s there), and the longest
  (C09 73 s, C11 80 s, D01 89 s) passed tests of a second bench before
  their kill, which their killer first now avoids.

  The read DMA's cut moved C09's line (the descriptor client's head-buffer
  ready) out of ``lsn_rdma.v``; ``run.py --check`` on commit cee1696 (the
  read DMA, kernel-memory and CI changes merged) found it gone and the other
  29 lines once each. C09 was drawn again there (``draw.py --redraw C09
  -j 2``; 5,269 candidates, 253 read DMA control candidates, none skipped):
  ``gnt_ok`` of ``lsn_rdma_policy.v`` with a dropped ``~`` on the
  allocation of the cycle before; the same redraw on commit c078477 gave
  the same row (only the commit label differs). The rows of the units the
  cuts changed, run alone on commit c078477 (``run.py --only
  C04,C05,C09,C10,D10 --lazy-baseline -j 2 --update-killers``, nice 5,
  each mutant's killer first, 691 s): C04 killed by kmem_loader1@fc, C05 by
  kmem_kload_ovr@dm, C09 by tb_rdma_stream@dm, C10 and D10 by
  tb_rdma_mbist@fc, each by its first test; the four killing tests passed
  on the unmutated copy. The other 25 rows were not run on that commit
  (their lines and units' RTL unchanged since the whole run of 919687a).
  With the controller-array bench on the slice partition and the MBIST bus
  copies merged (commit e7457a0, ``run.py --check``: 30 of 30 rows apply),
  the rows of the units they changed, run alone (``run.py --only
  C01,C02,C06,C07,C08,D07,D08,D09 --lazy-baseline -j 2``, nice 5, killers
  first, 579 s): C01 and C02 killed by ctrl_cluster@dm, C06 by
  pixmem_traffic@fc, C07 and C08 by pre_i8_bias@dm, D07 and D08 by
  pre_k1@fc, D09 by pre_mbist@dm, each by its first test (D09 in 43 s,
  where the whole run, in manifest order, took 959 s); the five killing
  tests passed on the unmutated copy. The rows of this tree not run on it:
  C03, C11-C15, D01-D06, D11-D15 (units unchanged since 919687a) and C04,
  C05, C09, C10, D10 (run on c078477, before these merges; the read DMA
  bench's new tests of the merge were not run on them).

Run time of CI
--------------

``bash .ci/run`` runs every step on a clean clone and aims at half an hour;
a run past 120 minutes does not land. No step, test, check or coverage
point is left out to make it faster; the time goes into fewer and cheaper
builds and into keeping every job slot busy:

- ``make lint`` runs all its checks in one pool of ``LINT_JOBS``, the
  longest first: Verilator ``-Wall`` per configuration and top (``lsn_npu``
  of both configurations first, the configurations interleaved), then
  slang, then Verible's format check, so that no kind of check waits for
  the last check of another. slang runs once per configuration with every
  top of ``lint/tops.txt`` as a ``--top`` (each elaborated with its default
  parameters, as one process per top did), so the file list is parsed once
  per configuration instead of once per top. Verilator takes one top per
  process; its time goes into the parameter stage (the SEC-DED codes'
  constant functions, about 21 of 24 s for ``lsn_part_pred`` of
  driver-monitor).
- ``make elab`` starts its checks longest first (the Makefile's
  ``ELAB_LONG``: ``lsn_npu``, the boundary check, ``lsn_part_preside``,
  ``lsn_part_input``, ``lsn_part_pcol``, ``lsn_part_pmem``, the
  configurations interleaved); the boundary check, which came last, was
  the second longest. ``read_slang`` is most of each check (in the full
  run of commit d3669c2, 320 of 375 s of the front-camera ``lsn_npu``
  check). One read of a configuration with every top as a ``--top`` takes
  as long as the reads one by one (about 255 CPU seconds for the 25 tops
  of driver-monitor, against 256 s for the tops one by one), so each check
  keeps a process of its own.
- The boundary check (synthesis page, Registered partition boundaries)
  reads no wrapper of its own any more: each wrapper's elaboration check
  runs it on the design its ``read_slang`` gave (saved before the checks,
  loaded again after them), and the pair ``<cfg>:bnd`` only checks the
  wrappers that are not tops of ``lint/tops.txt`` (none today), so it now
  comes last in ``ELAB_LONG``. Its read was 135 of its 174 CPU seconds at
  driver-monitor (``yosys -t`` log, commit b46ee24's tree, this machine
  loaded); ``read_slang`` is 108 of 124 CPU seconds of the driver-monitor
  ``lsn_npu`` check and 69 of 74 of ``lsn_part_preside``'s. ``make elab
  CONFIGS=dm JOBS=2``, b46ee24's tree against ebcaa85's, side by side:
  479.7 against 340.5 CPU seconds (1,789 against 1,587 s), every check ok,
  the 21 wrappers' boundary lines (bits checked, exempt, PASS) the same as
  those of ``syn/bnd_check.tcl`` alone. Front-camera was not run.
- In ``bash .ci/run``, ``make lint`` and then ``make elab`` run beside
  ``make test`` at nice 10: they read no test result and the tests none of
  theirs, they take the cores that the tests leave idle (the
  single-threaded Verilator phase of a bench build holds its job slots),
  and the tests keep their cores. Their output follows the test step's;
  the summary gives each step's own time.
- One build serves the tests and the coverage (section Coverage).
- ``dv/run_tests.py`` groups the tests that build the same bench (a
  Verilator test's build key, a Python driver and its configuration). The
  family's opener builds the bench; its other tests start when the opener
  has passed, so no job slot waits on a build lock (when the opener fails,
  the family's next test opens it again). An opener's time limit adds the
  bench build's limit (``--build-timeout``) to the driver's. Tests start by
  the longest path of work they begin, longest first: for an opener its
  bench build, its own run and the longest run of its family's other tests,
  for any other test its own run. The figures come from the times table of
  an earlier run (``--times``, by default ``dv/test_times.txt``, a run's
  ``<build>/test_times.txt`` committed; each run writes one, with every
  test's seconds and the part spent building a bench); a test it does not
  name takes its family's median, a family it does not name fixed estimates
  (a top-level bench build the longest step of the run). An opener takes up
  to two job slots (the top-level bench four) and compiles that many files
  at a time, so builds count against the job limit. The start order changes
  no test command, bench or seed.
- The model's C++ goes into a fixed number of files (``--output-groups``: 2
  for a unit bench of a Python driver, 8 for the top-level bench; one file
  for the benches of the runner's own Verilator tests, below), so the
  generated files do not depend on the job count; the job count is left out
  of the bench stamps. Every bench compiles its fast-path code with ``-O1`` instead of
  Verilator's ``-Os``: a third of the compile time, the same run time (the
  top-level bench of driver-monitor: 446 against 1,104 CPU seconds of
  compile; top_random_s1 62.3 against 64.3 s, top_cover 37.6 against
  36.4 s, each run's coverage data byte for byte the same). In ``make test``
  of ``bash .ci/run`` with two jobs on two cores of the loaded machine (nice
  5), the front-camera top-level bench built in 602 s (Verilator 101 s, the
  C++ 493 s; commit a2365d6); at ``-Os`` (commit fc55597) the same build had
  not finished when its first test timed out after 3,600 s. The benches of
  the runner's own Verilator tests (``dv/run_tests.py``, not the Python
  drivers) compile their fast path with ``-O0``: their families run about
  a second in all against a build of a minute or more (the full run of
  commit d3669c2: 1,431 s of builds, 67 s of runs over 44 such benches).
  ``tb_rdma`` (front-camera, coverage on, no ccache): 156 against 90 CPU
  seconds of build, its 14 runs 3.1 against 15.2 CPU seconds, every run's
  coverage data byte for byte the same.
- Those benches of the runner's own tests have their model in one C++ file
  (``--output-split 0``, Verilator's ``__ALL.cpp``; ``dv/lib/vbuild.py``,
  ``ONE_FILE_ARGS``): with the fast path at ``-O0`` the slow path is at
  ``-O0`` as well, so one compile replaces the split files, which each take
  the headers, and the two precompiled headers that only a split build
  makes. Measured on commit 14de1c4's tree against b46ee24's (this
  machine, loaded, no ccache, coverage on, ``dv/run_tests.py -j 2``): the
  41 driver-monitor tests of ``tb_bnd_grp``, ``tb_safety``, ``tb_seq`` and
  ``tb_wdma`` built their four benches in 229.8 against 157.7 CPU seconds
  (each bench's figure includes about 27 s for the runtime library, which
  ccache serves in CI), their runs took 30 against 31 CPU seconds, and all
  41 coverage files are byte for byte the same; ``tb_rdma`` of
  driver-monitor: 115.3 against 84.6 CPU seconds of build, its stream and
  restream runs' coverage data and output the same. The Python drivers'
  benches keep two groups: at ``-O1`` the one file compiles the slow path
  at ``-O1`` too (``tb_pre``, driver-monitor: 121.6 against 119.0 CPU
  seconds, no gain). Mutants C15 and D10, whose tests use such benches,
  were run with it (``dv/mutants/run.py --only C15,D10 --lazy-baseline -j
  2``, commit 9c6c5bb): both killed by their killers, the unmutated tests
  passing.
- ccache (``bash .ci/run``) serves the runtime objects that every bench
  compiles alike and, in ``make mutants``, every file of a mutant's bench
  that the mutation leaves unchanged: the mutants build their benches as
  ``make test`` does, coverage instrumentation included.
- A mutant stops at its first failing test; its tests start with the one
  that killed it in an earlier run (``dv/mutants/killers.txt``, when
  present), then by the unmutated run's coverage of the mutated line.

Where the CPU time goes, and two cores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A machine of N cores kept busy takes about CPU / N seconds of wall time, so
the two-core question is one of CPU seconds (user + system). The runner
counts them: every command's CPU seconds, its waited-for descendants
included, go to its test, a bench build's apart (``<build>/test_times.txt``,
columns four and five; the manifest's ``cpu_seconds`` and
``build_cpu_seconds``; one ``CPU seconds:`` line before the last). ``bash
.ci/run`` gives each step's CPU seconds and their sum over two as the
two-core lower bound in its summary. The figures below were measured on the
tree of commit ca6d732 (b46ee24 and ebcaa85 for the changed runner and
elaboration; their RTL and benches are ca6d732's) on this machine while a layout, other
syntheses and other simulations ran (load average 17 to 33 on eight
cores): a CPU second there does somewhat less work than on an idle machine,
so before/after pairs ran side by side. No ccache unless stated.

- Top-level bench, driver-monitor, coverage on (``dv/run_tests.py -k
  '^top_3x3_directed@dm$' -j 2 --coverage``, ``/usr/bin/time -v``): 510 CPU
  seconds with the test's run; Verilator 82 s (its own report), the C++
  443 s, of which the runtime library 30 s (served by ccache in CI) and
  the two precompiled headers 18 s. The model is 70.6 MB of C++ in 234
  files; 78,446 line and branch counters.
- top_random_s1@dm: 63 CPU seconds. In a ``perf record`` profile of it
  the model's evaluation functions are 72% of the simulator's samples,
  ``_eval_sample`` (the sampled values of the concurrent assertions) 7%,
  the assertion-control calls into the runtime library
  (``VerilatedContext::assertCtlGet``, ``assertOnMask``) 5%, the maps of
  the timing queue and of the AXI memory model and ``malloc`` about 6%, the
  bench's classes 2%; z3, the solver behind ``randomize()``, takes another
  9% of the test's samples. The coverage counters cannot be told apart in
  it; by count they are 3.7e9 increments in this run, 90% of them in
  ``rtl/``.
- Top-level tests have almost no fixed cost per run (top_mbist@dm: 0.9 s
  in the committed times table): their CPU is the simulated cycles.
- A unit bench of a Python driver (``tb_pre``, driver-monitor, coverage
  on): 121.6 CPU seconds, Verilator 27 s, the runtime library 27 s, the
  precompiled headers 12 s, the model's files 55 s.
- A Python generator: ``import scipy.signal`` alone takes 2.4 CPU seconds
  on this machine (NumPy alone 0.5 s); ``tests/cases/lsn_case.py`` imports
  it at module level, and every top-level directed test (``gen_case.py``
  and ``check_case.py``) and every test of the PRE, IDP, unpacker and
  controller drivers (their generators import ``lsn_case``) pay it once or
  twice, about 450 imports in a run.
- ``make elab``: see ``make elab`` above (``read_slang`` most of each
  check).

Measured and not taken:

- ``OPT_GLOBAL=-O2`` for the runtime library (the assertion-control
  calls): top_random_s1@dm 62.09 against 62.25 CPU seconds at ``-Os``, the
  coverage data the same; no gain.
- ``OPT_FAST=-O2`` for the top-level bench: its C++ had taken 847 CPU
  seconds on 15 of its 27 files (443 s for all of them at ``-O1``) when the
  compile was stopped; two such builds a run cost more than a plausible
  gain on the top-level runs, and its run speed was not measured.
- One C++ file for the drivers' ``-O1`` benches (above): no gain. One
  output group instead of two for them: ``tb_pre`` of driver-monitor built
  in 100.0 against 103.2 CPU seconds side by side, 3%, left as it is (a
  changed group count rebuilds every driver bench and changes what ccache
  can serve a mutant).
- Verilator's own ``-O0`` (no model optimization) for the runner's benches
  with one file: ``tb_rdma`` of driver-monitor 103.2 against 84.6 CPU
  seconds of build (Verilator 11.5 against 16.6 s, the larger C++ more than
  that).

- Verilator's own ``-O3`` for the top-level bench of driver-monitor: build
  527.4 CPU seconds (Verilator 83 s, 80.3 MB of C++) against about 525 at
  ``-O1``; top_random_s1@dm 61.9 against 63.6 CPU seconds side by side, the
  same output, the same coverage points hit, but 46 of the 7,455 points of
  its coverage file with other counts (a branch of ``lsn_ram_1p`` in the
  slices 12 against 16): 3% of a run, and the coverage data no longer byte
  for byte the same, so not taken.

Not measured: hierarchical verilation of the MAC group.

On two cores: ``bash .ci/run`` takes JOBS from ``nproc`` (2), so the
runner runs two tests at a time and a family's opener takes both slots for
its bench build (``min(JOBS, 4)``); the single-threaded Verilator phase of
a build leaves a core to lint and elab, which run beside the other steps
at nice 10, and coverage, formal and mutants start as soon as the test step
ends, beside whatever lint and elab still have to do. The limits fit two
cores with room: a bench build 3,600 s (the front-camera top-level bench
built in 602 s on two cores of the loaded machine), a Python test 3,600 s
plus the build's for an opener, a top-level run 1,500 s or, for the
``make perf`` tests, 3,000 s (the longest, top_perf_dens32, took 838 s in
the committed times table).

Two-core projection (an estimate, not a run): the two-core run of commit
3bccac0 (lint 291, test 6,593, elab 770, coverage 24, formal 4 s, pinned
to two cores) bounds its steps at 15,364 CPU seconds (two cores times each
step's wall time), the test step's at 13,186; the replay of its test times
in today's start order, 5,587 s, puts the test step's CPU nearer 11,200 s,
and the steps' near 14,900 s. make mutants took 199 s on eight cores (at
most 1,592 CPU s). The changes of this section take about 1,100 CPU
seconds off a run: the runner's benches in one file, about 18 s of build
on each of some 25 benches big enough to be split and on the mutants'
rebuilds of them (about 680 s); the boundary check's reads, 139 s of make
elab at driver-monitor, measured, and by the ratio of the earlier wall
times about twice that at front-camera (about 420 s). That leaves between
about 13,800 and 15,900 CPU seconds with mutants: 115 to 132 minutes on two
cores kept busy. CI's 120 minutes are not reliably met; the largest parts
left are the top-level runs (about 6,000 CPU s) and the bench builds (about
5,000 CPU s). A lazy import of ``scipy.signal`` in
``tests/cases/lsn_case.py`` (only the two functions that call
``correlate`` need it) would take about another 800 CPU seconds off without
changing a result; that file is not changed here. Measured on a copy of
the tree with that import moved into a function (not committed): 16 PRE
tests of driver-monitor (``dv/run_tests.py -j 2 --coverage``, the bench
built before) took 46.3 CPU seconds with the import at module level and
17.4 with it deferred, 1.8 s a test, every coverage file byte for byte the
same; ``import lsn_case`` alone 2.4 against 0.5 CPU seconds.

Tests of a zero input group stride
----------------------------------

``lsn_test_err_zstride`` (``top_err_zs_min``, ``_max``, ``_grp``, ``_i8``,
``_pass2``; fc and dm), written from the descriptor page (Region rules: a
stride of zero never fails), the stream format page (Memory layout: a read
past the stride, at the first byte after the group's region, so IN_BASE
for every empty region), the sequencer page (Errors, abort and drain;
Events) and the safety page. The layer (3x3, padding 1, NOUT = NP = 16,
IN_GROUP_STRIDE 0, DESC_CRC rewritten, the valid stream left at IN_BASE)
heads a chain of two, WATCHDOG_LIMIT 20,000; min and max are the corners of
H 4..7, W 4..8, NIN 2..8 (one group), grp, i8 and pass2 draw the shape on
their seeds (several groups; INT8 with VERSION 0x02; NOUT 32 in two
passes). Checked: the model's FORMAT_ERR at IN_BASE, the write-back
{LAYER_TAG, 8'h00, FORMAT_ERR} with OUT_BYTES 0, LAST_STATUS and LAST_DESC,
the second layer not run, ERR_STATUS exactly FORMAT, ERR_FIRST and
ERR_FIRST_ADDR, no fault output, IRQ_STATUS ERROR, CHAIN_DONE and
LAYER_DONE, idle with nothing outstanding, then a good layer by the
scoreboard.

Run with ``dv/run_tests.py -j 2 -k '^top_(err_zs|err_fmt_stride)'``. On
commit 23a1ddf (the RTL of ea6b207): top_err_fmt_stride passed (fc, dm);
all ten zero-stride runs failed, nine by the watchdog (ERR_STATUS 0x2000,
ERR_FIRST source WATCHDOG, ERR_FIRST_ADDR 0, fault_ue, LAST_STATUS FAULT,
no write-back, IRQ_STATUS 0x1e), top_err_zs_pass2@dm at the first core
clock edge (the RAM checker's a_same_addr on the random initial state of a
reset synchronizer that starts at zero, since skipped at the first edge:
lsn_ram_1r1w_chk). On commit 49b826c (with the unpacker's zero-stride
change merged): 11 passed, top_err_zs_pass2@dm failed at that first edge;
that scenario with seed 5 at driver-monitor (``run_top.py`` alone) passed.
With the checker change (commit 51df567): top_err_zs_pass2@dm passed, and
the directed 3x3 layer passed with seeds 1 to 12 at driver-monitor; the
whole suite runs in the CI run of the landing tree.
