Descriptor queue and layer sequencer (lsn_seq)
==============================================

lsn_seq runs chains of layer descriptors: it queues chain heads, prefetches
descriptors through the read DMA, validates each one, broadcasts the layer
and pass configuration, runs the pass loop, writes the status back through
the write DMA and raises the interrupt events. It also owns flush and the
abort drain. Ports are those of the interfaces page (section lsn_seq); the
descriptor format, validation rules and status codes are on the descriptor
page. Files: ``rtl/seq/lsn_seq.v`` (job queue, chain FSM, end of layer),
``lsn_seq_dfetch.v`` (fetch engine and descriptor slot RAM),
``lsn_seq_valid.v`` (validation and derived layer fields, drives
``layer_cfg``), ``lsn_seq_region.v`` (region rules of validation),
``lsn_seq_pass.v`` (pass loop, drives ``pass_cfg``).

Job queue
---------

``lsn_sync_fifo`` of four 40-bit heads. ``job_push`` writes ``job_head``
(bits 6:0 forced to zero) unless the queue is full; a push while
``job_full`` is dropped. ``job_count`` is the number of queued heads (the
running chain is not counted). In state IDLE, when the queue is not empty
and ``qch_hold`` is low, the head is popped and its chain starts.
``qch_hold`` never stops a running chain. ``seq_busy`` = state not IDLE or
``job_count`` not zero.

Descriptor fetch and slots (lsn_seq_dfetch)
-------------------------------------------

One fetch at a time: FSM F_IDLE, F_REQ (``dsc_req_valid`` with the
128-byte aligned address, held until ``dsc_req_ready``), F_DATA (beats,
``dsc_ready`` is always high), F_PUSH (one cycle: the descriptor's slot
becomes valid). The descriptors fetched ahead are held in four slots of a
RAM; a fetch starts only while a slot is free (fewer than four valid), so a
fetch always has a slot. With the descriptor of the running layer held in
the validation registers this keeps up to four descriptors ahead of the
running layer. The chain head starts a fetch directly (F_REQ in the cycle
after the pop); after F_PUSH the engine follows NEXT when the descriptor has
LAST clear, NEXT bits 63:40 and 6:0 zero and no fetch error, otherwise it
stops until the next chain.

Slot RAM: ``lsn_ram_1r1w`` (common cells page, RAM wrappers) with
``MB_ID = LSN_MB_ID_DESC``, ``scan_en`` and the MBIST bus. An entry holds
WPB = AXI_DW/32 descriptor words, lane l in bits [33l+32:33l] as {parity,
word} with even parity per word (the parity bit is the XOR of the word).
A slot holds 19 words, word w in entry w/WPB, lane w mod WPB: words 0-15
are bytes 0x00-0x3F (one entry per beat), word 16 (the flag word) =
{address 31:7, 4'b0, CRC_BAD, RSVD_NZ, FETCH_ERR}, word 17 = {24'b0,
address 39:32}, word 18 = KERNEL_BYTES (byte 0x40, as read; zero in a valid
VERSION 0x01 descriptor). Lanes of an entry above word 18 are zero. Entry
16/WPB is the flag entry; NE = ceil(19/WPB) entries per slot. Slot s,
entry e is RAM address s * 2^ceil(log2(NE)) + e. The address bits of words
16 and 17 are checked by parity only: the chain FSM takes a descriptor's
address from its own register (section Events).

===============  ==========================  ==========================
                 front-camera (128-bit AXI)  driver-monitor (64-bit AXI)
===============  ==========================  ==========================
WPB, entry bits  4, 132                      2, 66
flag entry       4: words 16, 17, 18, zero   8: words 16, 17
KERNEL_BYTES     entry 4, lane 2             entry 9, lane 0 (lane 1 zero)
NE               5                           10
RAM depth        32 (slot s at 8s)           64 (slot s at 16s)
===============  ==========================  ==========================

The slots form a ring: F_PUSH makes the write slot valid and advances it;
the end of a copy (below) frees the read slot and advances it. The chain
start and flush reset both pointers to slot 0 with no slot valid (a chain
starts only with all slots free: a chain ends after its LAST descriptor, or
by a flush), so the descriptors of a chain occupy slots 0, 1, 2, 3, 0, ...
in chain order.

During F_DATA each beat is stored and checked as it arrives:

* A beat of bytes 0x00-0x3F is written as one entry of the write slot,
  with the parity of each word computed on write. NEXT (words 0-1) and LAST
  (CTRL, word 2) are also captured in registers for the follow decision.
