# Lesath-NPU

Lesath-NPU is a sparse convolutional neural-network inference accelerator IP
for automotive camera SoCs: 16-bit fixed-point MAC blocks with 32-bit
accumulation, fed only with the non-zero pixels of feature maps that it reads
and writes in sparsity-map compressed form (the NullHop format), with an AXI4
manager, an APB4 register target, SEC-DED protected memories and safety
diagnostics. Target: 128 MAC blocks at 500 MHz in ASAP7 (front-camera).

```
  clk_bus 400 MHz       |                 clk_core 500 MHz
 lsn_part_host: lsn_part_bus | lsn_part_seq, lsn_part_rdma, lsn_part_wdma
   APB4 -> apb_cdc =====|=> regs <-> seq <-> safety -----> fault_ce/fault_ue, irq
   AXI4 <-> axi_cdc ====|=> rdma ---------------+          wdma
      (5 FIFOs)         |    |                  |            ^
 - - - - - - - - - - - -|- - | - - - - - - - - -|- - - - - - | - - - - - - - - - - - -
                             | group link       | kernels    | words
 lsn_part_input              v                  v            |    lsn_part_preside
   lsn_part_unpack: unpack   lsn_part_kload:   lsn_part_pcol x C (column buffers),
   lsn_part_pmem: pixmem,      kernel loader,  lsn_part_pred (reduce, bias add),
     write queue               bias file       lsn_part_pact (rescale, ReLU, pool),
   lsn_part_idp: IDP control,  |               lsn_part_penc (encode)
     trk, FIFOs, merge         |                 ^
   lsn_part_rowfsm x 8         |                 |
   lsn_part_alloc              |                 |
 - - - - - -|- - - - - - - - - -|- - - - - - - - | - - - - - - - - - - - - - - - - - -
            | lane links (credits)              | kernel     | column hand-off
            v                                   v writes     | (credits)  slice x C:
   controller (lsn_part_sctl) -> 8 x MAC group (lsn_part_macgrp:
                                 2 x (kernel bank + MAC block)) -+
```

## Configurations

| | front-camera (main) | driver-monitor (smallest) |
|---|---|---|
| MAC blocks / controllers | 128 / 8 | 32 / 2 |
| pixel memory | 512 KB in 8 banks | 64 KB in 4 banks |
| weights per kernel bank | 4,096 | 1,024 |
| AXI data width | 128 bits | 64 bits |

Both: kernels 1x1 to 7x7, maps up to 512x512, up to 1,024 input channels in up to
8 groups and 1,024 output channels, 40-bit addresses.

## State of the block

All twelve units are built, wired into `lsn_npu` and tested. The top level runs
layers end to end through AXI, unpacker, pixel memory, decoder, controllers,
MACs, PRE and write DMA in both configurations, and its output agrees bit for
bit with the SystemVerilog reference model and with the independent Python path
(`scipy.signal.correlate`, `zlib.crc32`): directed layers, the named workloads
(a five-layer event-histogram classifier, a 36x36 face detector, mixed 1x1 to
7x7 layers, VGG-style layers with 256 and 512 input maps, 7x7 padding with
pooling on odd sizes, cluster reduction with Nout < M), chains, random chains
with back-pressure and error responses, an abort or a watchdog fire with reads
outstanding followed by an immediate restart, reset under traffic, a slow input
stream, the Q-channel handshakes and the performance counters checked against
what each layer implies. The Q-channel accepts only once `irq`, `fault_ce` and
`fault_ue` have taken every event of the work that ended, so the SoC may stop
the core clock at the edge that lowers QACCEPTn (tested with the clock stopped
there, after chains ended by a fault and by an abort).

