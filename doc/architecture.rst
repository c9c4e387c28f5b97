Lesath-NPU architecture
=======================

Lesath-NPU is a sparse convolutional neural-network inference accelerator for
automotive camera SoCs. It reads a layer's input feature map from system memory
in sparsity-map compressed form, decodes it on the fly, feeds only the non-zero
pixels to an array of 16-bit multiply-accumulate (MAC) blocks, rescales the
results and writes the output map back in the same compressed form, so that
the next layer reads it directly. The compute core follows the NullHop
accelerator (NullHop paper, sections III-A to III-D); the host interface,
memories, safety mechanisms and configurations are this project's.

Block diagram
-------------

::

            clk_bus (400 MHz)              |                    clk_core (500 MHz)
                                           |
   APB4  ---> lsn_apb_cdc (bus half) ======|==> lsn_regs <--> lsn_seq (1) <--> lsn_safety (12)
                                           |                    |  layer/pass cfg, flush
   AXI4  <--> lsn_axi_cdc: AR R AW W B ====|==> lsn_rdma (2) --+--> lsn_unpack (3) --> lsn_pixmem (4)
   manager    (five async FIFOs)           |        |          |         |               ^
                                           |        |          |     lsn_trk (5) <--> lsn_idp (6)
                                           |        |          |                         |
                                           |        +--> lsn_kmem_loader (7)         lsn_alloc (8)
                                           |               |  kernel banks              | lane FIFOs
                                           |               v                            v
                                           |        C slices: lsn_ctrl (8) + 16 x (lsn_kbank (7) + lsn_mac (9))
                                           |                            | column hand-off (credits)
                                           |                            v
                                           |    lsn_wdma (11) <------ lsn_pre (10)
   irq, fault_ce, fault_ue, qreq_n/qaccept_n/qdeny/qactive, scan_en, scan_mode, MBIST port

Clock domains
-------------

Two clocks: ``clk_bus`` (400 MHz, 2.5 ns) for the AXI4 manager and APB4
target ports, and ``clk_core`` (500 MHz, 2.0 ns) for everything else. Only the
bus halves of the two crossings run on ``clk_bus``: the AXI crossing is one
asynchronous FIFO per channel (Gray pointers; depth 16 for R and W, 8 for AR,
AW and B) and passes one beat per bus cycle without a bubble; the APB crossing
is a toggle request/acknowledge handshake that holds PREADY low until the core
register block answers. Each domain has its own reset synchronizer
(asynchronous assert, synchronous release); ``scan_mode`` bypasses them. The
integration page lists every crossing and the common cell that carries it.

Data flow of one layer
----------------------

1. Software writes a chain-head descriptor address and rings the doorbell. The
   sequencer (seq) fetches descriptors through the read DMA, keeps up to four
   ahead of the running layer (with parity), validates each and computes the
   derived layer fields (output size, stripes, segments per row).
2. Unless the descriptor sets NO_FENCE, the layer waits for the last write
   response of the previous layer. Then, per pass, the read DMA streams the
   pass's part of the kernel blob into the kernel loader (weights into the
   kernel banks, biases into PRE) while it streams the input channel groups to
   the unpacker.
3. The unpacker parses each compressed row, writes it line-aligned into the
   pixel-memory ring and records the row's start line in the input tracker.
4. The IDP manager decodes one stripe per output row (or output row pair when
   pooling): one row FSM per stripe row, each reading its compressed row from
   pixel memory and emitting the non-zero pixels with their channel and
   column, column by column, up to four pixels per cycle. Rows and columns in
   the padding cost nothing.
5. The pixel allocator routes every pixel to lane ``c mod K``. Each slice
   controller iterates the pixel's valid kernel taps, one per cycle, and
   broadcasts kernel address and accumulator slot to its 16 MAC blocks; each
   MAC block multiplies the pixel by its own output map's weight.
6. When a lane moves to a later column, its MAC blocks hand the finished output
   column to PRE in the same cycle as the next product. PRE grants each slice
   four column-buffer credits (``LSN_PRE_CREDITS``), so lanes may be up to
   three columns apart. The architecture decisions named two; the measured
   credit loop (hand-off to usable credit) is about ten core cycles, and with
   two credits a slice could hand off one column per five cycles, against the
   2.7 cycles per column that the write side takes on the 1x1 write-target
   layer (PRE page). PRE sums the K partial
   sums of each output map, adds the bias, shifts with rounding, saturates,
   applies ReLU and 2x2 max-pooling, and encodes 16 pixels a cycle into
   segments and values.
7. The write DMA packs the words into 16-beat bursts and issues a burst only
   once its data is buffered. When every pass is done, the sequencer writes
   the layer's status, byte count and CRC-32 signatures back into the
   descriptor and raises the interrupt if asked.

Rescale arithmetic
------------------

Per output value, in this order: the K partial sums and the bias are added
modulo 2^32 (int32 wrap, so the result does not depend on the order of the
products); when SHIFT > 0, 2^(SHIFT-1) is added exactly (33-bit, no wrap) and
the sum is shifted right arithmetically by SHIFT; the result saturates to
int16; ReLU clamps negatives to zero when enabled; 2x2 max-pooling follows
when enabled. The architecture decisions name the rounding add without saying
whether it wraps; it is exact here because a wrap there would turn the
largest positive sums negative just before saturation.