* ``lsn_crc32`` (DATA_W = AXI_DW) takes bytes 0x00-0x6B (``init`` while in
  F_REQ, byte enables cut at 0x6C); the word at 0x6C (DESC_CRC) is captured.
* The reserved area depends on the version: the VERSION byte (byte 0x0E)
  arrives in a beat before byte 0x40 (beat 0 on front-camera, beat 1 on
  driver-monitor) and is captured. Any set bit in bytes 0x40-0x6B sets
  RSVD_NZ, except that with a captured VERSION of 0x02 bytes 0x40-0x43
  (KERNEL_BYTES) do not count. So RSVD_NZ is rule RSVD_AREA of the
  descriptor's version (for another version the VERSION rule fails first).
  ``dsc_err`` on any beat sets FETCH_ERR.
* KERNEL_BYTES (lane 0 of the beat of byte 0x40: beat 4 on front-camera,
  beat 8 on driver-monitor) is captured. Driver-monitor writes its entry
  (entry 9: {parity, KERNEL_BYTES} in lane 0, lane 1 zero) in the cycle of
  that beat; front-camera puts it in lane 2 of the flag entry.

In F_PUSH the flag entry is written (CRC_BAD = CRC result != DESC_CRC,
compared in F_PUSH, at least one cycle after the last CRC beat) and the slot
becomes valid.

Copy. When the chain FSM loads a descriptor (WAITD with a valid slot:
``h_load``), the NE entries of the read slot are read in NE consecutive
cycles, the first in the load cycle. Each entry is written into the
current-descriptor registers of lsn_seq_valid in the cycle after its read
(``ld_valid``, ``ld_idx``, ``ld_entry``; ``ld_last`` with the flag entry),
words and parity bits as stored; the parity of every word is checked from
those registers in V_PAR. The slot is freed in the cycle of its last read; a
fetch into it writes its first entry three cycles later at the earliest
(F_REQ, then the first beat), and the fetch in progress writes another slot,
so the RAM never sees a read and a write of one entry in one cycle.

Parity injection: while ``inj_par`` is high, the first stored beat (bytes
below 0x40) gets the parity bit of its lowest word inverted and
``inj_par_done`` pulses in that cycle. The mismatch shows when that
descriptor is loaded: word index 0 (or WPB*k for the k-th stored beat), in
the slot it was fetched into.

Flush clears the engine: F_IDLE, every slot freed, a copy in progress
stopped, no further fetch; beats that still arrive are accepted and dropped.
A copy stopped by a flush leaves the current-descriptor registers with the
entries read before the flush cycle. Entries 0 and 1 are read in the load
cycle and the next, and the flush comes two cycles after the load at the
earliest, so they are always among them, and with them CTRL (word 2: entry
0 on front-camera, 1 on driver-monitor).
``dsc_req_valid`` falls in the cycle after ``flush`` at the latest.

Validation and derived fields (lsn_seq_valid)
---------------------------------------------

A load copies the head slot (19 words with their parity bits, NE entries
in NE cycles, state V_LOAD) into the current-descriptor registers, which
drive the raw fields of ``layer_cfg``. Then one step per cycle, each step a
named state; a failing step ends validation at once::

  V_LOAD   the copy (NE cycles after the load cycle)
  V_PAR    parity of the 19 words from the registers: any mismatch -> parity
           error ({slot, index of the first failing word} kept: 0-15
           descriptor words, 16 flag word, 17 address word, 18
           KERNEL_BYTES)
  V_FMT    rules FETCH..CRC (descriptor page, rules 1-11); the VERSION of
           the current descriptor selects the reserved masks of RSVD_CTRL
           and RSVD_OUTCFG (RSVD_AREA comes as RSVD_NZ from the fetch)
  V_ADDR   rules NEXT_RANGE..OUT_STRIDE_ALIGN (12-21), then KBYTES_ZERO
           (40, VERSION 0x02)
  V_RANGE  rules H_MAX..NP_NOUT (22-32; NP_LANES against 2*M/K with
           INT8); registers HCV-1 = H-1+PT+PB-(KH-1)
           and WCV-1 (11-bit signed), KHKW = KH*KW (4x4 multiply),
           Q-1 = (NIN-1) >> CLUSTER_LOG2, group loop start (REM = NIN, G = 0)
  V_SHAPE  rules HCV_MIN, WCV_MIN; registers HO-1, WO-1 (pooling: floor
           (HCV-2)>>1, ceil (HCV-1)>>1); multiplies (Q-1)*KHKW (10x6) and
           CPG*W (8x10), each in its own stage
  V_GRP    one cycle per group: REM <= CPG ends the loop with NGRP-1 = G and
           CPGL = REM; else G = 7 fails GROUPS; else REM -= CPG, G += 1.
           Also CAP = (Q-1)*KHKW + KHKW and SEGF = (CPG*W + 15) >> 4
  V_CAP    rule CAPACITY (CAP > KB_WORDS); multiply CPGL*W (8x10)
  V_SEGL   SEGL = (CPGL*W + 15) >> 4; NSTR-1 = HO-1; region checks start
  V_RGN    19 cycles (lsn_seq_region, below): rules IN_REGION, KERNEL_REGION
           (VERSION 0x01) or KBYTES_REGION (VERSION 0x02), OUT_REGION; none
           failing -> validation passes