The top level is built from layout partitions (the partitions page), every
signal between two of them leaving a flip-flop, identical partitions one
module with their index as a tied input. The host side is six partitions
(bus side with the crossings, registers, Q-channel and safety; sequencer;
the read DMA's request, response and staging sides; write DMA), the input side five kinds (unpacker; pixel memory with
the write queue; IDP control with the tracker, pixel FIFOs and merge; eight row FSMs; allocator), per
slice a slice-controller partition and eight MAC-group partitions of two MAC
blocks with their kernel banks, and the PRE side five kinds (kernel loader
with the bias file; a column-buffer partition per slice; reduction and bias
add; rescale, pool and the chunk FIFO; encoder). Flop arrays that are read one entry at a time are in
RAMs behind the wrappers, with SEC-DED or parity, scan and MBIST: PRE's
column buffers, chunk FIFO, bias file and pool state, the sequencer's
descriptor slots and the read DMA's staging buffer. The read DMA shares its
reorder slots by a lease per input group, so multi-group layers read at the
single-group rate; the IDP row FSMs prefetch the next group's lines.
Descriptor validation checks where each region ends, and the write DMA
reports a B that comes before its burst's last W.

Next release, built and run at the top level in both configurations (the
known-issues page lists what fails):

* INT8 mode with two products per multiplier (descriptor VERSION 0x02,
  CTRL.INT8): INT8 streams parsed by the unpacker at the beat rate with the
  pad-byte check, INT8 values extracted by the row FSMs at the same rate, the
  INT8 kernel blob, two accumulator sets per MAC block fed from the two 16x8
  halves of its one multiplier, PRE with both maps of each block (up to 256
  maps per pass on front-camera), saturation to [-128, 127] and the INT8
  encoder. Checked bit for bit by the scoreboard (SystemVerilog model) and the
  Python path (NumPy int8, `scipy.signal.correlate`, `zlib.crc32`): directed
  INT8 layers (3x3, a chain, 7x7 with pooling on odd sizes, K=2, K=8),
  random INT8 chains, the mode cover points and the INT8 stream and version
  errors through the top.
* Compressed sparse weights (CTRL.WCOMP, KERNEL_BYTES): the kernel stream
  read up to KERNEL_BYTES, expanded by the loader (two chunks per cycle where
  a segment's chunks pair), each pass starting where the previous one ended,
  the format checks reported as a layer error (LSN_ES_KFORMAT); a zero bank
  word (its code word all zero, flagged by the kernel bank ahead of the
  decode) keeps the multiplier's operands still. A compressed part that
  overruns the blob ends the layer as a kernel format error.
* Next-pass kernel prefetch: kernel banks in two half macros and two bias
  banks; when a pass's weights fit half a bank the loader writes pass p+1's
  kernels into the idle halves while pass p computes.

`make pnr` lays out one partition in the stock OpenROAD flow with port
budgets referred to a flop of the partition (so they follow each corner's
clock tree). Five partition kinds of this tree are laid out and meet every
figure (every net routed, no router DRC violation, setup and hold slack >= 0
at both corners): the MAC group (its fifth layout), the slice controller, the
allocator, the encoder and the bus partition (its third layout, with every
crossing endpoint within its bound), each with its routed netlist passing the
3x3 layer in place of its RTL; with the bus partition's netlist in place the
Q-channel stopped-clock tests (top_qch_stop, top_qch_irq) pass too. The other
partition kinds (the host side's sequencer, the read DMA's three and the write DMA, the input side's
unpacker, pixel memory, IDP control and row FSM, the PRE side's kernel
loader, column, reduction and activation partitions) have no layout yet. Synthesized alone (`make synth-unit`, driver-monitor), every
partition is within the 40,000-cell limit: the pixel-memory partition is now
cut in two (31,500 and 19,931 cells), PRE's reduction partition in two (15,206
and 29,549), and the kernel loader's beat decision is formed from flops (its
partition +477.1 ps before placement, -44.5 ps before the change); the other
partitions' slack alone is on the synthesis page. The whole chip was last
synthesized before these changes (`make synth-dm` on commit a0c070f: core
-155.6 ps on that loader path) and front-camera before the partition cuts;
release 1.0 is not declared. Depthwise and strided convolution, the fused
residual add and on-chip layer chaining are not built. Everything missing or
missed is listed plainly in the known-issues page.

Every error class (ECC of each RAM kind, parity, stream format, pixel-memory
overflow, watchdog) is raised through the top level by its own test, which
checks the captured source and address, the fault outputs and how the chain
ends.

