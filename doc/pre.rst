PRE: reduction, rescale, pooling and output encoder (lsn_pre)
==============================================================

Unit 10 takes the output columns that the slices hand off, sums the K
partial sums of each cluster, adds the per-map bias, rescales, applies ReLU
and the optional 2x2 max-pool, and encodes the stored output rows into the
feature-map stream (sparsity-map segments, each followed by its non-zero
values; NullHop paper, section III-D; architecture page, sections 3 and 4).
Files in ``rtl/pre/`` (list in ``pre.f``): ``lsn_pre`` (the unit: one
``lsn_pre_colslice`` per slice, ``lsn_pre_red``, ``lsn_pre_act``,
``lsn_pre_biasrf`` and ``lsn_pre_out``, connected as the partitions connect
them), ``lsn_pre_colslice`` (one slice's column-buffer RAMs, their encoders
and write pointer, the read of its 4 codewords, SEC-DED decode),
``lsn_pre_red`` (configuration, scheduler, reduction, bias add, the
column-buffer event register and the event merge, status), ``lsn_pre_fill``
(fill counts, read pointer, credits, the read command), ``lsn_pre_lanesel``
(lane select, the column-buffer events), ``lsn_pre_sched`` (column and unit
scheduler, chunk slots), ``lsn_pre_reduce`` (cluster tree),
``lsn_pre_biasadd`` (bias add and its register), ``lsn_pre_act`` (rescale,
pool, chunk FIFO, the chunk-slot return, the event register of its RAMs),
``lsn_pre_biasrf`` (bias file RAMs, parity), ``lsn_pre_rescale`` (the
receiving register, rounding, shift, saturation, ReLU), ``lsn_pre_pool``
(pool state RAMs, forwarding, max), ``lsn_pre_ckfifo`` (chunk FIFO RAMs,
SEC-DED, read pipeline), ``lsn_pre_out`` with ``lsn_pre_align`` (pixels to
segments), ``lsn_pre_encoder`` (compaction) and ``lsn_pre_pack`` (word
bundles). The partition wrappers (partitions page, PRE side) hold these
blocks: ``lsn_part_pcol`` one ``lsn_pre_colslice``, ``lsn_part_pred``
``lsn_pre_red``, ``lsn_part_pact`` ``lsn_pre_act``, ``lsn_part_kload``
``lsn_pre_biasrf`` beside the loader, ``lsn_part_penc`` ``lsn_pre_out``.

Terms of this page: C slices, K = 2^CLUSTER_LOG2 lanes, Np' maps in the pass
(``PC_NP_M1 + 1``), Q = ceil(Np'/16) map groups. Slice s is lane ``s mod K``
of group ``q = s >> CLUSTER_LOG2``; block i of slice s holds pass-local map
``m = 16q + i``. A slice is active in a pass iff ``16q < Np'``. A *unit* is
one map group q of one conv row r (0, or 1 in row-pair mode) of one column:
16 values, the work of one cycle. ``C_W`` is log2(C).
The sections up to Throughput describe INT16 mode; section INT8 mode gives
what differs when the layer's ``LC_INT8`` bit is set (two maps per MAC
block, INT8 saturation, INT8 segments).

Ports
-----

::

  input  clk, rst_n
  // sequencer
  input  flush                       // pulse: drop everything
  input  [LC_W-1:0] layer_cfg        // CLOG2, SHIFT, RELU, POOL, INT8, HCV_M1, WCV_M1,
                                     // HO_M1, WO_M1, NSTR_M1 (POOL_CEIL is in HO, WO)
  input  [PC_W-1:0] pass_cfg         // NP_M1, KHALF
  input  pass_start                  // pulse: a pass begins
  output pre_pass_done               // level: pass finished; cleared by pass_start
  output pre_idle                    // nothing held, no pass running
  // column hand-off (one per slice)
  input  [C-1:0] hand_valid
  input  [C*16*128-1:0] hand_data    // slice s block i: bits 2048s+128i+127 .. 2048s+128i
                                     // = {set 1 row 1, set 1 row 0, set 0 row 1,
                                     //    set 0 row 0}, int32 each (LSN_HAND_W = 128);
                                     // set 1 is zero in INT16 mode
  output [C-1:0] credit_ret          // pulse: one column buffer of slice s freed
  // bias write (lsn_kmem_loader)
  input  bias_valid
  input  [7:0] bias_base             // map index of bias_data word 0 (up to 2M-1)
  input  bias_bank                   // bias bank written (section INT8 mode, Bias file)
  input  [3:0] bias_be               // word j written to entry bias_base + j
  input  [127:0] bias_data           // word j (int32) in bits 32j+31:32j
  // word bundles (lsn_wdma)
  output wd_valid
  input  wd_ready
  output [127:0] wd_words            // word k in bits 16k+15:16k, word 0 first
  output [3:0] wd_count              // 1..8 valid words; words >= count undefined
  output wd_last                     // the bundle holds the last word of the pass
  // safety: bias file parity
  output par_ev                      // pulse: bias parity mismatch
  output [39:0] par_addr             // entry index (pass-local map), zero-extended
  input  inj_par                     // level: invert the parity of written entries
  output inj_par_done                // pulse in the bias write cycle that used inj_par
  // safety: SEC-DED of the column buffers and the chunk FIFO
  output ecc_ce_ev                   // pulse: corrected error(s) in this cycle
  output [39:0] ecc_ce_addr          // word of the first one (section Error addresses)
  output ecc_ue_ev                   // pulse: uncorrectable error(s) in this cycle
  output [39:0] ecc_ue_addr          // word of the first one
  input  [1:0] inj_ecc               // level: 01 flip one bit, 1x two bits, of written words
  output inj_ecc_done                // pulse in a write cycle that used inj_ecc
  output stall_output                // performance, registered
  // test
  input  scan_en                     // to every RAM wrapper
  input  mbist_en, [7:0] mbist_id, [15:0] mbist_addr, mbist_we, [143:0] mbist_wdata
  output [143:0] mbist_rdata         // OR of the RAM wrappers' MBIST read data