No divider: groups by subtraction, ceil(NIN/K) by shift, division by 16 and 2
by shifts, NPASS by shift and subtract. Validation takes NE + 28 + NGRP
cycles from the load to ``layer_start`` (NE = 5 on front-camera, 10 on
driver-monitor). The
LC fields: raw fields as in the descriptor, POOLC = POOL and POOL_CEIL,
derived fields as on the descriptor page; ``LC_INT8`` and ``LC_WCOMP`` are
CTRL bits 7 and 8 and ``LC_KBYTES`` is word 18 (all three zero for a
VERSION 0x01 descriptor that passed, since its rules require it),
``LC_NP_M1`` is OUT_CFG bits 17:10 (bit 17 zero in VERSION 0x01). Every ``layer_cfg`` bit is the
output of a register with no logic after it: the raw fields are bits of the
current-descriptor register (one flat register of 19 words), POOLC has its
own register written in V_PAR, CPGL-1 its own register written in V_GRP at
the end of the group loop (next to CPGL, which V_CAP uses).

Region checks (lsn_seq_region)
------------------------------

The rules IN_REGION, KERNEL_REGION and OUT_REGION of the descriptor page,
started in V_SEGL (cycle S) once every earlier rule passed, from the
current-descriptor registers, KHKW (V_RANGE) and NGRP-1 (V_GRP). A step
counter runs 1..19 (cycles S+1..S+19); the three results are registers,
valid in step 19 (``done``)::

  1-10   quotient loop: (NOUT-1) = Q*NP + R, one bit per step, trial
         NP << k for k = 9..0 (18-bit compare and subtract; NP <= 256);
         Q = NPASS-1, R = NPL-1
  1      NGRP, NIN, ceil(NP/4) = ((NP-1) >> 2) + 1, ceil(NP/8)
  2      NGRP*IN_GROUP_STRIDE (4x32)
  3, 4   IN_BASE + size: low 32 bits with carry, then bits 43:32
  5      IN_REGION: end > 2^40; NIN*KHKW (11x6)
  11     NPASS = Q+1, ceil(NPL/4) = (R >> 2) + 1, ceil(NPL/8) = (R >> 3) + 1
  12     Q*ceil(NP/4), Q*ceil(NP/8) (10x6, 10x5); NPASS*OUT_GROUP_STRIDE as
         two 11x16 products (low and high half of the stride)
  13     bias rows Q*ceil(NP/4) + ceil(NPL/4), weight rows
         Q*ceil(NP/8) + ceil(NPL/8); output size = low + (high << 16)
  14     NIN*KHKW*weight rows (16x16); OUT_BASE + size, low 32 bits
  15     KBLOB/16 = that + bias rows; OUT_BASE + size, bits 43:32
  16     OUT_REGION; KERNEL_BASE + KSIZE, low 32 bits
  17     KERNEL_BASE + KSIZE, bits 43:32
  18     KERNEL_REGION (VERSION 0x01) or KBYTES_REGION (VERSION 0x02)
  19     done

KSIZE is KBLOB for a VERSION 0x01 descriptor and KERNEL_BYTES for a
VERSION 0x02 descriptor (the KBLOB steps run but their result is not used).

An end E (44 bits, exact) passes 2^40 when a bit of 43:41 is set, or bit 40
and any of 39:0. In V_RGN the first failing of IN_REGION, KERNEL_REGION or
KBYTES_REGION, OUT_REGION (rules 37, 38 or 41, 39) is the rule. A smoke simulation of
lsn_seq_region alone (build folder, not a unit test) compared the three
results with a direct computation of the descriptor page's sums (KBLOB as
the sum of KBYTES over the passes) on 20,000 random field sets, a third of
them with a region placed to end 16 bytes below, at, or 16 bytes above 2^40:
no mismatch, latency 19 in every case.