Timing constraints (integration page, Timing constraints): every path between
the two clocks is bounded by a 2.0 ns maximum delay (`syn/lsn_cdc.sdc`, read by
the hand-off SDC, the unit SDC and the bus partition's layout SDC; no
asynchronous clock groups), apart from the setup views through `qactive` (the
OR of a core and a bus flop, with an output budget on each clock), which that
file sets false with their reason, and the crossing reports of `make synth-unit` and
`make pnr` list the bounded paths of each direction. The AXI crossing drives
the AR, AW and W ports from bus-domain skid buffers. The hand-off SDC
`syn/lsn_npu.sdc` gives every port a maximum and a minimum delay, the inputs a
driving cell and the outputs a load; its port checks were timed once on a
synthesis of `lsn_npu` with the partitions that hold no top-level port as
black boxes (synthesis page), not by a make target.

## Measured results

Each figure names the make target that measured it; figures are in cycles from
simulation unless stated otherwise.

| figure (front-camera unless stated) | result | target | make target |
|---|---|---|---|
| MAC-active after the initial load, 3x3, 128 in, 128 out, 50% density, 16x16 map: MAC_ACTIVE / (M x BUSY cycles) from the layer's first product to its last, as PERF snapshots about every 100 bus cycles see them (the first with products to the last in which MAC_ACTIVE grew) | 99.93% | >= 95% | `make perf` (top_perf, commit eb968f2) |
| same with 256 input maps in two groups | 99.97% | >= 95% | `make perf` (top_perf, commit eb968f2) |
| same layer at 25% against 100% density, 16x16 map | 31.46% | <= 35% | `make perf` (top_perf, commit eb968f2) |
| same, 32x32 map | 26.40% | <= 35% | `make perf` (top_perf_dens32, commit eb968f2) |
| read-channel utilization, 150-cycle memory latency, kernel and input load, 1 / 2 / 4 / 8 input groups | 91.96% / 91.14% / 92.59% / 91.76% | >= 90% | `make perf` (top_perf_groups, commit eb968f2) |
| same, whole layer from the descriptor fetch's AR, 1 / 2 / 4 / 8 groups | 91.12% / 90.31% / 91.73% / 90.91% | (no target) | `make perf` (top_perf_groups, commit eb968f2) |
| write-beat utilization, 1x1, 3 in, 16 out, K=8, 32x32 map, positive input, weights and biases (every output non-zero): W handshakes of the output streams / bus cycles from their first W to their last | 95.56% | >= 90% | `make perf` (top_perf, commit eb968f2) |
| INT8: products / (2M x cycles) after the initial load, 3x3, 128 in, 256 out, 50% density | 99.95% | >= 95% | `make perf` (top_perf_i8, commit eb968f2) |
| INT8: that layer's cycles against the same layer in INT16 mode (two passes, with next-pass prefetch) | 54.19% (161,120 / 297,311) | <= 55% | `make perf` (top_perf_i8, commit eb968f2) |
| INT8: write-beat utilization, 1x1, 3 in, 32 out, K=8 | 99.87% | >= 90% | `make perf` (top_perf_i8, commit eb968f2) |
| compressed kernel load at 25% weight density, 3x3, 128 in, 128 out: bytes / cycles against the dense load | 30.46% / 42.41% | <= 40% / <= 45% | `make perf` (top_perf_kernel, commit eb968f2) |
| MAC-active with next-pass prefetch, 3x3, 128 in, 256 out (two passes), 16x16, 50%, first to last product | 99.90% | >= 90% | `make perf` (top_perf_kernel, commit eb968f2) |
| MAC block alone (driver-monitor): cells / core slack before placement | 9,169 / +380.7 ps (9,769 / +249.9 ps before the isolation flag) | (+300 ps aim) | `make synth-unit UNIT=lsn_mac` (commit b1e01d4; d0f1873 before) |
| MAC-group partition alone (driver-monitor): cells / macros / core slack before placement | 21,031 / 8 / +666.0 ps | <= 40,000 cells; +300 ps aim | `make synth-unit UNIT=lsn_part_macgrp` (commit 3cf02f0) |
| ten partitions alone (driver-monitor), core slack before placement with `syn/lsn_unit.sdc` / with the layout budgets of `syn/lsn_part.sdc`: rdma_req, rdma_stg, penc, unpack, pcol, rowfsm, rdma_rsp, wdma, seq, bus | +626.7 / +377.4, +496.3 / +190.8 (MBIST output; functional +281.0, missed with the layout budgets), +1,030.5 / +478.2, +536.9 / +322.3, +842.9 / +240.5 (MBIST output, missed with the layout budgets), +437.5 / +347.0, +527.7 / +318.7, +765.2 / +445.1, +583.6 / +379.5, +859.1 / +428.3 ps; bus clock +1,369.0 / +369.0 ps (before the fixes: rdma_stg +50.6, unpack +258.9, rowfsm -479.2 ps) | +300 ps aim | `make synth-unit UNIT=<partition>` (commit 92030f6; rdma_stg and rowfsm af365d4, unpack bd6901b; synthesis page, Partitions alone before placement) |
| bus partition alone (driver-monitor) with the crossing bounds and the AXI output skid buffers: cells; core / bus clock slack before placement with `syn/lsn_unit.sdc` / with its layout constraints `syn/lsn_part_bus.sdc`; worst crossing path core to bus / bus to core (every one of 411 / 227 crossing endpoints bounded) | 33,272; +776.6 / +409.8 ps, +1,459.1 / +641.1 ps; +1,646.1 / +1,648.0 ps (before the skid buffers: 125 AR, AW and W payload outputs missed the bound with the layout budget, worst -13.7 ps) | >= 0 (+300 ps aim) | `make synth-unit UNIT=lsn_part_bus` (commit e2425bb; synthesis page, Crossing bounds: the bus partition) |
| hand-off SDC at the ports of `lsn_npu` (driver-monitor; partitions without a top-level port as black boxes; ideal clocks, no hold repair): worst setup WC / hold BC of bus inputs, core inputs, bus outputs, core outputs | +1,339.7 / +136.5, +1,061.2 / +91.2, +1,592.3 / -76.9, +1,219.2 / -48.7 ps (output hold before any hold repair: the flop alone does not hold 0.05 of the period) | >= 0 after the integrator's hold repair | stock-flow synthesis and OpenSTA by hand, not a make target (commit ac395c7; synthesis page, Hand-off constraints at the block's ports) |
| kernel-path area, driver-monitor, cells before (commit fc0f9ed: no INT8, compressed weights or prefetch) / after (2f2af17): loader with expander, kernel bank, bias file, read DMA | 3,316 / 33,341 (expander 27,159); 726 / 1,064; 6,770 / 7,038; 59,043 / 58,837 | (reported) | `make synth-unit` (synthesis page, Kernel path area) |
| kernel loader alone (driver-monitor), core slack before placement | +374.5 ps (26,134 cells; -387.4 ps at commit 2f2af17) | >= 0 (+300 ps aim) | `make synth-unit UNIT=lsn_kmem_loader` (commit 7eb432d) |
| kernel-loader partition alone (driver-monitor): cells / macros / core slack before placement | 35,533 / 16 / +477.1 ps (35,604 / 16 / -44.5 ps at commit ca6d732) | <= 40,000 cells; +300 ps aim | `make synth-unit UNIT=lsn_part_kload` (commit 7eb432d) |
| fault output after detection: at the safety unit, every source | 3 cycles | <= 16 | `make test` (tb_safety_errors) |
| fault output after detection at the top level, pixel-memory ECC (driver-monitor) | 5 cycles | <= 16 | `make test` (top_abort_restart, lsn_npu_chk) |
| MAC-group partition (driver-monitor, four INT16 blocks), cells after synthesis | 22,799 (16 macros); 22,567 at commit b8e2557 | <= 40,000 | `make pnr` (commit 87a9933) |
| MAC-group partition, setup at WC after the clock tree, first layout | -58.7 ps (missed) | >= 0 | `make pnr` (commit 87a9933) |
| MAC-group partition, second layout (budgets from a 450 ps virtual clock): setup at WC / hold at BC after the clock tree | +10.4 ps / -102.7 ps (missed) | >= 0 | `make pnr` (commit 1e40163) |
| same layout after global routing: setup / hold | -5.2 ps / -69.1 ps (missed) | >= 0 | `make pnr` (commit 1e40163) |
| MAC-group partition, third layout (port delays referred to a partition flop): setup at WC / hold at BC after the clock tree, after global routing | +93.2 / +0.007 ps, +26.5 / +0.009 ps; detailed route not finished | >= 0 after detailed routing | `make pnr` (commit b8e2557, source hash 1ce8ce024b7a) |
| MAC-group partition, fourth layout (two INT8 blocks): after detailed routing, setup WC / BC, hold WC / BC, DRC, unrouted | +226.3 / +456.3 ps, +59.9 / -6.9 ps (missed: 60 hand_data outputs at BC), 0, 0; 19,591 cells, 8 macros, 41.5% | >= 0, 0, 0 | `make pnr` (commit 3cf02f0, source hash 047c3b109dd6) |
| MAC-group partition, fifth layout (hold repaired to a 20 ps margin): after detailed routing, setup WC / BC, hold WC / BC, DRC, unrouted | +224.0 / +431.2 ps, +59.7 / +12.7 ps, 0, 0; 19,591 cells, 8 macros, 41.8%, 2 h 39 min, 8.9 GB: met | >= 0, 0, 0 | `make pnr PART=lsn_part_macgrp` (commit 3bccac0, source hash f01024505fe0, the present tree's) |
| netlist smoke test: the directed 3x3 layer through lsn_npu (driver-monitor) with the routed MAC-group netlist of the fifth layout in every MAC group | passed (scoreboard and Python path, output CRC 0x6caba7dd) | passes | `make pnr-smoke`'s command (dv/tests/run_top.py --netlist) on commit 0a17fbd |
| slice-controller partition (driver-monitor), first layout at 20% utilization (its 2,078 ports set the die): after detailed routing, setup WC / BC, hold WC / BC, DRC, unrouted | +222.3 / +454.8 ps, +82.1 / +8.6 ps, 0, 0; 3,468 cells, 29.4%, 26 min, 4.0 GB: met | >= 0, 0, 0 | `make pnr PART=lsn_part_sctl` (commit ca6d732, source hash e42a880b140a) |
| netlist smoke test: the directed 3x3 layer through lsn_npu (driver-monitor) with the routed slice-controller netlist in both slices | passed (scoreboard and Python path, output CRC 0x6caba7dd, busy 18,843 cycles as with the RTL) | passes | `make pnr-smoke PART=lsn_part_sctl` (commit ca6d732) |
| allocator partition (driver-monitor), first layout: after detailed routing, setup WC / BC, hold WC / BC, DRC, unrouted | +167.3 / +455.7 ps, +83.8 / +15.5 ps, 0, 0; 19,111 cells, 41.9%, 1 h 7 min, 7.2 GB: met | >= 0, 0, 0 | `make pnr PART=lsn_part_alloc` (commit ca6d732, source hash 041e17e02114) |
| netlist smoke test: the directed 3x3 layer through lsn_npu (driver-monitor) with the routed allocator netlist | passed (scoreboard and Python path, output CRC 0x6caba7dd, busy 18,843 cycles as with the RTL) | passes | `make pnr-smoke PART=lsn_part_alloc` (commit ca6d732) |
| encoder partition (driver-monitor), first layout: after detailed routing, setup WC / BC, hold WC / BC, DRC, unrouted | +283.3 / +453.1 ps, +75.7 / +16.2 ps, 0, 0; 20,957 cells, 41.5%, 1 h 23 min, 7.8 GB: met | >= 0, 0, 0 | `make pnr PART=lsn_part_penc` (commit 58d05b8 with the encoder wrapper's comment of 34ae796, source hash f84cb3bcd3a2) |
| netlist smoke test: the directed 3x3 layer through lsn_npu (driver-monitor) with the routed encoder netlist | passed (scoreboard and Python path, output CRC 0x6caba7dd, busy 18,843 cycles as with the RTL) | passes | `make pnr-smoke PART=lsn_part_penc` (same clone) |
| bus partition (driver-monitor), third layout (the Q-channel accept waiting for the pins): after detailed routing, setup WC / BC, hold WC / BC, DRC, unrouted; crossing endpoints bounded core to bus / bus to core, worst crossing slack WC | +292.0 / +460.5 ps, +60.0 / +8.3 ps, 0, 0; 395 of 395 / 227 of 227, +1,576.0 ps; 31,962 cells, 44.9%, 2 h 13 min, 11.7 GB: met | >= 0, 0, 0; every crossing bounded | `make pnr PART=lsn_part_bus` (commit e2425bb, source hash fecbb4dbfa56, the present tree's) |
| netlist smoke test: the directed 3x3 layer through lsn_npu (driver-monitor) with the routed bus-partition netlist | passed (scoreboard and Python path, output CRC 0x6caba7dd, busy 18,867 cycles as with the RTL); top_qch_stop and top_qch_irq with the same netlist: passed (top_qch_irq: 91 stops, each with irq high for the whole stop) | passes | `make pnr-smoke PART=lsn_part_bus` (commit e2425bb; the two Q-channel tests by their command with --netlist on commit 6c6492e) |
| netlist smoke test: the directed 3x3 layer through lsn_npu (driver-monitor) with the routed MAC-group netlist of the fourth layout in every MAC group | passed (scoreboard and Python path) | passes | `make pnr-smoke` (its command, dv/tests/run_top.py --netlist, on commit 0d12408) |
| driver-monitor whole chip, core / bus clock before placement (commit a0c070f) | -155.6 ps (missed: 34 endpoints in the kernel loader) / +1,379.7 ps | >= 0; +300 ps aim | `make synth-dm` |
| driver-monitor size (commit a0c070f) | 934,075 cells, 122,087 flops, 405 macros | -- | `make synth-dm` |
| driver-monitor partitions, cells after synthesis (commit a0c070f): bus, seq, rdma req / rsp / stg, wdma; unpack, pmem, rowfsm, alloc; kload, pcol, pred, penc; sctl, macgrp | 31,552, 30,560, 17,673 / 26,596 / 17,677, 27,883; 24,111, 51,711 (missed), 25,151, 18,641; 31,898, 24,488, 42,267 (missed), 20,835; 3,471, 19,952 | <= 40,000 each | `make synth-dm` (summed by instance path, synthesis page) |
| driver-monitor, the pixel-memory partition's cut: lsn_part_pmem / lsn_part_idp alone, cells / core slack before placement | 31,500 / +622.6 ps; 19,931 / +757.4 ps (51,316 / +626.7 ps before the cut, commit ca6d732) | <= 40,000 each; +300 ps aim | `make synth-unit UNIT=lsn_part_pmem`, `UNIT=lsn_part_idp` (commit 8113096) |
| PRE reduction / activation partitions alone (driver-monitor): cells / flops / macros / core slack before placement | 15,206 / 2,260 / 0 / +622.6 ps; 29,549 / 3,472 / 13 / +650.3 ps | <= 40,000 cells; +300 ps aim | `make synth-unit UNIT=lsn_part_pred`, `UNIT=lsn_part_pact` (commit 34ae796) |
| front-camera whole chip, core / bus clock before placement (commit b2e873d) | +1.2 ps / +1,373.5 ps | >= 0 | `make synth` |
| front-camera size (commit b2e873d) | 1,573,654 cells, 361 macros | -- | `make synth` |
| RTL line points / branch points hit, both configurations (commit 6c6492e) | 99.66% / 99.80% (1,170 / 1,174 and 2,018 / 2,022 source points) | >= 90% each | `make test coverage` (in the CI run below) |
| cover points, covergroup bins and cover properties (commit 6c6492e) | 170 of 171 (missed: c_ev_cb_act of the PRE activation cut's checker, listed in the known issues) | all: missed | `make test coverage` (in the CI run below) |
| mutants (seed 7411; six rows redrawn after the partition cuts): killed / waived / time-out | 29 / 1 (C03) / 0 (a time-out is no kill and fails the target) | survivors fixed or proved, at most 2 waived | `make mutants` (commit 6c6492e, in the CI run below) |
| CI, eight cores (JOBS=8, a layout of four threads beside it): lint / test / elab / coverage / formal / mutants, total | 244 (beside) / 2,411 / 1,272 (beside) / 33 / 4 / 212 s, 2,664 s; 788 passed, 0 failed; coverage 32 figures met, 1 missed and listed (c_ev_cb_act); mutants 29 killed, 1 waived (C03), 0 TIMEOUT; 17,807 CPU seconds of the steps (at least 8,903 s on two cores) | passes: passed; 30 min aim: missed (44 min; 2,033 s on commit 9fbea58 with nothing beside it) | `bash .ci/run` (commit 6c6492e) |
| CI on two cores (JOBS=2, pinned to two cores of this machine, the other six loaded): lint / test / elab / coverage / formal | 291 / 6,593 / 770 / 24 / 4 s (686 passed, 0 failed); mutants stopped unfinished | whole run <= 120 min: missed (128 min before mutants) | `bash .ci/run` (commit 3bccac0) |
| CI on two cores, projected from measured CPU seconds (that run's steps, make mutants' eight-core run, and the CPU seconds this tree takes off: the runner's benches in one C++ file, no second read in the boundary check) | 115 to 132 min (an estimate, not a run); the CPU seconds of the CI runs give at least 115 min (6,878 s, commit cf870d4, lightly loaded) and 130 min (7,779 s, b32de7d, loaded) with both cores always busy | whole run <= 120 min: not reliably met (not run on two cores) | `bash .ci/run` prints each step's CPU seconds and CPU / 2 (test plan, Where the CPU time goes; savings measured on commits b46ee24 and ebcaa85, step times of 3bccac0) |

The workload table (busy cycles and MAC-active fraction of each named
workload) is printed by `make perf`; its figures are in the test plan. The
density figure depends on the map size (see the known-issues list). The
front-camera synthesis rows are of an earlier tree, and so are the
driver-monitor whole-chip rows (commit a0c070f, before the cuts of the
pixel-memory and PRE reduction partitions). The layouts are on the synthesis
page (Layout), one section each.

## Commands

- Tests (what CI runs, through `bash .ci/run`): `make lint test elab coverage formal
  mutants` (`make ci`); `make test` builds every bench with coverage and keeps the data
  for `make coverage` and the unmutated verdicts for `make mutants`
- The main job, a 3x3 layer through the top level: `make run` (prints cycles,
  MAC-active fraction, bytes, CRCs and the comparison)
- Performance targets and the workload table: `make perf`; formal proofs: `make formal`;
  synthesis: `make synth` (front-camera), `make synth-dm`, one unit alone:
  `make synth-unit UNIT=<module>`; layout of one driver-monitor partition:
  `make pnr PART=<partition>`, then `make pnr-smoke PART=<partition>` (the 3x3 layer
  with the routed netlist in place of the partition's RTL)
- One test: `python3 dv/run_tests.py -k <regex>`; list them: `python3 dv/run_tests.py --list`

Requirements: Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys with
yosys-smtbmc and Yices, eqy, the OpenROAD flow scripts with ASAP7 (layout), Python 3 with
NumPy and SciPy (`.ci/run` installs the Python packages).

## Layout

`rtl/` (include, common cells, one folder per unit, top, `.f` lists per
configuration), `dv/` (agents, model, env, tests, unit tests, assertions),
`tests/cases/` (generated test inputs and their generators), `doc/`
(reStructuredText: architecture, interfaces, each unit, registers, integration,
test plan, known issues), `syn/` (SDC, flow settings), `lint/` (waivers with
reasons), `sw/` (register table and generator, header, driver).