Parameters: ``LCW``, ``PCW`` (must equal ``LC_W``, ``PC_W``), ``C``
(default ``LSN_NUM_SLICES``; 2, 4 or 8), ``CREDITS`` (must equal
``LSN_PRE_CREDITS``, 4), ``CB_DEPTH`` (32), ``CHUNK_DEPTH`` (32) and
``BIAS_DEPTH`` (128), the word counts of the RAMs (section Storage). Every
output except ``inj_par_done``, ``inj_ecc_done``, ``mbist_rdata`` (an OR of
the wrappers' read data, each an AND of a RAM output with a flop),
``pre_idle`` (a combination of flops) and ``ecc_ce_ev`` / ``ecc_ce_addr``,
``ecc_ue_ev`` / ``ecc_ue_addr`` (the merge of two event registers, section
Error behaviour) comes from a flop.

Handshakes and rules:

* ``wd_*``: valid/ready; ``wd_valid`` and the payload stay stable until
  ``wd_ready`` (a ``flush`` drops them). A segment and its values may span
  two or more bundles; bundles hold 8 words except when PRE has no further
  word ready (then it sends what it has). Exactly one bundle per pass has
  ``wd_last``; ``pre_pass_done`` rises in the cycle after both that bundle
  was accepted and every column of the pass was consumed (columns that feed
  no stored pixel may arrive after the last word).
* Hand-off: slice s hands column n of the pass (counting over all stripes)
  into its buffer ``n mod 4``; it starts each pass with 4 credits and needs
  one per hand-off. ``credit_ret[s]`` pulses in the cycle after PRE read
  the last unit of a column from every active slice. A hand-off from an
  inactive slice or without a credit is ignored (and flagged by the checker).
* Bias writes: an entry index ``bias_base + j`` of 2M or more is dropped. The
  biases of a pass are written before its first hand-off (the loader
  finishes them before ``kl_pass_done``) and the next pass starts only after
  ``pre_pass_done``, so reads never meet writes; PRE has no interlock.
  Any base and any ``bias_be`` pattern are allowed: each entry is its own
  RAM word (section Bias file), so no write merges with stored data.
* ``flush``: every buffer, unit, segment and bundle is dropped, the
  pass ends, no credit is returned (controllers reset to 4 credits on
  flush too); ``pre_idle`` is high the cycle after. RAM contents are not
  cleared; nothing reads a word that was not written after the flush (a
  column buffer after its hand-off, a chunk entry after its chunk, a bias
  entry of map m < Np' after the pass's bias writes). A read in flight at
  the flush is dropped and reports no error.

Rescale arithmetic
------------------

Per value of map m (architecture page, section 4, in this order): ``a`` =
sum of the K partials, modular int32; ``a = a + bias[m]``, modular int32;
if SHIFT > 0, ``t = a + 2^(SHIFT-1)`` computed exactly in 33 bits (no wrap),
else ``t = a``; ``t = t >>> SHIFT`` (arithmetic, floor); saturate to
[-32768, 32767]; if RELU, ``max(t, 0)``. With POOL set, the stored pixel is the
maximum of the rescaled values of its window (rows 2y, 2y+1, columns 2x,
2x+1). With POOL_CEIL a window cut by an odd right edge (column WCV-1 even)
or an odd bottom (row 2y+1 = HCV) pools the values it has; without it that
window is dropped. The stored map is HO x WO (``LC_HO_M1``, ``LC_WO_M1``);
stored row y comes from stripe y, stripes beyond HO-1 are consumed unused.

Storage
-------

The architecture's storage rule (section 12: an array of 1,024 bits or more
read or written one entry at a time sits behind the RAM wrappers) applies
to four arrays of PRE. They are built from the plain ``lsn_ram_1r1w``
wrapper (one read and one write per cycle; scan and MBIST ports), with the
SEC-DED cells ``lsn_secded_enc`` / ``lsn_secded_dec`` (common cells page,
SEC-DED code) or a parity bit composed around it. The ECC forms of the
wrapper are not used: they decode inside every wrapper, while PRE selects
the words it needs first and decodes only those (one decoder per lane and
quarter instead of one per RAM).

==================  ========================  ===========  ========  ============
array               RAMs (lsn_ram_1r1w)       words        raw bits  protection
==================  ========================  ===========  ========  ============
column buffers      16 per slice: set t       CB_DEPTH     137       SEC-DED
                    (0, 1), row r (0, 1),     (32; 4
                    quarter k (0..3)          used)
chunk FIFO          2: half 0 (pixels 0..7),  CHUNK_DEPTH  137,      SEC-DED
                    half 1 (pixels 8..15 and  (32)         144
                    the chunk tag)
bias file           16 banks, one per entry   BIAS_DEPTH   33        parity
                    position in a map group   (128; 4M/16
                                              used)
pool state          2: half 0 (pixels 0..7),  POOL_DEPTH   137       SEC-DED
                    half 1 (pixels 8..15)     (32; 2C
                                              used)
==================  ========================  ===========  ========  ============

Word counts: the wrapper keeps a RAM of 4,096 raw bits or fewer in flops
and tiles a larger one from the platform's macros (common cells page,
Technology mapping). The depths above are the smallest that take each RAM
out of flops: 32 x 137 and 32 x 144 bits (three and four
``fakeregfile_32x46`` each) and 128 x 33 bits (one ``fakeregfile_128x64``).
The column buffers use 4 of their 32 words (``LSN_PRE_CREDITS`` buffers per
slice), the pool state 2C of 32 (section Pool state) and the bias RAMs 4M/16 of 128 (two bias banks of 2M entries: 8 on
driver-monitor, 32 on front-camera); the other words are never written or read functionally (MBIST
tests all of them).

What stays in flops, and why: the pool state's two forwarding registers
(the states written in the last two cycles, 2 x 256 bits, compared and
read in parallel); the lane registers behind the column-buffer read and the 16 biases of a unit
(pipeline registers, read in parallel by the adders); the chunk FIFO's read
pipeline (a codeword and a decoded chunk: two entries of a stalling
pipeline); the aligner's 15 held pixels and the pack word buffer (32 x 16 =
512 bits, below 1,024, and read at any word offset in parallel); counters
and pointers.

Column-buffer words. RAM (t, r, k) of slice s (index ``8t + 4r + k``) holds,
at word e (e = 0..3, buffer e), the codeword of the 128 data bits {set t,
row r of blocks 4k+3, 4k+2, 4k+1, 4k} (data bits 32u+31:32u = block 4k+u;
``hand_data`` bits 2048s+128(4k+u)+32(2t+r)+31 .. +32(2t+r)). A hand-off
writes the 8 set-0 RAMs of the slice (and in INT8 mode the 8 set-1 RAMs) at
word ``wp[s]`` in its cycle, each through its own ``lsn_secded_enc #(128)``.
In INT16 mode the set-1 RAMs are neither written nor read. The codeword
layout is the encoder's ``{p, c[7:0], data[127:0]}``.

Chunk FIFO words. A chunk is 263 bits: pixels 0..15 (16 bits each, bits
16i+15:16i), ``cnt`` (5 bits, 1..16) in bits 260:256, row end in 261, pass
end in 262. Half 0 stores chunk bits 127:0 (``lsn_secded_enc #(128)``, 137
raw bits), half 1 chunk bits 262:128 (``lsn_secded_enc #(135)``, 144 raw
bits), both at the same word address.

Bias words. Bank b (b = 0..15) holds entry ``16a + b`` at word a: bits 31:0
the int32 bias, bit 32 its parity bit (even parity over the 33 bits, so
``^word == 0`` when intact).

MBIST identifiers (``LSN_MB_ID_PRE`` = 'h10 plus the index; indices are the
same in both configurations):

=========  ===========================  ====================================
index      RAMs                         ``mbist_addr`` fields
=========  ===========================  ====================================
0 .. C-1   column buffers of slice s    [8] set t, [7] row r, [6:5]
           (index s; 16 RAMs)           quarter k, [4:0] word
C .. 7     none (front-camera has C =   --
           8; driver-monitor leaves
           2..7 unused)
8          chunk FIFO (2 RAMs)          [5] half, [4:0] word
9          bias file (16 banks)         [10:7] bank b, [6:0] word
10         pool state (2 RAMs)          [5] half, [4:0] word
=========  ===========================  ====================================

Address bits above the fields are ignored. Within an identifier, PRE gates
``mbist_en`` of each RAM with its field value, so exactly one RAM of the
group is selected; every RAM of the group carries the group's MB_ID. The
raw word is the stored codeword (column buffers, chunk FIFO and pool
state) or
{parity, value} (bias file), zero-extended to 144 bits. MBIST is meant for an
idle block: a functional access to a RAM while MBIST selects it is lost
(wrapper rule). ``scan_en`` reaches every RAM wrapper.