Pass loop (lsn_seq_pass)
------------------------

Registers REM-1 (maps not yet done, minus one), P, KOFF, pass OUT_BASE. At
layer start: REM-1 = NOUT-1, P = 0, KOFF = 0, base = OUT_BASE. At pass
advance: REM-1 -= NP, P += 1, KOFF += KBYTES, base += OUT_GROUP_STRIDE
(low 32 bits with carry, then bits 39:32 in the next cycle). Setup steps,
one cycle each, after layer start or advance::

  P1  LAST = (REM-1 <= NP-1); Np'-1 = LAST ? REM-1 : NP-1; base bits 39:32
  P2  R = ((Np'-1) >> 3) + 1 (INT16) or ((Np'-1) >> 4) + 1 (INT8): 16-byte
      beats per weight row; B = ((Np'-1) >> 2) + 1
  P3  Np'*WO (9x10), KHKW*R (6x5)
  P4  OSEG = (Np'*WO + 15) >> 4, (NIN-1)*(KHKW*R) (10x10)
  P5  Z = (NIN-1)*KHKW*R + KHKW*R  (= NIN*KH*KW*R)
  P6  KBYTES = 16*Z + 16*B; RESID = (P != 0) and trk_resident
  RDY pass_cfg complete

Np' - 1 has 8 bits (up to 255: INT8 passes carry up to 2*M/K maps); NP and
the mode come from ``LC_NP_M1`` and ``LC_INT8``. KBYTES and KOFF are those
of the dense blob of the descriptor page (section Kernel blob for INT16,
section INT8 and compressed weights for INT8). For a WCOMP layer the same
dense values are given: KBYTES is then the size the pass's weights expand
to (its biases and dense weight rows), and KOFF is not the pass's offset
in the compressed blob, which the kernel loader and the read DMA keep
themselves (kernel memory page). ``PC_KHALF`` is zero (no next-pass
prefetch in this loop).

``pass_cfg`` is driven from these registers, which change only at layer
start, at advance and in setup, so it is stable from ``pass_start`` to the
end of the pass. Every ``pass_cfg`` bit is a register output with no logic
after it; FIRST (P = 0) has its own register, set at layer start and cleared
at advance.

Kernel passes and next-pass prefetch (lsn_seq_kpass)
----------------------------------------------------

The kernel of pass p is loaded as *kernel pass* p: ``lsn_seq_kpass``
(``rtl/seq/lsn_seq_kpass.v``) runs the kernel-pass sequence k = 0 ..
NPASS-1 next to the pass loop and sends the command of each kernel pass
to the read DMA's kernel client and to the kernel loader (read DMA page,
Kernel client; kernel memory page, lsn_kmem_loader)::

  kp_start                     pulse (its own flop, copies as the others)
  kp_koff, kp_kbytes (32 each) region of the pass in the blob (read DMA)
  kp_np_m1 (8), kp_half, kp_last   the pass, its half, last pass (loader)

Its sizes come from a second instance of ``lsn_seq_pass`` (``u_kpass``),
initialised with the pass loop at layer start and advanced at each
``kp_start`` that was not the last: kernel pass k gets exactly the dense
``Np'-1``, LAST, KOFF and KBYTES that pass k gets from ``u_pass``.

* Prefetch rule: ``PF`` = ``ceil(NIN/K)*KH*KW <= KB_WORDS/2`` (registered at
  layer start: ``((NIN-1) >> CLUSTER_LOG2) + 1``, a 10x6 multiply, a
  compare, one step each). With PF, pass p reads half ``p & 1`` of every
  kernel bank and bias bank p & 1 (``PC_KHALF``, a flop of lsn_seq_kpass
  that replaces the zero of ``u_pass`` in ``pass_cfg``), and kernel pass k
  is written to half ``k & 1`` (``kp_half``). Without PF both are 0.
* When: kernel pass 0 starts with ``pass_start`` of pass 0. Without PF
  kernel pass p starts with ``pass_start`` of pass p (as before). With PF
  kernel pass p+1 starts in PRUN of pass p as soon as (a) the kernel of
  pass p is loaded (``kl_pass_done``, counted after the blank of
  ``pass_start`` as for the pass-done levels), (b) ``u_kpass`` is ready
  and (c) pass p is not the last; the half it writes was read by pass p-1,
  which has ended. If pass p ends before its condition (a) can start it,
  kernel pass p+1 starts with ``pass_start`` of pass p+1 instead (same
  cycle). A pass therefore starts without a kernel load when its kernel
  was prefetched, and ``kl_pass_done`` (the loader's level for the running
  pass) is then high soon after its ``pass_start``.
* Region: dense layers (``LC_WCOMP`` = 0): ``kp_koff`` = KOFF of kernel
  pass k, ``kp_kbytes`` = its KBYTES, cut to ``LC_KBYTES - kp_koff``
  (zero if negative) when ``LC_KBYTES`` != 0 (VERSION 0x02), so the read
  never passes KERNEL_BYTES; the loader reports a pass that needs more
  (check PAST). Compressed layers: ``kp_koff`` = 0 for k = 0, else the
  loader's ``kl_kend`` (the end of part k-1, stable since that part's done
  level rose), ``kp_kbytes = LC_KBYTES - kp_koff`` (the rest of the blob;
  the loader stops the stream at the part's end). The subtract and the cut
  take one register stage each, in the cycles before ``kp_start`` (the
  command registers hold the result from then on). The region pipeline is
  three registers (offset; rest of the blob; bytes) and is valid after
  three cycles with stable inputs; FENCE waits for it (``kp_rdy``) when the
  kernel pass starts with the pass, so pass 0 of a layer starts up to three
  cycles later than the pass setup alone would allow (later passes: the
  pipeline runs during PSET).
* Pass done: unchanged: PRUN ends when the four done levels are high
  (``kl_pass_done`` means the kernel of the running pass). The layer ends
  after the last pass as before; no kernel pass is started after the last
  pass, so ``kl_kernel_crc`` at LEND covers every part.
* Abort, error, flush: ``lsn_seq_kpass`` returns to idle with the flush;
  the loader drops both halves' done levels; the next layer starts from
  kernel pass 0. A layer error from the loader (``kf_ev``: status
  LSN_ST_KFORMAT_ERR, layer-error code after the input-side errors) ends
  the layer like the other layer errors.
* Fence: only pass 0's input waits for the fence; kernel pass 0 starts with
  pass 0 as before, and kernel passes never run ahead across a layer.

Chain FSM (lsn_seq)
-------------------

=========  ==============================================================
state      action
=========  ==============================================================
IDLE       pop a job when queued and not ``qch_hold``; start its fetch
WAITD      wait for a buffered descriptor; load it into lsn_seq_valid
CHECK      validation runs; parity error -> abort (FAULT) with
           ``desc_par_ev``; rule failed -> ``desc_err_ev``, end ERR
           (write-back unless FETCH); pass -> LSTART
LSTART     ``layer_start`` (one cycle); pass loop initialised
PSET       pass setup P1..P6
FENCE      pass 0 waits for ``wd_idle`` unless NO_FENCE; every pass waits
           for ``kp_rdy`` (section Kernel passes)
PSTART     ``pass_start`` (one cycle)
PRUN       wait for kl, idp, pre and wd pass done, all high in the same
           cycle; the done levels count only from ``LSN_BND_DONE_LAT``
           (4) cycles after the ``pass_start`` cycle (below). Not LAST
           pass: advance, PSET. LAST pass: LEND
LEND       one cycle: totals ``wd_out_bytes``, ``wd_out_crc``,
           ``kl_kernel_crc`` captured; status OK
WB         ``wb_valid`` with ``wb_addr`` = descriptor + 0x70 and ``wb_data``
           = {KERNEL_CRC, OUT_CRC, OUT_BYTES, STATUS} (STATUS in 31:0),
           held until ``wb_ready``
WBW        wait for ``wb_done``
DONE       one cycle: ``last_*`` written, events (below), totals cleared;
           OK and not LAST: WAITD; else IDLE (or TMO after a drain time-out)
FLUSH      ``flush`` (one cycle); prefetch cleared; drain counters loaded
DRAIN      wait for ``units_idle`` (see Abort); then WB (error with
           write-back) or DONE
TMO        ``seq_drain_tmo`` high; only reset leaves
=========  ==============================================================

Because a layer ends only after ``wb_done`` and every pass waits for
``wd_pass_done``, ``wd_idle`` is normally already high at FENCE; the fence
covers writes still held by wdma when a chain starts after an abort drain
or from outside the layer flow, and NO_FENCE skips that wait.

``layer_active`` is high in LSTART, PSET, FENCE, PSTART and PRUN.
``layer_cfg`` changes only during WAITD/CHECK, so it is stable from
``layer_start`` until the next descriptor load.

Pass-done sampling. Through the partition boundaries (partitions page,
Control from the host side) a datapath unit sees ``pass_start`` one cycle
after seq, clears its done flop a cycle later, and the level comes back
through its partition's output flop: in the first cycles after
``pass_start`` seq may still see the previous pass's levels high. A 4-bit
blank counter is loaded with ``LSN_BND_DONE_LAT - 1`` in PSTART (cycle T)
and runs down from T+1; the four levels count only while it is zero, so
with ``pass_start`` in cycle T the first cycle that can end the pass is
T + ``LSN_BND_DONE_LAT`` = T+4. ``LSN_BND_DONE_LAT`` is checked at
elaboration (1 to 16). An abort or a layer error is taken in every PRUN
cycle, blank or not.

The other levels that come back through a boundary were checked for the
same staleness:

* ``trk_resident`` is read only in step P6 of the next pass's setup, at
  least six cycles after a pass-done cycle that itself lies at least four
  cycles after ``pass_start``; ``idp_pass_done`` includes the unpacker's
  done (interfaces page), after which the tracker's residency no longer
  changes. Both cross the same single output flop of the input partition,
  so the value read in P6 is final. No blank is needed.
* ``units_idle`` is read only in DRAIN, whose end needs d >= 32 cycles
  after the flush; the flush reaches the datapath one cycle after seq and
  an idle level comes back within a few cycles, far inside that window.
  The drain time-out compares with ``drain_limit``, which must allow for
  the same few cycles; a stale low level only delays the end of a drain.
* ``wd_idle`` (fence), ``wb_ready``, ``wb_done`` and the wdma totals come
  from wdma in the host partition, with no boundary. ``kl_kernel_crc`` is
  read at LEND, the cycle after the pass-done cycle; the loader's CRC is
  complete one cycle after its last beat and ``kl_pass_done`` rises two
  cycles after it, and both cross one output flop of the PRE partition, so
  the CRC read is final.

Events. ``last_ev`` and the ``irq_*_ev`` pulses are registered: they are
high in the cycle after DONE, in which ``last_status``, ``last_desc`` and the
three totals already hold the new values. With status S and the layer's CTRL:

* ``irq_layer_ev``: the layer was written back (OK, DESC_ERR other than
  FETCH, layer error) and IRQ_ON_DONE is set.
* ``irq_chain_ev``: the chain ended: OK with LAST, or any other status.
* ``irq_error_ev``: S is not OK.
* ``irq_abort_ev``: the end was an abort or fault drain (S is ABORTED, FAULT
  or DRAIN_TMO).

``last_status`` = {LAYER_TAG, 8'h00, S}: the tag of the descriptor once it
is loaded, also for an abort during its copy (CTRL is always copied, above);
zero for an abort in WAITD (not loaded). ``last_desc`` = address of the
descriptor: the chain head, or the NEXT that the chain FSM followed at the
previous DONE, kept in a register from then on (the slots hold the chain in
order, so it is the address of the descriptor loaded); for an abort in
WAITD the one being waited for. ``wb_addr`` and ``desc_err_addr`` use the
same register. Totals are the captured values for OK, the values at the end
of the drain for a layer error, an abort or a fault after ``layer_start``,
and zero otherwise (a descriptor error, an abort in WAITD or during the
copy): they are cleared at DONE.

``layer_cfg``'s LAYER_TAG (``layer_tag`` of the safety unit: ERR_FIRST.TAG
is its value in the cycle the event reaches that unit) is CTRL of the
current-descriptor registers: the tag of the descriptor loaded last, from
two cycles after its load on front-camera (three on driver-monitor, whose
CTRL is in entry 1) until the next load, also after its layer has ended or
been aborted. An event between an end and the next load, or in the cycles
after a load before that change, takes the previous descriptor's tag; before
the first load after reset the value is not defined (the current-descriptor
registers have no reset).

Errors, abort and drain
-----------------------

* Descriptor error (CHECK): ``desc_err_ev`` with ``desc_err_addr`` =
  descriptor address; then FLUSH, DRAIN (this clears the prefetch, which may
  have a fetch in flight), WB with DESC_ERR (not for FETCH), DONE; the chain
  ends.
* Layer error: ``layer_err_ev`` while ``layer_active`` ends the layer with
  ``layer_err_code``: FLUSH, DRAIN, WB, DONE; the chain ends.
* Parity error: ``desc_par_ev`` with ``desc_par_addr`` = {slot, word} of
  the first failing word: bits 4:0 the word index (0-15 descriptor words at
  byte 4*index, 16 flag word, 17 address word), bits 6:5 the slot (0-3) the
  descriptor was fetched into, bits 39:7 zero; then as a fault abort with
  status FAULT.
* ``fault_abort`` or ``sw_abort`` in any state from WAITD to DONE: FLUSH,
  DRAIN, DONE with FAULT (``fault_abort``, also when both) or ABORTED; no
  write-back. The same in DRAIN of an error end turns it into an abort (no
  second flush). In FLUSH or in DRAIN of an abort they are absorbed; in IDLE
  and TMO they are ignored. An abort has priority over a layer error and a
  pass done in the same cycle; a layer error over a pass done.
* DRAIN counts cycles d = 1, 2, ... after the flush cycle. It ends in the
  first cycle with ``units_idle`` high and d >= 32 (``LSN_SEQ_DRAIN_MIN``: a
  ``fault_abort`` caused by the same event, which the safety unit raises
  within 16 cycles, falls inside the drain). It times out in a cycle with
  ``units_idle`` low and d >= ``drain_limit`` (``drain_limit`` = 0: no
  time-out): status DRAIN_TMO, DONE, then TMO. After a drain the job queue is
  unchanged and the next queued chain runs normally.

Timing
------

``layer_start``, ``pass_start``, ``flush``, ``wb_valid``, ``layer_active``,
``seq_chain_active`` and ``seq_drain_tmo`` are flops loaded with the decode
of the next state (``x <= (st_d == S_X)``), so each equals a decode of the
state register in every cycle while the port is a flop output. The three
pulses also leave as ``NCP`` copies each (``layer_start_cp``,
``pass_start_cp``, ``flush_cp``; NCP = ``LSN_CP_NUM`` in the host side, 1 by
default), each copy a flop of its own (``keep``) loaded with the same decode,
one per load group (partitions page, Control from the host side): the
high-fanout nets are cut at seq, with no added cycle. The scalar ports have
no load in the host side; the bound checker watches them. Inside seq
the state register feeds only the next-state logic and a few local decodes
(``st_lstart``, ``st_flush``, ``st_active``); no output flop feeds logic
inside seq. Every bit of ``layer_cfg`` and ``pass_cfg`` is a register
output (above), as are ``last_*``, the events and ``desc_*``. Outputs that
stay inside the host partition are not all flops: ``seq_busy`` (an OR with
the job count), ``job_full``, ``dsc_req_valid`` (a decode of the fetch
state), ``inj_par_done``, and ``wb_addr`` / ``wb_data`` (a 2:1 choice of
registers, stable while ``wb_valid`` is high). Worst stages (2.0 ns): the
slot RAM read into the current-descriptor registers (one SRAM access, an
enable mux), the V_PAR parity check (19 trees of 33 bits from registers, a
priority encoder), the quotient step (18-bit compare and subtract), the
16x16 multiply and the 32-bit adds of the region checks, the group loop
(11-bit compare and subtract), the 10x10
multiply of P4, the 32-bit KOFF add and KBYTES add, the low 32 bits of the
pass base, the 32-bit drain down counter. 40-bit sums are split over two
cycles; no compare follows an add in the same stage.

A two-layer chain (front-camera, read latency L cycles from the AR handshake
to the first beat, 8 beats per descriptor, descriptor A with LAST clear,
B with LAST set, both NGRP = 1, one pass each); cycles counted from the
``job_push`` cycle (0)::

  1        IDLE: job popped
  2        F_REQ A: dsc_req_valid (accepted in the first cycle with ready)
  ...      beats of A; dsc_last in cycle a-1, F_PUSH A in cycle a
  a+1      WAITD sees A: load; slot 0 read in a+1 .. a+5 (NE = 5). Fetch
           engine F_IDLE; F_REQ B (slot 1) from a+2
  a+2      CHECK: V_LOAD (a+2 .. a+6), V_PAR (a+7), V_FMT, V_ADDR, V_RANGE,
           V_SHAPE, V_GRP, V_CAP, V_SEGL (a+14), V_RGN (a+15 .. a+33),
           V_END (a+34) for NGRP = 1
  a+35     LSTART (layer_start)
  a+36     PSET: P1 .. P6 (a+36 .. a+41), ready at a+42
  a+43     FENCE (wd_idle high)
  a+44     PSTART (pass_start); PRUN from a+45
  r        first PRUN cycle from a+48 on with the four pass-done levels
           high; a next pass would start at r+9 (PSET, FENCE, PSTART)
  r+1      LEND
  r+2      WB: wb_valid, handshake in cycle w0 (first cycle with wb_ready)
  w        wb_done; w+1 DONE; w+2 last_ev (and irq_layer_ev if IRQ_ON_DONE)
  w+2      WAITD: B is already in slot 1, load in w+2; B runs as A, at its
           DONE irq_chain_ev; then IDLE

The cycle numbers above follow from the state sequence; they were not
measured in a simulation of this tree. An earlier smoke simulation of lsn_seq
alone (with the descriptor buffer in flops and 9 + NGRP cycles of
validation) with models of rdma, the pass-done sources and wdma matched
``dv/model/desc_ref.py`` for three layers (one with 64 passes), a descriptor
error ended the chain with its write-back, and a software abort was followed
by a chain that ran normally.

How it is tested
----------------

The unit tests (dv/unit/seq) drive the ports with models of rdma (descriptor
images from ``dv/model/desc_ref.py``, random latency and ``dsc_err``),
the four pass-done sources (random delays), wdma (``wb_ready``,
``wb_done``, ``wd_idle``) and safety (``fault_abort``), and check
``layer_cfg``, ``pass_cfg``, the write-back data, ``last_*`` and the event
pulses against the Python reference: random valid descriptors and one
descriptor per validation rule, chains of 1-8 layers, multi-pass layers,
aborts and faults in every state, layer errors, drain time-out, parity
injection, a full job queue and ``qch_hold``. ``dv/sva/lsn_seq_chk.sv`` is
bound in every test; its pass tracking counts the four levels only once
the blank after ``pass_start`` has run out. The datapath model of most tests
clears the four levels in the ``pass_start`` cycle; ``tb_seq_stale_done``
holds them high after ``pass_start`` through T+3 (every pass must then end
when the model's work ends) and through T+4 (the pass must end in T+4, on
the stale levels, as this page specifies). An abort or a layer error inside
the blank window is not exercised.

VERSION 0x02 (this tree): the unit tests of the list were run in both
configurations; all passed except tb_seq_bad_desc@dm, whose VERSION vector
has VERSION 0x02, which is now a valid version (the descriptor reference
and its vectors predate VERSION 0x02; the descriptor then fails
KBYTES_ZERO). A smoke run in the build folder, not a unit test: the bench
of the list with vectors from a scratch copy of the descriptor reference
and its generator extended by the VERSION 0x02 rules of the descriptor page
(three in five valid descriptors of VERSION 0x02, half of them INT8 with
NP up to 2*M/K, and one descriptor per rule and version, including the
reserved INT8, WCOMP, OUT_CFG bit 17 and KERNEL_BYTES of VERSION 0x01 and
rules 40 and 41): tb_seq_chain, tb_seq_bad_desc, tb_seq_parity and
tb_seq_end_kernel passed in both configurations (``layer_cfg`` and every
``pass_cfg`` against the extended reference); tb_seq_mbist failed in both
on the flag entry of VERSION 0x02 descriptors, whose expectation in that
bench counts KERNEL_BYTES as reserved and lane 2 as zero.

Run with the descriptor slot RAM and the region rules (build folder, both
configurations): the unit tests above fail in 16 of 24 runs, each on a
descriptor of the committed vectors that the reference still counts as valid
but that breaks a region rule (four per configuration, three OUT_REGION and
one IN_REGION on front-camera, four OUT_REGION on driver-monitor; checked
with the reference's own pass and blob sums); the vectors and the reference
predate the region rules. On a copy of the tree with the region rules'
failure forced off and the checker of ``lsn_ram_1r1w`` bound (no read and
write of one entry in one cycle), all 24 passed. At the top level
(driver-monitor, before and with the control copies) top_3x3_directed,
top_chain2, top_abort_restart and top_mbist passed; top_err_desc_par reported
the parity error at {slot 1, word 0} (0x20) where the test expects the word
index alone (0), its only error. Front-camera top-level tests were not run
on this tree.

End before ``layer_start`` (address from the register of the descriptor
waited for, totals cleared at DONE), this tree, both configurations: the
unit tests of the list passed (40 of 40); top_abort_restart, top_chain2,
top_err_desc_par, top_err_fmt_stride, top_watchdog, top_drain_tmo and
top_drain_release passed (14 of 14). A smoke simulation of lsn_seq alone
(build folder, not a unit test), expected values from section Events: a
one-layer chain ends OK, the next chain's head is loaded and a software or
fault abort reaches seq 1 to NE+3 cycles after the load; and an abort in
WAITD of the second descriptor of a chain. Status, tag, LAST_DESC, the
totals and the events were as specified in every case; the same bench on
the sources before this change gave the previous descriptor's address for
an abort 1 to 3 (front-camera) or 1 to 7 (driver-monitor) cycles after the
load, and the previous layer's totals for the abort in WAITD. No unit test
aborts inside the copy.