Workload mapping
----------------

K = 2^CLUSTER_LOG2 lanes (K in 1, 2, 4, 8 and K <= C). Slice s is in lane
``s mod K``; its MAC block i computes pass-local output map
``(s >> CLUSTER_LOG2)*16 + i`` over the input channels ``c`` with
``c mod K`` equal to its lane, so one output map is the sum of K MAC blocks in
K adjacent slices (a cluster). Clustering splits a kernel that does not fit one
bank; a layer with more output maps than ``M/K`` runs in several passes, each
re-streaming the input unless it stayed resident in pixel memory.

Units
-----

====  ========================================  ========  ====================================================
#     unit                                      folder    rate sustained
====  ========================================  ========  ====================================================
1     descriptor queue and layer sequencer      seq       --
2     read DMA                                  rdma      one R beat per bus cycle
3     stream unpacker                           unpack    one beat per cycle (8 words; 4 on driver-monitor)
4     pixel memory                              pixmem    one write and one read per bank per cycle
5     input tracker                             trk       --
6     IDP manager                               idp       2 pixels per row FSM, 4 per cycle out
7     kernel memory and loader                  kmem      8 weights per cycle in
8     pixel allocator and controllers           ctrl      1 pixel per lane per cycle
9     MAC array                                 mac       1 product per MAC block per cycle
10    PRE (reduction, rescale, pool, encode)    pre       16 values per cycle
11    write DMA                                 wdma      one W beat per bus cycle
12    safety and diagnostics                    safety    fault output within 16 cycles
====  ========================================  ========  ====================================================

Each unit's page gives its microarchitecture; the interfaces page fixes the
ports between them.

Top level and partitions
------------------------

``lsn_npu`` is built from the layout partitions of the architecture
decisions (section 12) and holds nothing else but the two reset
synchronizers: ``lsn_part_host`` (crossings, registers, Q-channel, sequencer,
both DMAs, safety, in four partitions: bus, sequencer, read DMA, write DMA),
``lsn_part_input`` (unpacker, pixel memory, tracker, IDP
manager, allocator), one ``lsn_part_slice`` per slice (controller, kernel
banks, MAC blocks) and ``lsn_part_preside`` (the PRE side: the kernel
loader with the bias file, a column partition per slice, PRE's reduction and
its encoder, partitions page). Every
signal from one partition to another leaves a flip-flop: control pulses reach
the datapath partitions one cycle after the host-side units, the group and
lane streams run on credit links, the kernel and word streams through a skid
buffer at each end, and events, status levels and MBIST read data through
one output register. The partitions page gives the boundary cells, their
latencies and the clear windows after a flush.

Configurations
--------------

==========================  ======================  ======================
figure                      front-camera            driver-monitor
==========================  ======================  ======================
MAC blocks M                128                     32
slices (controllers) C      8                       2
pixel memory                512 KB in 8 banks       64 KB in 4 banks
weights per kernel bank     4,096                   1,024
AXI data width              128 bits                64 bits
kernel size                 1x1 to 7x7              1x1 to 7x7
H and W                     up to 512               up to 512
input channels              up to 1,024             up to 1,024
channel groups              up to 8 of up to 128    up to 8 of up to 128
output channels             up to 1,024             up to 1,024
==========================  ======================  ======================

One RTL serves both: the configuration is one define (see ``lsn_config.vh``)
and every derived width is a localparam in ``lsn_defs.vh``.

Memories
--------

===================  ==============================  =====  ==========
memory               front-camera                    ports  protection
===================  ==============================  =====  ==========
pixel memory         32,768 lines x 128 b, 8 banks   1RW    SEC-DED
kernel banks         128 x 4,096 x 16 b              1RW    SEC-DED
input tracker        512 rows x 8 groups x 15 b      1R1W   SEC-DED
read reorder buffer  16 slots x 16 beats             1R1W   SEC-DED
read staging buffer  8 groups x 256 beats            1R1W   SEC-DED
write burst buffer   at least 2 bursts               1R1W   SEC-DED
descriptor slots     4 x bytes 0x00-0x3F and flags   1R1W   parity
PRE column buffers   8 slices x 8 x 4 words x 137 b  1R1W   SEC-DED
PRE chunk FIFO       32 x (137 b + 144 b)            1R1W   SEC-DED
bias register file   16 banks x 128 x 33 b           1R1W   parity
===================  ==============================  =====  ==========

Every RAM sits behind a common wrapper with ``scan_en`` and an MBIST port.
The platform's macros are one-port without a write mask, so every writer
assembles whole words.

Timing
------

The core clock period is 2.0 ns and the bus clock 2.5 ns at the slow corner.
Each pipeline stage holds at most one 32-bit add, one multiplier stage, one
SRAM access or one ECC decode. Broadcasts to the 16 MAC blocks of a slice use
registered copies per slice; back-pressure reaches the MAC array only through
PRE credits and the lane FIFOs.