MBIST bus copies: ``lsn_pre_colslice`` and ``lsn_pre_act`` have a parameter
``MB_NCP`` (default 1, one bus for all their RAMs, as in ``lsn_pre``): with
it their MBIST inputs are ``MB_NCP`` copies of the bus (``mbist_en[MB_NCP]``,
``mbist_id[8*MB_NCP]``, ``mbist_addr[16*MB_NCP]``, ``mbist_we[MB_NCP]``,
``mbist_wdata[144*MB_NCP]``), which carry the same request in the same
cycle. ``lsn_pre_colslice`` with 4: column-buffer RAM n (n = 8t + 4r + k)
on copy n >> 2; ``lsn_pre_act`` with 2: the chunk FIFO on copy 0, the pool
state on copy 1 (``lsn_part_pcol``, ``lsn_part_pact``; partitions page,
MBIST bus copies).

Pipeline
--------

One unit enters per cycle; stages s0 to s9+LV do not stall (back-pressure is
handled by slot credits in front of the chunk FIFO). ``LV = log2(C)`` tree
levels. The stages are laid out for the partition cut (partitions page,
section PRE side): s1 and s4 are the registers of the boundaries between
the reduction partition and the column partitions, the s5+LV register (the
bias add's) and s6+LV (a register without logic) those of the boundary
between the reduction partition and the activation partition.

=========  ==================================================================
stage      work (each fits 2.0 ns: at most one 32-bit add, one SRAM access or
           one ECC decode)
=========  ==================================================================
s0         scheduler: column ready = every active slice holds it; issue unit
           (g, r); the read command {unit, g, r, buffer ``rp``, consume} and
           the bias request are registered
s1         read command: each slice of the unit's slice group ``q`` (slices
           ``qK .. qK+K-1``) enables its 4 RAMs of the unit (row r; INT16 set
           0, all quarters; INT8 section) at word ``rp``; the RAMs take the
           address at the end of s1
s2         SRAM access; each reading slice selects its 4 codewords in
           decoder order (a 4:1 select by mode, r and h), registered per
           slice (4 x 137 bits)
s3         SEC-DED decode, 4 decoders per slice; the corrected values are
           put in map order and registered per slice (16 x 32 bits), with
           the ce/ue flags of each decoder
s4         lane select: lane j (j < K) takes the values of slice
           ``qK + j`` (a C:1 select by q); lanes j >= K take zero; registered
           per lane (16 x 32 bits); the ce/ue flags of the unit give the
           column-buffer event (section Error behaviour)
s5..s4+LV  reduction tree over C lanes, one add per level, modular int32.
           The bias banks are read in s3+LV (group g of the unit); their
           16 words are registered in s4+LV
s5+LV      bias add (modular), registered (the unit link); parity check of
           the 16 biases read
s6+LV      the biased values registered again, no logic (the activation
           stage's receiving register)
s7+LV      rounding add, 33 bits; pool-state read of group g issued (units
           that do not start a window)
s8+LV      arithmetic shift by SHIFT, saturation to int16, ReLU; pool-state
           words read and decoded (SEC-DED), registered
s9+LV      pool: max with the pool state of group g (the decoded word, or
           the word written in one of the two cycles before, forwarded) and
           write of the new state; a unit that ends a window writes a chunk
           (16 pixels, count, row end, pass end) into the chunk FIFO instead:
           both halves encoded and written at the FIFO's write pointer at the
           end of the cycle
f0..f2     chunk FIFO read pipeline (section Chunk FIFO): RAM read, codeword
           register, SEC-DED decode into the chunk register
e0         aligner: appends the chunk to up to 15 held pixels of the row and
           emits a 16-pixel segment when it has 16 or the row ends
e1         non-zero flags, 4-level prefix sum of the flags (5-bit adds)
e2         compaction: word 0 = mask, word 1+p = value whose prefix is p
pack       word buffer (32 words): appends a group of 1..17 words, emits up
           to 8 words into the output register
=========  ==================================================================

The sum sees log2(K) adds in the tree (levels above log2(K) add zero lanes)
plus the bias add; the latency is fixed at LV+5 stages from s0 to the bias
add for every K. A unit issued in cycle t is written into the chunk FIFO at
the end of cycle t+LV+9; the earliest the aligner can take it is cycle
t+LV+13 (read in t+LV+10, codeword register at the end of t+LV+11, chunk
register at the end of t+LV+12); in the partitioned block the chunk link's
two skid buffers (partitions page) add two cycles before the aligner. A
unit is issued only while a chunk FIFO slot is free for it (slot counter:
CHUNK_DEPTH after reset and flush, -1 at the issue of a unit that ends a
window, +1 in the cycle after ``ck_slot_ret``, the activation stage's flop
that pulses in the cycle after a chunk left the chunk register, taken by
the aligner or by the chunk link; a chunk that leaves in a flush cycle
returns no slot, the counter is set full then), so the FIFO never
overflows and the non-stalling pipeline never loses a unit. The slot loop
is LV+15 cycles (16 on driver-monitor, 18 on front-camera), below the 32
slots, so the slots do not limit the rate of one unit per cycle.

Column buffers and credits
--------------------------

Per slice four buffers (parameter ``CREDITS``, equal to the controllers'
credit count) in the slice's column-buffer RAMs (section Storage), a fill
count (0..4) and a 2-bit write pointer; one read pointer ``rp`` for all
slices (all active slices hold column n in buffer ``n mod 4``). A hand-off
encodes and writes buffer ``wp`` and increments the fill; lanes may be up to
three columns apart. The RAM write is at the end of the hand-off cycle, so a
column handed off in cycle t can be read from cycle t+1, as with flop
buffers.

The fill counts, the read pointer and the credits are the scheduler's
(``lsn_pre_fill``, with the scheduler); each slice's column logic
(``lsn_pre_colslice``) keeps its own write pointer and a *guard* count of
its buffers: +1 per hand-off it writes, -1 per consume of the column
(``rc_consume`` of the read command, one cycle after the scheduler's fill
count). A hand-off is written only while the slice is active and its guard
is below 4; the fill count ignores a hand-off while it is 4. The two agree
for every hand-off that has a credit (a credit reaches the slice at the
earliest with the consume seen by the guard); a hand-off without a credit is
a protocol error that the checker flags.

Four buffers cover the credit loop: a hand-off leaves the controller in
cycle t, reaches PRE as ``hand_valid`` in t+7 (slice broadcast and MAC
pipeline), is consumed in t+8 at the earliest, and its ``credit_ret`` is
counted by the controller in t+10, so with four credits a slice can hand
off one column per 2.5 cycles, faster than the 17 words per column of a
16-map layer leave through the write DMA (about 2.7 core cycles); two
credits would limit it to one column per 5 cycles. The RAM read latency is
not in this loop: ``credit_ret`` pulses in the cycle after the column's last
unit was issued (s0 of its last unit), from the credit flop, and the RAMs
take that unit's read address at the end of the same cycle (s1, from the
read-command register loaded with the credit flop). A slice that gets the
credit hands off its next column into that buffer at the earliest 8 cycles
later (one cycle to count the credit, 7 to reach PRE), so the buffer is
never overwritten before its last read. The loop, and with it the hand-off
rate, is unchanged; the four cycles of read command, RAM access, decode and
lane select only lengthen the latency from hand-off to output words.

The scheduler starts column n when every active slice has fill >= 1, issues
its Q*R units (R = 2 in row-pair mode when the stripe's row 1 exists, else
1) and, in the cycle of the last unit, frees the column: fill decrements,
the read pointer advances (modulo 4) and ``credit_ret`` of
every active slice pulses in the next cycle, so a slice overwrites a buffer
only after its last read. A column that feeds no stored pixel (stripe beyond
HO-1, or the dropped odd right column without POOL_CEIL) is freed in one
cycle without issuing units (and without reading the RAMs).

RAM access rules that this keeps: a slice's RAMs are read only at a buffer
that holds a column (fill >= 1) and written only at a free buffer (fill <
4), so a read and a write of one RAM in one cycle never use the same word.
Only the RAMs of the unit's row and group are read in a cycle.

Chunk FIFO
----------

Write side: the pool stage's chunk is encoded (two encoders) and written at
the write pointer (5 bits); the entry count (0..32) rises. The slot counter
of the scheduler guarantees a free entry, so the FIFO has no full
handshake (``ck_wr_ready``, used by the checker, is "count below
CHUNK_DEPTH").

Read side: a stalling three-stage pipeline between the RAMs and the
aligner: A (the RAM output, which holds its word until the next read), B
(the codeword register, 281 bits) and C (the decoded chunk register, 263
bits, which the aligner sees as ``in_valid`` / ``in_val`` ...). In a cycle
with *advance* = C empty or the aligner taking C, C takes the decode of B,
B takes the RAM output (the word read in the previous advance) and, if the
FIFO holds an entry, the read pointer's entry is read (the count falls).
Without advance nothing moves and no RAM read is issued. A chunk written in
cycle n is therefore read in n+1 at the earliest and reaches the aligner in
n+4; with the aligner taking a chunk every cycle the FIFO delivers one per
cycle. A read never meets a write of the same word: an entry is read only
after its write cycle.

Bias file
---------

``lsn_pre_biasrf`` (owned by the kernel path): two *bias banks* (bank 0
and bank 1; next-pass prefetch writes the bank of pass p+1 while PRE reads
the bank of pass p) of ``MB`` = 2M entries each (INT8 passes carry up to
2M maps; INT16 passes use entries below M), in 16 RAMs of ``BIAS_DEPTH``
words (section Storage). Parameters: ``M`` = entries per bank (2*LSN_M),
``GW`` = log2(M/16) (the map-group index width: 4 on front-camera, 2 on
driver-monitor), ``DEPTH`` (128, at least 2^(GW+1)), ``LEAD`` (cycles from
request to data, LV+4: the request arrives registered, in s1). Entry e of bank k is RAM ``e mod 16`` at word
``{k, e >> 4}`` (bit GW the bank), as ``{parity, value}``.

* Write (from the loader): a beat writes, for each j with ``bias_be[j]``
  and ``e = bias_base + j < M``, RAM ``e mod 16`` at word ``{bias_bank, e
  >> 4}`` with ``{parity, bias_data word j}`` (``bias_base`` 8 bits, entry
  of word 0; an entry of M or more is dropped); the four entries of a beat
  are in four different RAMs (a 4:1 select by ``(b - bias_base) mod 16``).
  While ``inj_par`` is high the parity bit of every entry the beat writes is
  inverted, and ``inj_par_done`` pulses in that cycle.
* Read: ``req_valid``, ``req_grp`` (GW bits: entries ``16g .. 16g+15``),
  ``req_cnt`` (valid entries of the unit, 1..16) and ``req_bank`` (the
  pass's ``PC_KHALF``, registered by PRE at ``pass_start``), decided with
  the unit in s0 and registered (the bias file sees it in s1; the bias file
  is in the kernel-loader partition, partitions page); the request is
  delayed LEAD-2 cycles and reads word ``{req_bank, g}`` of all 16 RAMs in
  s3+LV; the 16 words are registered in s4+LV (``rd_data``, LEAD cycles
  after the request) and used by the bias add in s5+LV, where the parity of the ``req_cnt`` valid entries is checked:
  ``par_ev`` one cycle after ``rd_data``, ``par_addr`` = the lowest failing
  entry ``16g + i`` (GW+4 bits meaningful; the bank is not part of it).
* Hazard: a read and a write of one word never meet in one cycle: without
  prefetch the biases of a pass are written before its first hand-off and
  the next pass starts after ``pre_pass_done``; with prefetch the loader
  writes the other bank (``bias_bank`` != ``req_bank``), so the words
  differ. The bound checker flags a read and a write of one word in a
  cycle.
* MBIST: identifier ``LSN_MB_ID_PRE + 9``, ``mbist_addr[10:7]`` the RAM,
  ``[6:0]`` the word (word bit GW is the bank), as before.

Pool state
----------

The pool state ``P[g][i]`` (16 bits per map) holds the running maximum of
the current window of map 16g+i. Units of a column come in order g =
0..G-1 and, for each g, r = 0 then 1 (g is the outer loop). A unit with *first* (even column, or any column
without POOL, and r = 0) takes its values; other units take the maximum with
``P[g]``. A unit with *last* (odd column or column WCV-1, and the last row of
the stripe; every unit without POOL) writes the result as a chunk instead of
the state. Without POOL the chunk is the unit itself and the state is
neither read nor written.

Storage (``lsn_pre_pool``; architecture section 12: 2C x 16 x 16 bits, read
and written one group per cycle): two ``lsn_ram_1r1w`` of ``POOL_DEPTH``
(32) words of 137 bits, half h (h = 0: pixels 0..7, h = 1: pixels 8..15) of
group g at word g, each half the codeword of its 128 bits
(``lsn_secded_enc #(128)``, layout ``{p, c[7:0], data[127:0]}``); 2C words
are used (4 on driver-monitor, 16 on front-camera). 32 x 137 bits is the
smallest depth that takes the RAM out of flops (three ``fakeregfile_32x46``
per half).

* Write: the unit in the pool stage (s9+LV) that does not have *last*
  writes both halves of word g with its result at the end of the cycle.
* Read: a unit without *first* reads word g of both halves: the read is
  issued with the unit in s7+LV (the RAMs take the address at the end of that
  cycle); s8+LV decodes the two codewords (SEC-DED) and registers the 16
  values and the flags. The read is not issued when the pool stage writes
  the same word in that cycle (the wrapper forbids a read and a write of one
  word in a cycle; the value comes from the forwarding below).
* Forwarding: a word written in the cycle of the read or in the cycle after
  it is not in the value read. The pool stage keeps the state written in
  each of the last two cycles (``{valid, g, 16 values}``, two registers of
  256 bits); a unit without *first* in cycle n takes the state written in
  n-1 if its g matches, else the one written in n-2 if its g matches, else
  the decoded word. The choice is made in s8+LV and registered with the
  decoded word.
* Errors: the decoded word's ce/ue flags count only when the word is used
  (no forwarding hit); an unused or unissued read reports nothing. An
  uncorrectable word passes uncorrected into the maximum, so the chunk of
  that unit and later ones of the pass may hold a pixel outside the layer's
  range (INT8: [-128, 127]); safety raises the fault and seq flushes. Events
  and addresses are in section Error behaviour (pool-state words after the
  chunk FIFO's).
* Flush: the forwarding registers are emptied and the state is not cleared:
  every window starts with a unit with *first*, which writes ``P[g]``
  before any unit reads it.
* MBIST: identifier ``LSN_MB_ID_PRE + 10``, ``mbist_addr[5]`` the half,
  ``[4:0]`` the word.

Encoder
-------

A stored row is the pixel sequence ``i = x*Np' + m`` (x = 0..WO-1,
m = 0..Np'-1), which arrives as chunks: for each stored column x, group q
carries maps 16q .. min(16q+15, Np'-1). The aligner holds ``L`` (0..15)
pixels. With a chunk of n pixels: if ``L + n >= 16`` it emits the first 16
pixels as a segment and keeps ``L + n - 16``; if the chunk ends the row, the
rest is emitted as a final segment (padding pixels are zero, so the unused
high mask bits are zero), in the next cycle if a full segment was emitted in
this one. The next row starts a new segment; the row has
``ceil(WO*Np'/16)`` segments (``PC_OSEG``). Each segment becomes the group
``{mask, nz values in increasing bit order}``; an all-zero segment is the
mask alone.

Worked example, Np' = 24, WO = 3, rescaled stored row v(x, m) = 10x + m for
m in {0, 7, 16, 20} and 0 elsewhere (decimal values, masks in hex). Chunks:
(x0, 16 pixels), (x0, 8), (x1, 16), (x1, 8), (x2, 16), (x2, 8, row end):

========  =======================  =======  ============================
segment   pixels                   mask     words after the mask
========  =======================  =======  ============================
0         x0 m0..15                0x0080   7
1         x0 m16..23, x1 m0..7     0x8111   16, 20, 10, 17
2         x1 m8..23                0x1100   26, 30
3         x2 m0..15                0x0081   20, 27
4         x2 m16..23 + 8 padding   0x0011   36, 40
========  =======================  =======  ============================

Pixel x0 m0 is zero (10*0+0), so bit 0 of segment 0 is clear. The stream of
the row is ``0080 0007 8111 0010 0014 000A 0011 1100 001A 001E 0081 0014 001B
0011 0024 0028`` (hex words, 16 words), e.g. bundles of 8 and 8.

Hazards and ordering
--------------------

* Column-buffer reuse: credit returned one cycle after the last read, which
  the RAM took at the end of s0.
* Pool state: single-stage read-modify-write per group.
* Chunk FIFO: slot credits, counted at issue, so no stall reaches s0..s9+LV;
  its read pipeline stalls as a whole on the aligner.
* Segment pipeline e0..e2 and pack: valid/ready; pack takes a group only
  while it holds at most 15 words (a registered compare), so its ready does
  not depend on ``wd_ready`` in the same cycle; the output register reloads
  when empty or accepted.
* The last chunk of the pass carries *pass end* through the chunk FIFO, the
  aligner, the encoder and pack; the bundle holding its last word has
  ``wd_last``.

Error behaviour
---------------

Bias file (parity, source BIAS_PAR). Each unit checks the parity of the
entries of its valid maps (16q+i < Np') in s5+LV; a mismatch gives
``par_ev`` (registered, one pulse per unit) with ``par_addr`` = the lowest
failing entry index ``16q + i``. The value is used as read; safety raises the
fault and seq flushes.

Column buffers, chunk FIFO and pool state (SEC-DED, sources PRE_CE and
PRE_UE). Check points: the column-buffer decoders in s3 (4 per slice, every
read of a unit by the K slices of its cluster; the other slices do not read
and never report), the chunk FIFO decoders at the advance that moves a
chunk from B into C (both halves, each chunk once) and the pool-state
decoders in s8+LV (both halves, for a unit that uses the word read: no
*first* and no forwarding hit). A single-bit error is corrected (the corrected
value goes on; a flipped check or parity bit leaves the data unchanged) and
counts as corrected; a double-bit error, or a syndrome outside the code, is
uncorrectable and the data pass uncorrected (safety raises the fault and seq
flushes). ``ecc_ce_ev`` pulses in a cycle after one with at least one
corrected read, ``ecc_ue_ev`` after one with at least one uncorrectable read;
both can pulse in one cycle. Each has its own address register, loaded with
its event and held otherwise. Timing: a column-buffer word decoded in cycle D
(s3) gives the event in D+2 (the slice's flag register after the decoders,
then ``lsn_pre_red``'s column-buffer event register, which also takes the
first failing slice and decoder); a chunk or pool-state word decoded in
cycle D likewise in D+2 (the decoders' flag registers, then
``lsn_pre_act``'s event register, chunk FIFO before pool state). The
events and addresses of PRE are the merge of the two registers, the column
buffers' first: several failing words decoded in one cycle give one event
per class, with the address of the first in this order: column buffers
before the chunk FIFO before the pool state; lane (slice) ascending;
decoder ascending; half 0 before half 1. At the top level the event crosses the output flop of PRE's
reduction partition (which takes the merge of its own register and the
activation partition's) and the host side's register, so
``fault_ce`` / ``fault_ue`` rise 7 cycles after the decode (safety page,
Error pipeline).

Error addresses (``ecc_ce_addr`` and ``ecc_ue_addr``, zero-extended to 40
bits; ``PRE_EA_W = 9 + C_W`` bits are meaningful and cross the partition):

========================  ===================================================
bits                      value
========================  ===================================================
4:0                       word: the column buffer (0..3, plus 16 for a set-1
                          RAM: bit 4 = set t), the chunk entry (0..31) or the
                          pool-state group g (0..2C-1)
7:5                       RAM in its group: column buffer ``4r + k`` (row,
                          quarter); chunk FIFO: the half (0 or 1); pool
                          state: 2 + the half (2 or 3)
8                         0: column buffers, 1: chunk FIFO or pool state
8+C_W:9                   slice (column buffers); 0 otherwise
========================  ===================================================

So {bit 4, bits 7:5, 3'b000, bits 1:0} (column buffers) or bits 5:0
(chunk FIFO, pool state) are the MBIST address of the failing word and its
MBIST identifier is ``LSN_MB_ID_PRE`` + slice (bit 8 clear),
``LSN_MB_ID_PRE`` + 8 (bit 8 set, bit 6 clear) or ``LSN_MB_ID_PRE`` + 10
(bits 8 and 6 set).

Injection (kind LSN_INJ_PRE). While ``inj_ecc`` is not zero, every codeword
PRE writes into its SEC-DED RAMs is stored with code bit 0 inverted
(``inj_ecc = 01``: data bit 0, a correctable error) or code bits 0 and 1
inverted (``inj_ecc[1]`` set: data bits 0 and 1, uncorrectable), as the ECC
wrappers do (common cells page, ECC RAM wrappers): the 8 words of every
hand-off of that cycle (16 in INT8 mode), both halves of a chunk and both
halves of a pool-state word written in that cycle. ``inj_ecc_done`` is high
in every such write cycle (combinational: a hand-off of any slice, or a
chunk or pool-state write, AND ``|inj_ecc``, outside scan). With ONCE,
safety (through the partitions' injection filters, which all mask from the
same cycle: partitions page, PRE side) drops the request after the first
``inj_ecc_done``, so exactly the words of one write cycle are corrupted.
MBIST writes are never corrupted. A corrupted column word is read once per
unit of its row: each read reports (a correctable injection into a column
of a row-pair stripe read as two units gives two PRE_CE events, one per row;
a 16-map, K = 1 column gives one). A corrupted chunk is decoded once. The
words stay corrupted until they are overwritten.

Throughput
----------

A column takes Q*R cycles in the scheduler (one unit per cycle, 16 values
per cycle). The aligner emits one segment per cycle, the encoder one group
per cycle and pack 8 words per cycle when ``wd_ready`` is high: the 1x1
layer with 16 output maps and K = 8 (Q = R = 1) can hand one column per 2.5
cycles (four credits over the 10-cycle credit loop, see above), 17 words per
column, so PRE sends 6.8 words per core cycle against the write DMA's 6.4,
and the back-pressure reaches the slices through the credits. The RAMs and
the partition cuts add ten cycles of latency (read command, RAM access,
decode and lane select in the column read; the activation stage's
receiving register; two in the pool-state read, which runs beside the
rescale; three in the chunk FIFO; two in the chunk link of the partitioned
block) and no cycle to any loop that sets a rate: the credit loop, the
chunk slot loop (LV+15 cycles against 32 slots: the receiving register and
the slot-return flop are in it, and it stays below the slots), the
pool state (one group per cycle, with forwarding) and the chunk FIFO's read
pipeline (one chunk per cycle).
``stall_output`` counts cycles in which a column is partly handed (some
active slice holds it, not all) or ``wd_valid`` waits for ``wd_ready``.

INT8 mode
---------

A layer with ``LC_INT8`` set (descriptor CTRL.INT8; architecture page,
section 15) runs PRE in INT8 mode. The sections above describe INT16 mode;
this section gives everything that differs in INT8 mode. With ``LC_INT8``
clear PRE behaves exactly as described above (same words, same credits, same
events and addresses): the set-1 half of the hand-off is ignored and the
set-1 column-buffer RAMs are neither written nor read.

Terms. G = ceil(Np'/16) *unit groups* of 16 maps in the pass (INT16: G = Q;
INT8: G up to 2C/K, so 16 on front-camera with K = 1). A unit is one unit
group g (0..G-1) of one conv row r of one column. MAC block i of slice s
(slice group ``q = s >> CLUSTER_LOG2``, lane ``s mod K``) carries two maps:
pass-local map ``o' = 2(16q + i) + t`` from accumulator set t (contract: map
``2m + t`` of the INT16 map index m = 16q + i). Up to ``2*M/K`` maps per
pass (256 on front-camera, 64 on driver-monitor with K = 1). A slice is
active iff ``32q < Np'`` (``(s >> CLUSTER_LOG2) <= NP_M1 >> 5``). Unit group
g reads slice group ``q = g >> 1``, half ``h = g & 1``; value v (0..15) of the
unit is map ``o' = 16g + v``, which is block ``8h + (v >> 1)``, set
``v & 1``, of each slice of the cluster. The stored row is the pixel sequence
``i = x*Np' + o'`` as in INT16 mode (stream format page, section INT8
streams).

==================  ===============================  =========================
quantity            INT16                            INT8
==================  ===============================  =========================
maps per pass       Np' <= M/K                       Np' <= 2M/K
units per column    Q*R                              G*R (G = ceil(Np'/16))
unit order          q = 0..Q-1, r = 0 then 1         g = 0..G-1, r = 0 then 1
active slice        16q < Np'                        32q < Np'
saturation          [-32768, 32767]                  [-128, 127]
value list          one word per non-zero value      two values per word
group words         1 + nnz (1..17)                  1 + ceil(nnz/2) (1..9)
==================  ===============================  =========================

Hand-off. ``hand_data`` carries ``LSN_HAND_W`` = 128 bits per MAC block in
both modes (contract, MAC block hand-off): bits 2048s+128i+32(2t+r)+31 ..
2048s+128i+32(2t+r) are set t, row r of block i of slice s. Credits,
buffers, the fill counts and the rules of section Column buffers and credits
are the same in both modes (one hand-off carries both sets).

Column buffers. Each slice has 16 RAMs ``(t, r, k)`` (set t, row r, quarter
k; RAM index ``8t + 4r + k``), each ``lsn_ram_1r1w`` of CB_DEPTH x 137 bits
with its own ``lsn_secded_enc #(128)``. RAM (t, r, k) holds at word e the
codeword of {set t row r of blocks 4k+3, 4k+2, 4k+1, 4k} (data bits
32u+31:32u = block 4k+u). A hand-off writes the 8 set-0 RAMs in both modes
and the 8 set-1 RAMs only in INT8 mode, all at ``wp[s]`` in its cycle. A
unit reads 4 RAMs of each slice of its cluster at buffer ``rp``, in decoder
order d = 0..3:

* INT16, unit (q, r): d = k: RAMs (0, r, 0), (0, r, 1), (0, r, 2), (0, r, 3).
* INT8, unit (g, r), h = g & 1: d = 0: (0, r, 2h); d = 1: (0, r, 2h+1);
  d = 2: (1, r, 2h); d = 3: (1, r, 2h+1).

Stage s1 selects, per lane j < K, the 4 codewords of slice
``(q << CLUSTER_LOG2) + j`` in decoder order (a C:1 select by q and a 4:1 by
mode, r and h); lanes j >= K take the zero codeword as in INT16 mode. Stage s2
decodes them with the same 4 decoders per lane and orders the 16 values of
the lane: INT16 value v = word ``v & 3`` of decoder ``v >> 2`` (as today);
INT8 value v = word ``(v >> 1) & 3`` of decoder ``2(v & 1) + (v >> 3)``. The
reduction tree, the lane registers and their timing are unchanged.

Bias file. Entries are pass-local maps 0..Np'-1 of a bias bank (up to 2M
per bank, blob order; section Bias file). A unit of group g requests entries
``16g .. 16g+15`` (``req_grp`` = g, all GW bits) of bank ``PC_KHALF``
(``req_bank``, registered at ``pass_start``; 0 without prefetch, in both
modes) with the same request timing as in INT16 mode (request with the unit
in s0, the 16 biases registered in s4+LV, bias add in s5+LV). The parity of
the entries ``16g + v < Np'`` is checked; ``par_addr`` is the lowest failing
entry ``16g + v`` (C_W+5 bits meaningful, which is also the width of the
bias parity address across the partitions). Write port: ``bias_base`` (8
bits, entry of word 0) and ``bias_bank`` pass unchanged to the file.

Rescale. As in section Rescale arithmetic up to the shift; then saturate to
[-128, 127] in INT8 mode, then ReLU. The value travels on as a sign-extended
16-bit pixel, so the pool stage (signed maximum), the chunk FIFO (16 pixels
of 16 bits, same word layout and SEC-DED) and the aligner are unchanged. The
pool state holds one register ``P[g]`` of 16 pixels per unit group g, 2C
groups (C x 16 x 16 bits are used in INT16 mode); a unit with *first* or
*last* is defined as in section Pool state with g in place of q.

Encoder. The aligner forms 16-pixel segments as in INT16 mode (row ends,
padding pixels zero, ``PC_OSEG`` segments per row). e1 computes the
non-zero flags and exclusive prefixes p as today. e2 forms the group: word 0
is the mask; INT16: word 1+p = pixel with prefix p; INT8: byte ``p & 1`` of
word ``1 + (p >> 1)`` = bits 7:0 of the pixel with prefix p (byte 0 is
bits 7:0). With nnz odd the high byte of the last word is the zero pad byte.
The group has ``1 + ceil(nnz/2)`` words (``grp_n`` 1..9); an all-zero
segment is the mask alone. e2 places the 16 values into 16 slots (slot p = the
pixel with prefix p: one 16-input AND-OR per slot, as today) and takes word
w >= 1 from slot w-1 (INT16) or from slots 2w-2 (low byte) and 2w-1 (high
byte) (INT8): one 2:1 select after the slots, inside the 2.0 ns stage. The pack stage, the bundles and
``wd_last`` are unchanged. The write DMA counts the bytes of the words it
writes, so the output byte count and CRC follow the INT8 stream.

Worked example (INT8, the map of the Encoder example: Np' = 24, WO = 3,
v(x, o') = 10x + o' for o' in {0, 7, 16, 20}, else 0). Maps 7, 16 and 20 are
set 1 of block 3, set 0 of block 8 and set 0 of block 10 of slice group 0
(unit groups 0 and 1: g = 0 reads quarters 0, 1 and g = 1 quarters 2, 3).
Masks as before; words:

========  =======  ==============================
segment   mask     value words (high byte, low byte)
========  =======  ==============================
0         0x0080   0x0007 (7, pad byte 0)
1         0x8111   0x1410 (20, 16), 0x110A (17, 10)
2         0x1100   0x1E1A (30, 26)
3         0x0081   0x1B14 (27, 20)
4         0x0011   0x2824 (40, 36)
========  =======  ==============================

Stream of the row: ``0080 0007 8111 1410 110A 1100 1E1A 0081 1B14 0011
2824`` (11 words, 22 bytes). Saturation: a shifted value of 200 is stored
as 127 (0x7F), -300 as -128 (byte 0x80).

Credits and rates in INT8 mode. The column buffers stay at 4 per slice
(``CREDITS`` = ``LSN_PRE_CREDITS``), and this keeps the write side, not PRE,
the limit on the layers of the targets:

* Credit loop: a column reaches PRE 7 cycles after its hand-off leaves the
  controller; its last unit is issued G*R - 1 cycles after its first, and its
  ``credit_ret`` is counted 2 cycles after that, so the loop is about
  ``10 + G*R - 1`` cycles and 4 credits give one column per
  ``max(G*R, (9 + G*R)/4)`` cycles.
* 1x1 layer, 3 input and 32 output maps, K = 8 (front-camera): G = 2, R = 1,
  one column per 2.75 cycles; a dense column is 2 segments of 9 words (36
  bytes), 13.1 bytes per core cycle against the write side's 12.8 (16 bytes
  per bus cycle at 400 MHz): the write channel is the limit.
* 256 maps per pass (K = 1, front-camera), no pool: G = 16, one column per 16
  cycles; a dense column is 16 segments of 9 words (288 bytes), 18 bytes per
  core cycle against 12.8: the write side is the limit. With POOL (R = 2, two
  columns per stored column) PRE needs 64 cycles per stored column: pooled
  layers are limited by PRE's 16 values per cycle in both modes.
* 3x3 layer, 128 input and 256 output maps at 50% density: a column costs the
  MAC blocks hundreds of cycles (each of about 192 non-zero input pixels of
  a column costs 3 cycles) against PRE's 16, so PRE and the credits never
  stall the MAC blocks there.
* PRE's own ceiling in INT8 mode: one segment per cycle (9 words at most),
  pack 8 words (16 bytes) per cycle.

Storage and test in INT8 mode. The 8 set-1 column-buffer RAMs of each
slice (sections Storage and Column buffers above) are used; their MBIST
address has bit 8 set; the error address of a set-1 word has bit 4 set. The
first failing word of a unit is taken lane ascending, then in decoder order
(INT16: quarter ascending as before). Injection: every codeword written in
an injecting cycle is corrupted, so a hand-off of an INT8 layer corrupts 16
words; a corrupted word is read (and reported, one PRE_CE or PRE_UE per
read) by each unit of its row and half. The chunk FIFO and its events are
unchanged.

Partition. Slice s's part of ``slc_hand_data`` (same layout,
``16*LSN_HAND_W`` bits, from the MAC blocks' flops) goes to its column
partition; ``slc_credit_ret`` leaves the reduction partition's credit flops
(partitions page, PRE side).

Checker additions (``dv/sva/lsn_pre_chk.sv``): no set-1 column-buffer RAM
is written in INT16 mode; no unit is issued with g >= G; in INT8 mode every
pixel written into the chunk FIFO lies in [-128, 127] (until an
uncorrectable pool-state word is used in the pass); every encoder group
has 1..9 words in INT8 mode and its last word's high byte is zero when the
mask has an odd count.

How INT8 mode is to be tested (unit tests written from this section,
independently of the RTL; not yet written): ``pre_ref.py`` in INT8 mode (map
order ``o' = 16g + v``, the set/block placement above, saturation to
[-128, 127], INT8 segments); K = 1..C, Np' = 1..2M/K including odd counts, 24,
31, 33 and 2M/K; POOL with and without POOL_CEIL; all-zero and dense maps
(odd nnz, pad bytes); random ``wd_ready``; flush under traffic; parity and
SEC-DED injection into set-1 RAMs; MBIST of the set-1 RAMs; the rate of the
1x1 32-map K = 8 case (two units per column) and of a 256-map K = 1 case.

How it is tested
----------------

Unit tests in ``dv/unit/pre/`` (written from this page, independently of the RTL)
drive the hand-off with per-slice credit counting and random lane skew of up
to three columns, random biases, shifts 0..31, ReLU, POOL with and without
POOL_CEIL on odd and even HCV and WCV, K = 1..C, Np' = 1..M/K including 24,
all-zero and all-dense maps, random ``wd_ready``, ``flush`` under traffic
followed by a new pass, and parity injection. Expected words come from
``dv/model/pre_ref.py`` (NumPy, written from this page, not from the RTL):
it gives the hand-off columns, the stored map and the word stream; the test
compares the concatenated ``wd_words`` and measures words per cycle on the
dense 16-map K = 8 case. ``dv/sva/lsn_pre_chk.sv`` checks the bundle
handshake, ``wd_count``, the credits of every slice, one ``wd_last`` per
pass, the chunk FIFO's count against its pointers and slots, and that no
column-buffer RAM is read at an empty buffer or written at a full one.
Lint: ``verilator --lint-only -Wall`` on both configurations.

Pool state in RAMs and the partition cut, to be tested from this page
(not yet written): row-pair layers with G = 1 and G = 2 (a unit reading the
state written one and two cycles before: forwarding), POOL with and without
POOL_CEIL, INT8 with 2C groups; a correctable and an uncorrectable
injection into pool-state writes (address ``0x140 + 32h + g`` class, one
event per read that uses the word, none for a forwarded read); MBIST of
identifier ``LSN_MB_ID_PRE + 10``; the events' order when a column-buffer,
a chunk and a pool-state word fail in one cycle; with ONCE, a layer whose
first PRE write cycle holds hand-offs of two slices (both corrupted, none
after); the rate cases above with the two added stages.

The SEC-DED checks, the ECC injection, the error addresses and MBIST of the
PRE RAMs are to be tested by unit tests written from this page; they are not
yet written. The existing unit tests tie ``inj_ecc``, ``scan_en`` and the
MBIST bus to zero.

What has been run on the RAM-based PRE: ``verilator --lint-only -Wall`` and
slang on ``lsn_pre``, ``lsn_part_pre``, ``lsn_part_host`` and ``lsn_npu`` in
both configurations (clean); the 51 PRE unit tests of ``dv/unit/pre`` (both
configurations, ``pre_rate@fc`` included) passed before the checker gained
its RAM assertions, and all 51 passed again with them (``pre_rate@fc``: 8.000
words per cycle).
Top level, driver-monitor (``python3 dv/run_tests.py``): top_3x3_directed,
top_random_s1, top_err_bias_par, top_mbist, top_abort_restart,
top_reset_traffic, top_inj_once_par, top_chain2 and top_err_pm_ue passed.
Front-camera, top_perf@fc (``make perf``'s test) passed with the same figures
as before the change: write-beat utilization 99.63%, MAC-active 99.97%,
density ratio 31.27%, read utilization 90.50%. The Yosys elaboration
check (``syn/elab.tcl``) of ``lsn_part_pre`` and the boundary check
(``syn/bnd_check.tcl``) of ``lsn_part_pre`` (919 output bits) and
``lsn_part_host`` passed on driver-monitor. Not run: synthesis (no cell or
timing figure of the RAM-based PRE exists), the other top-level tests, and
``make elab`` on front-camera.

What has been run on the INT8 PRE, on commit da88444 (the integrated tree
with the slice side's 128-bit hand-off and the kernel path's two-bank bias
file): ``make lint JOBS=3`` (Verilator -Wall and slang on the 13 tops in both
configurations, Verible) clean; the PRE unit tests ``-k '^tb_pre|^pre_'``
(109 tests in both configurations: the INT16 cases, ``pre_i8_*`` and
``pre_khalf``, written from this page) passed: ``pre_i8_rate@fc`` (1x1, 32
maps, K = 8) and ``pre_i8_rate256@fc`` (256 maps, K = 1) 8.000 words per
cycle, ``pre_rate@fc`` 8.000. Top level (``python3 dv/run_tests.py``,
driver-monitor): top_3x3_directed, top_random_s1, top_mbist,
top_err_bias_par, top_err_pre_ce, top_err_pre_ue and top_inj_once_par
passed; front-camera top_perf@fc passed with write-beat utilization 99.91%,
MAC-active 99.92%, density ratio 31.34%, read utilization 93.89%. The
boundary check (``syn/bnd_check.tcl``, driver-monitor) of ``lsn_part_pre``
passed (996 output bits) on a merge of this branch with the kernel path's
and the slice side's branches before they were integrated. Not run on this
commit by this unit: the INT8 top-level tests and the INT8 figures of
top_perf_i8 (they need the INT8 input side), synthesis, ``make elab``.

What has been run on the partitioned PRE (the partitions page's PRE side,
the pool state in RAMs), on commit cef1629 of its branch: Verilator
``--lint-only -Wall`` and slang on ``lsn_pre``, the five PRE-side wrappers
and ``lsn_npu`` in both configurations (clean); the boundary check
(``syn/bnd_check.tcl``, driver-monitor) of ``lsn_part_kload`` (1,203 output
bits checked, 144 exempt), ``lsn_part_pcol`` (520, 144 exempt),
``lsn_part_pred`` (454) and ``lsn_part_penc`` (139): PASS. PRE unit tests
``-k '^(tb_pre|pre_)'`` (111 tests, both configurations): 99 passed, among
them ``pre_rate@fc``, ``pre_i8_rate@fc``, ``pre_i8_rate256@fc``, the pooling,
flush, reset and random cases; 12 failed, each on an expectation that this
page changed: the column-buffer event window of ``pre_ecc_cb_ce``,
``pre_ecc_cb_ue``, ``pre_i8_ecc_cb_ce`` and ``pre_i8_ecc_cb_ue`` (the event
comes one cycle later after the column is freed: the decode is in s3) and
the MBIST identifier ``LSN_MB_ID_PRE + 10``, which ``pre_mbist`` and
``pre_i8_mbist`` expect to read zero and which is now the pool state
(both configurations each). Top level (``python3 dv/run_tests.py``, the
bench with the checkers), driver-monitor, 66 tests passed, none failed:
top_3x3_directed, top_mbist, top_err_pre_ce, top_err_pre_ue,
top_err_bias_par, top_inj_once_par, then top_random_s1/s2, every top_i8_*
test (pool7x7, random, cover, errors), every top_err_* test,
top_kpath_*/top_kpass_*/top_kfmt_*, top_inj_*, top_abort_*, top_qch*,
top_resident, top_chain2, top_reset_traffic, top_pool7x7, top_cluster,
top_drain_*, top_watchdog, top_wcomp_*, top_kzero, top_slow_input and
top_cover (on commit cef1629 with this page). Front-camera, on commit 7124e5e:
top_3x3_directed, top_random_s1, top_abort_restart, top_mbist,
top_err_pre_ce, top_err_pre_ue, top_err_bias_par, top_inj_once_par and the
performance tests passed with the figures of the tree before the cut:
top_perf (MAC-active 99.92%, 99.99% with two groups; density ratio 31.34%;
read utilization 93.89%; write-beat utilization 99.91%), top_perf_i8
(99.93%, 54.24%, 99.87%), top_perf_kernel (30.46% of the bytes, 42.75% of
the cycles, MAC-active 99.94%), top_perf_groups (93.89%, 92.00%, 90.44%,
91.56%), top_perf_dens32 (26.39%); top_i8_3x3 and top_i8_pool7x7 passed. ``make lint JOBS=3`` and ``make elab`` (both configurations, the
boundary check PASS on every wrapper) passed on commit cef1629. Not run:
synthesis and layout of the new partitions (their sizes on the partitions
page are estimates), the other front-camera top-level tests.

What has been run on the cut of the reduction partition into
``lsn_part_pred`` and ``lsn_part_pact`` (``lsn_pre_red`` and
``lsn_pre_act``, the bias add registered in ``lsn_pre_biasadd``, the
activation stage's receiving register), on the RTL of commit 34ae796:
``make lint`` (Verilator -Wall on the 30 tops of ``lint/tops.txt`` in both
configurations, slang, Verible: 63 checks, all ok); the Yosys elaboration
check (``syn/elab.tcl``) of ``lsn_pre``, ``lsn_part_pred`` and
``lsn_part_pact`` in both configurations (ok); the boundary check
(``syn/bnd_check.tcl`` with ``LSN_BND_TOPS``) of the six PRE-side wrappers,
PASS in both configurations (driver-monitor: ``lsn_part_pred`` 568 output
bits, ``lsn_part_pact`` 434, ``lsn_part_preside`` 996, ``lsn_part_pcol``
520 with 144 exempt, ``lsn_part_penc`` 139, ``lsn_part_kload`` 1,203 with
144 exempt; front-camera 584, 438, 2,756, 520, 139, 2,953). PRE unit tests
``-k '^(tb_pre|pre_)'`` (135 tests, both configurations, ``pre_side_once``
on ``lsn_part_preside`` included): 133 passed, 2 failed: ``pre_ecc_order``
in both configurations, whose stimulus aims a column-buffer word and a
pool-state word at one decode cycle from the pool-state decode stage
before the cut (s7+LV, now s8+LV); known-issues page. Top level,
driver-monitor (``python3 dv/run_tests.py`` through the top-bench slot):
the 30 tests of ``^top_(3x3_directed|random_s[12]|i8_3x3|i8_pool.*|err_.*|inj_.*|abort_.*)@dm$``
passed, and top_mbist@dm; front-camera, the same 30 tests at ``@fc`` and
``top_perf@fc`` and ``top_perf_i8@fc`` (``make perf``'s tests, run alone):
32 passed, with MAC-active 99.93% (99.97% with two groups), density ratio
31.40%, read utilization 92.39%, write-beat utilization 95.56%, INT8
99.89% of the products, 54.25% of the INT16 cycles and 99.87% write beats
(every target met; known-issues page, Missed targets). Not run:
top_perf_groups, top_perf_dens32, top_perf_kernel, the other top-level
tests, ``make elab`` as a whole (the elaboration check also passed on
``lsn_part_preside`` and ``lsn_npu`` in both configurations). ``make synth-unit`` of both partitions: synthesis page, PRE
reduction and activation partitions alone. ``python3 dv/mutants/run.py
--check``: 29 of 30 rows apply; D09 (``lsn_pre.v``, the OR of the PRE RAM
groups' MBIST read data, whose first operand is now the activation stage's)
does not; C07 and C08 (``lsn_pre_ckfifo.v``, ``lsn_pre_sched.v``) were run
on commit bbaca2a (the same RTL) and killed by ``pre_i8_bias@dm``.
