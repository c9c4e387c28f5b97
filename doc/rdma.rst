Read DMA (lsn_rdma)
===================

lsn_rdma is the AXI4 read manager of Lesath-NPU. It serves ten clients over
one AR/R channel pair: descriptor fetch (client 0), the kernel stream
(client 1) and the input group streams 0..7 (clients 2..9). It keeps up to 16
bursts in flight, each with its own ID, writes every R beat into a reorder
buffer (ROB) and hands the data to each client in address order; the beats
of each input group pass through that group's staging region of the
head-buffer RAM (HBR), so that a ROB slot is free again one round trip after
its AR whether or not the unpacker is parsing that group. Ports are
those of the ``lsn_rdma`` section of the unit-interfaces page; the core-side
AXI channels go to lsn_axi_cdc. ``BB`` below is the beat size in bytes
(``LSN_AXI_DW/8``: 16 on front-camera, 8 on driver-monitor).

The read DMA is three modules connected by wires in ``lsn_rdma.v``, one per
layout partition (partitions page, Read DMA: request side, response side and
staging side): ``lsn_rdma_req.v`` (request side: stream set-up, client
clears, the kernel generation, the burst generators, the slot policy, the
allocation register, the AR buffer, ``rd_idle``), ``lsn_rdma_rsp.v``
(response side: slot table, ROB, kernel output register, descriptor and
kernel ports, the merge of the two buffers' events) and ``lsn_rdma_stg.v``
(staging side: head-buffer RAM and group ports). Files below them:
``lsn_rdma_policy.v`` (slot counts, leases, eligibility, AR arbitration),
``lsn_rdma_stream.v`` (burst generator, one per client), ``lsn_rdma_slots.v``
(ID/slot table, R write stage, timeout scan), ``lsn_rdma_rob.v`` (ROB RAM,
in-order read scheduler, descriptor and kernel output FIFOs),
``lsn_rdma_stage.v`` (head-buffer RAM: group staging regions, their read
scheduler, the group output FIFOs).

Client regions and bursts
-------------------------

============  ============================================  ====================
client        region (start, bytes)                         started by
============  ============================================  ====================
descriptor    ``dsc_req_addr``, 128                         ``dsc_req`` transfer
kernel        ``LC_KBASE + kp_koff``, ``kp_kbytes``         ``kp_start`` (section
                                                            Kernel client)
group g       ``LC_IN_BASE + g*LC_IN_STR``, ``LC_IN_STR``   ``pass_start`` unless
                                                            ``PC_RESID``, for
                                                            g < ``LC_NGRP_M1+1``
============  ============================================  ====================

* A region covers the beats from ``start`` rounded down to a beat to the beat
  holding byte ``start + bytes - 1``. A region of zero bytes produces no
  burst and no beat, so no ``in_end`` either; for an input group (zero
  IN_GROUP_STRIDE) the unpacker reports the read past the stride without a
  beat (unpacker page, Errors). Start addresses are expected 16-byte
  aligned (seq validates the descriptor); the low ``log2(BB)`` address bits
  are ignored.
* Burst rule (exact, tests check it): the address space is cut into windows
  of 16 beats (256 bytes on front-camera, 128 on driver-monitor). Each burst
  covers the beats of the region inside one window: the first burst starts at
  the region start, every later burst at a window start; a burst ends at the
  window end or at the region end. Hence ``ar_len`` <= 15, bursts never cross
  4 KB (a window divides 4 KB), and a region of ``n`` windows gives ``n``
  bursts. ``ar_len`` [7:4] is zero. AxSIZE, AxBURST (INCR) and the other
  fixed attributes are driven by the top level.
* The kernel stream starts one cycle after ``kp_start`` (``KBASE + kp_koff``
  added in its own stage); group g starts ``g + 1`` cycles after it (the group
  address is accumulated, one addition per cycle, no multiplier). A stream's
  first burst candidate is ready three cycles after its start (byte count,
  end address, candidate register); the allocation follows the grant by one
  cycle (grant register) and ``ar_valid`` the allocation by one cycle (AR
  buffer). The slot table, the order FIFOs and the time stamp take the
  allocation one cycle after it, from the request side's allocation register
  (in the cycle ``ar_valid`` can first rise). Each stream advances one burst every second cycle at most, and
  the arbiter grants at most every third cycle.
* A start also drops whatever is left of the same client's previous region
  (normally nothing: the loader takes the whole kernel region and the
  unpacker ends every group with ``in_grp_done``).
* The descriptor client accepts a request (``dsc_req_ready`` high) when its
  previous fetch has issued its single AR; it delivers 8 (front-camera) or 16
  (driver-monitor) beats with ``dsc_last`` on the last one.

Client data ports
-----------------

Every client port is valid/ready. Data of one client arrive in address order,
one beat per transfer, whole beats: the last beat of a region is a full beat
even when ``bytes`` is not a multiple of ``BB`` (clients know the length).

* ``kd_last`` marks the last beat of the kernel region of the pass.
* ``in_valid``/``in_data``/``in_end`` show the head beat of group ``in_sel``;
  each group has its own output FIFO of four beats (flops), so the outputs
  follow a change of ``in_sel`` in the same cycle (a combinational 8:1
  select). Behind it each group has a staging region of 256 beats in the
  head-buffer RAM (section Head-buffer RAM). ``in_ready`` pops group ``in_sel``. ``in_end`` marks the last beat
  of the group's stride region. In the block ``in_sel`` and ``in_ready``
  come from the group-stream sender on the host side, which may pick another
  group every cycle (partitions page, group stream).
* ``in_avail[g]`` is high when group g has a head beat: the ``in_valid`` that
  ``in_sel = g`` would show (head buffer not empty and the client not being
  cleared: one AND of two flops). A group's ``in_avail`` stays high until its
  beat is taken or the group is cleared.
* ``in_grp_done[g]`` (pulse) stops group g: it issues no AR from the next
  cycle on, the beats of g in the head buffer and ROB are dropped one cycle
  after the pulse, and its outstanding bursts are drained and dropped. A beat
  of g taken in the pulse cycle itself is a normal transfer; from the cycle
  after the pulse, ``in_valid`` is low while ``in_sel == g`` until a later
  ``pass_start`` restarts g. A pulse that comes after ``pass_start`` but
  before group g's start (``g + 1`` cycles after it) keeps g from starting
  in that pass.
* ``dsc_err`` is high with a beat when that burst returned SLVERR or DECERR on
  any beat received so far; it is complete on the ``dsc_last`` beat (a beat
  is only delivered after it was received, and R beats of one ID come in
  order). Data of an error beat are delivered as received.

Latency: a descriptor or kernel beat is valid at the earliest 5 cycles after
its R handshake (R register, ROB write, ROB read, ECC decode register, output
FIFO); an input-group beat at the earliest 10 cycles after it (R register,
ROB write, ROB read, ECC decode, staging register, HBR write stage W1, HBR
write, HBR read, ECC decode, output FIFO). ``r_ready`` is always high: every outstanding burst
owns a ROB slot.

Kernel client
-------------

The kernel client reads one *kernel pass* per ``kp_start`` from the
sequencer (sequencer page, Kernel passes): the region ``[LC_KBASE +
kp_koff, LC_KBASE + kp_koff + kp_kbytes)``, with ``kp_koff`` and
``kp_kbytes`` stable from ``kp_start`` until the next one. It no longer
uses ``pass_start`` or the kernel fields of ``pass_cfg``. Without
next-pass prefetch the sequencer gives ``kp_start`` in the cycle of each
``pass_start`` with the pass's dense ``PC_KOFF`` and ``PC_KBYTES`` (INT16
and INT8 dense layers read exactly the regions they read before); with
prefetch it gives the next pass's region while a pass runs, so the kernel
stream of pass p+1 shares the read channel with the input of pass p under
the slot policy below (the kernel cap of 15 slots and the reserved slot of
the parsed group are unchanged). For a compressed layer the region runs
from the pass's first byte to KERNEL_BYTES; the loader stops it at the
end of the pass's part.

* ``kd_stop`` (pulse, from the loader): stops the kernel client exactly as
  ``in_grp_done`` stops a group: no AR from the next cycle on, the kernel
  output FIFO and ROB beats dropped one cycle later, outstanding kernel
  bursts drained and dropped. A ``kp_start`` also drops whatever is left of
  the previous region (as every start does).
* ``kd_gen``: a generation bit sent with every kernel beat, flipped in the
  cycle the client is cleared by a ``kp_start``; cleared by ``flush``.
* Kernel output register: the beat offered on ``kd_*`` is held in a
  register with its generation (one cycle more than the other clients: a
  kernel beat is valid at the earliest 6 cycles after its R handshake).
  From a ``kp_start`` or ``kd_stop`` until the client's clear no beat of the
  kernel FIFO enters it; a beat already offered when a region is dropped
  stays offered until it is taken (valid/ready), carrying the dropped
  region's generation (or, after a ``kd_stop``, the current one while no
  pass loads), and the loader takes and drops it. So ``kd_valid`` never
  falls without a transfer except at ``flush``. Beats of a stopped region that had already left the
  read DMA (partition boundary flops and skid buffers) keep the old
  generation, and the loader drops them; every beat of the new region
  carries the new one.
* Ordering: ``kd_stop`` leaves the loader in the cycle after the part's end
  and reaches the read DMA through the same two boundary flops as the
  loader's done level reaches the sequencer, which starts the next kernel
  pass at the earliest one cycle after it sees that level; a stop therefore
  never reaches the read DMA after the next ``kp_start``.
* ``kd_last`` marks the last beat of the region as before (for a compressed
  layer: the beat holding the blob's last byte).

Slots, IDs and the slot policy
------------------------------

The ROB holds 16 slots of 16 beats; slot s is ROB rows ``16*s .. 16*s+15``
and AXI ID s. A slot is allocated with its AR and freed when its last beat
is read out of the ROB (into the output FIFO of the descriptor or kernel
client, into the staging region of an input group), or, for a dropped slot,
when its last R arrived. The free reaches the slot table and the counts one
cycle after that read (a registered free event, with the slot's owner). A
dropped slot whose last R has arrived is picked by the drop engine (the
lowest such slot) into a register with its owner and freed from there in
the next cycle without a read-out free, so it is free at the earliest two
cycles after the edge that counted its last R.
Slot state: ``free``, ``owner`` (client), ``len``, ``addr`` (burst address),
``region_last``, ``rcv`` (beats received, 0..16), ``cmpl`` (all beats in),
``err``, ``drop``, ``ts`` (allocation time), ``tmo_fired``.

::

  FREE --alloc (AR into the AR buffer)--> OPEN --last R--> CMPL
  OPEN/CMPL --last beat read out of the ROB--> FREE
  OPEN/CMPL --flush or in_grp_done of the owner--> drop set
  CMPL with drop --drop engine (one slot per cycle)--> FREE

Allocation takes the lowest ID free in the grant cycle (a priority encoder
over the free mask, registered with the grant). That slot is still free in
the allocation cycle: a grant is made only when neither that cycle nor the
one before allocates, and the slot table takes an allocation from the
allocation register one cycle after the request side, at the end of the
second cycle after its grant; so at the next grant (the third cycle after
the previous one at the earliest) the free mask already holds every earlier
allocation, and only an allocation takes a slot. A lower slot freed in the
grant cycle itself is left for a later grant (any free ID is legal; IDs stay
unique among outstanding bursts).
A client may allocate when it has a burst ready and (every term is held in a
register, the eligibility vector is registered):

* at least one slot is free;
* slot cap: it holds fewer slots than its cap: descriptor 1, kernel 15, each
  input group 14, and all input groups together hold fewer than 14. So the
  kernel and descriptor clients can always get a slot, and the input side
  cannot starve the kernel load it depends on;
* lease (input groups only): group g holds a lease of at most ``LEASE`` =
  256 beats, its staging region (section Head-buffer RAM). The lease counts
  the beats the group has requested by AR and not yet moved out of its
  staging region into its output FIFO. A group may allocate while at least
  16 beats of its lease are free (any burst fits). The grant takes
  ``len + 1`` beats of lease; the staging read scheduler gives back one beat
  for every beat it moves to the output FIFO (registered, one cycle later);
  a clear of the group sets the lease back to 256;
* reserved slot: a client other than group ``rsv_grp`` needs two free slots
  when group ``rsv_grp`` has bursts left to issue, holds no slot and has at
  least 16 beats of free lease. ``rsv_grp`` is the group the unpacker parses
  (its ``in_sel``, registered at the partition boundary), which therefore
  always gets a slot, and the unpacker never waits on data that other
  groups keep from it. The group delivered (``in_sel``) plays no part in
  the slot policy.

Policy and reasoning. Every beat a group requests has its place in the
group's staging region before its AR is issued, so the ROB never waits on a
consumer: a group's slot is free again about one round trip after its AR
(its beats arrive and are moved to staging at one beat per cycle), whether
or not the unpacker is parsing that group. The split of the 16 slots follows
demand and draining state instead of a division by the group count: a group
that is not drained fills its staging region, stops at 256 beats of lease
and then holds no slot at all; a group that is drained gets its lease back
at the rate it is read and takes the slots the others leave. A client that
is not draining therefore never takes all slots (a group holds slots only
for data in flight, at most 14; the kernel at most 15, so the parsed group
keeps one through the reserved-slot rule even while the kernel loader
stalls).

The unpacker parses the groups of one image row one after the other (rows
of all groups for row y are stored one after the other): group 0 for one
compressed row of L beats, then group 1, and so on, so the parsed group
changes every L beats, with L from a few beats (8 groups of 16 channels,
narrow map) to thousands (128 channels per group, wide map). Let T be the
round trip from a grant to the beat in staging, about 200 core cycles at a
150-bus-cycle memory latency (section Throughput). A beat of group g that
the unpacker takes at time t was requested when its lease became free, that
is when the beat ``LEASE`` places earlier in the same group left the staging
region, and it is in staging T cycles after that. A group is consumed at
most one beat per cycle, so any ``LEASE`` consecutive beats of one group
take at least ``LEASE`` cycles to be consumed; with ``LEASE`` >= T the beat
is always there in time, for every row length and every group count, and R
carries whatever the unpacker takes. The previous policy (a static cap of
14, 7, 4, 3, 2, 2, 2, 1 slots per group for 1..8 groups, data held in the
ROB until the unpacker took it) gave each group 256/N beats at most, less
the unread part of its slots, and a group switch left the previous group's
bursts holding slots until its next turn: 79% R utilization with two groups
in the unit bench, and under 70% with eight. Sizing the lease by the group
count instead (2048/N beats) would not help the common multi-group case:
a layer has several groups because it has more than 128 input channels, so
each group has up to 128 channels and long rows; a switch to the next group
must find one round trip of its data staged, whatever N is.

A round-robin arbiter (lsn_rr_arb, 10 requesters) picks among the eligible
clients from registers; its grant is registered, and the allocation (free
ID, slot table, order FIFO, counts, lease, AR buffer) is made in the next
cycle from that register. At most one grant every third cycle, so the
registered eligibility is always computed from state that includes the
previous allocation (bursts are up to 16 beats; one burst per three cycles
keeps R busy as long as bursts average three beats, and only a region's
first burst is shorter than a window). AR payloads pass through an
lsn_skid_buf (outputs from flops) to ``ar_*``.

Head-buffer RAM
---------------

The head-buffer RAM (HBR) is one lsn_ram_1r1w_ecc of 2048 rows of
``DW + 2`` bits (``{err, end, data}``, SEC-DED, MBIST identifier
``LSN_MB_ID_RHB`` + 0, scan_en): 2048 x 139 bits on front-camera, 2048 x 74
on driver-monitor. Rows ``256*g .. 256*g+255`` are the staging region of
input group g, a circular FIFO with a write pointer, a read pointer and a
count of staged beats, all in registers.

* Write: a group beat read out of the ROB is decoded (D3), registered in
  the staging register, taken by the write stage W1 (which reads and
  advances ``wptr[g]``; four kept copies of the write port's enable, row and
  data, each driving the macro tiles of a quarter of the rows) and written
  at ``{g, wptr[g]}`` from the W1 flops in the next cycle (H1); at most one
  write per cycle. The lease guarantees the row is free. W1 keeps the
  partition input (the response side's staging register, ``sw_*``) off the
  write port of the 32 macro tiles; a beat offered in a cycle that clears
  its group is dropped at W1, and a W1 beat whose group is cleared in the
  write cycle is written to a row beyond the reset pointers and never
  counted.
* Read: a round-robin scheduler over the 8 groups (H2) reads one staged beat
  per cycle for a group whose output FIFO has a credit; the beat is decoded
  (H4) and written into the group's output FIFO. A row is read at the
  earliest one cycle after the edge that writes it (the count includes a
  beat from that edge), so the RAM never sees a read and a write of one row
  in one cycle. The scheduler's requests come from the unit's own counts
  and credits only; a group cleared in the cycle of its grant is read and
  its beat dropped by the generation check, with no lease return.
* Clear of a group (``in_grp_done``, flush, restart by ``pass_start``):
  pointers and count reset, generation flipped so that beats of the group
  still in the ROB read path or the HBR read path are dropped, lease 256.
* Output FIFOs: every client has an output FIFO of four beats in flops
  (``{err, end, data}``, the former head buffers). They stay in flops because
  ``in_data`` follows ``in_sel`` in the same cycle: the head beat of every
  group is read in parallel by the 8:1 select. Four entries are what one
  beat per cycle needs across the read loop (credit, RAM read, decode, FIFO
  write: four cycles from a credit's use to its return), so the FIFOs cannot
  be shorter without changing the group-stream boundary (see the
  known-issues page). The descriptor and kernel clients are written straight
  from the ROB read path: they are drained by their clients (seq, the
  kernel loader), and their ROB slots are their lease.

Pipeline (2.0 ns per stage)
---------------------------

=====  ===================================================================
stage  work
=====  ===================================================================
S1     stream set-up: ``start + bytes - 1`` (40-bit add, own stage)
S2     burst candidate: window compare, ``len`` (4-bit), registered
A1     eligibility from slot counts, group total, lease (registered)
A2     RR arbitration; grant registered
A3     allocation from the grant register: counts and lease update, AR
       skid buffer input, allocation register (free ID picked in A2)
A4     response side: slot table write, order FIFO push, time stamp, from
       the allocation register
R1     R beat register (``r_last`` included); ROB write at
       ``{id, rcv[id]}``; ``rcv``/``cmpl``/``err`` update; open and
       RLAST checks; error event register
D1     ROB read scheduler: per client, head slot from its head register
       (filled from its order FIFO), beat
       available (``rcv > read pointer``), for descriptor and kernel an
       output-FIFO credit; RR over 10 clients; ROB read; free event
       registered
D2     ROB RAM read
D3     registered SEC-DED decode (lsn_ram_1r1w_ecc); descriptor/kernel
       output FIFO write, or group beat into the staging register
W1     HBR write stage: the staged beat registered in four copies, write
       pointer advanced
H1     HBR write from the W1 flops (SEC-DED encode in the wrapper, one
       encoder per copy)
H2     HBR read scheduler (RR over groups with a staged beat and an
       output-FIFO credit); HBR read; lease return registered
H3     HBR RAM read
H4     registered SEC-DED decode; group output FIFO write
=====  ===================================================================

Each client keeps an order FIFO of its slot IDs (pushed at allocation; its
head slot and that slot's length in a head register) and a read pointer; the ROB read scheduler reads one ROB beat per cycle (the
unpacker and the loader each take at most one beat per cycle, and R brings
0.8 beats per core cycle). Output-FIFO credits count buffered beats plus
reads in flight, so a client streams one beat per cycle with four entries.
Reads in flight carry a per-client generation bit, flipped when the client
is cleared, so data of a dropped client never reach its staging region or
output FIFO.

Timing: the slot counts, the group total and the leases are updated only
from registers (the grant register, the registered free event, the
registered lease return); the eligibility is registered. No path from the
ROB read scheduler or from the arbiter reaches a count in the same cycle.

Slot decisions near their loads. The slot counts and the allocation fan out
to many flops (12 counters; the slot table's 16 entries of about 60 flops
each, written at allocation; ten order FIFOs; the AR buffer), so each of
these decisions starts at flops:

* Free event (``fe_*``, to the per-client counts, ``used`` and the group
  total): a 2:1 select between the read-out free (``fr_valid``, ``fr_id``
  and ``fr_cli``, the client read, all registered in the ROB scheduler) and
  the drop engine's registered pick (``de_id`` and its owner), the read-out
  free first. The counters decode a 4-bit client number from flops; the
  drop engine's priority encoder and the 16:1 owner select are before the
  pick register, no longer before the counters. A slot that is the pick, or
  whose read-out free is in the same cycle, is not picked, so no slot is
  freed twice.
* Allocation (``al_*``): the free ID is the register filled in the grant
  cycle (above), and the response side takes the allocation from the
  allocation register (the partition boundary), so the slot table's write
  enables, the order FIFOs' write
  data, the AR buffer and the time-out scan take it from a flop; the grant
  register is kept one-hot beside its index, so the allocation's cancel (a
  stop or restart of the granted client in the allocation cycle) and the
  candidate takes are AND-ORs of flops and the inputs ``st_stop`` /
  ``st_start``, without the 10:1 selects by the client index.
* Cost: none in cycles of the allocation loop (a grant in cycle n, the
  allocation in n+1, the next grant in n+3 at the earliest, as before) or
  of a read-out free. A dropped slot (after ``flush``, ``in_grp_done`` or
  ``kd_stop``) is freed one cycle later than when the drop engine freed it
  straight from its priority encoder; the drain after a flush and
  ``rd_idle`` wait that cycle more.
* ROB read scheduler (D1): each client's head slot ID and that slot's
  ``len`` are in a head register, loaded from the order FIFO's output when
  the head is empty or its last beat is read (the next slot is then in the
  register in the next cycle, as the FIFO's next entry was before, so
  back-to-back slots of one client read one beat per cycle; a slot reaches
  an empty head one cycle after its allocation, long before its first R).
  The beat-available compare selects the head slot's ``rcv`` by that flop
  instead of through the FIFO's 16:1 output select, and ``last_beat``
  compares with a flop instead of a 16:1 select of ``len``. Still in the
  cycle: the 16:1 select of ``rcv``, the compare, the round-robin arbiter
  over ten clients and the 10:1 select of the ROB read address.
* None of these paths has been timed: no synthesis of the read DMA ran
  before or after.

Hazards: the ROB row of beat k is written in R1 and ``rcv`` counts it at
the same clock edge, so a read of it is always at least one cycle after the
write (the RAM never sees a read and a write of one row in one cycle). A
slot freed by the read of its last beat can be reallocated two cycles later;
its new data return only after a full AXI round trip.

Timeout, errors, flush
----------------------

* Timeout: a free-running 32-bit cycle counter is stored in ``ts`` at
  allocation. A scan visits one slot per cycle (16-cycle round) in a 3-stage
  pipeline (read ``ts``; subtract; compare and re-check the slot is still
  open). ``tmo_ev`` fires once per slot with ``tmo_addr`` = burst address
  when the last R is still missing ``axi_timeout`` cycles after allocation;
  it fires between ``axi_timeout`` and ``axi_timeout + 19`` cycles after
  allocation (allocation is 1 cycle before ``ar_valid`` can rise). The time
  stamp is taken from the allocation register, one cycle after the
  allocation, so the event comes ``axi_timeout + 3`` to ``axi_timeout + 18``
  cycles after the allocation (``axi_timeout`` >= 2).
  ``axi_timeout == 0`` disables the check. The slot stays allocated.
* ``r_resp`` SLVERR or DECERR: ``rerr_ev`` with ``rerr_addr`` = burst address
  (the ``ar_addr`` of that ID) one cycle after R1, once per burst (first
  error beat); the slot's ``err`` bit drives ``dsc_err``.
* ECC: the ROB and the head-buffer RAM are the read DMA's buffers and report
  through the same sources (ROB_CE, ROB_UE). A corrected read raises
  ``rob_ce_ev``, an uncorrectable one ``rob_ue_ev``, one cycle after the
  decode, with ``rob_err_addr`` = the ROB row (0..255) for the ROB and
  ``0x800`` + the HBR row (``0x800``..``0xFFF``) for the head-buffer RAM. If
  both decode an error in one cycle, each event is the OR of the two and the
  address is the ROB row. Data are delivered (corrected, or as read for an
  uncorrectable word; seq aborts on the fault).
* Error injection: the ROB injection kind (``inj_ecc``, LSN_INJ_ROB) covers
  both RAMs. The ROB takes the request on its next functional write; the
  head-buffer RAM takes, on a write, the request of the cycle before it
  (registered in the response side as ``sw_inj``) when that cycle had no R
  beat, no ROB write and no HBR injection, so one request cycle corrupts one
  word and the ROB and the HBR never take one in the same cycle.
  ``inj_done`` is the OR of the two, in the cycle of the corrupting write.
  Armed while nothing is in flight, the request corrupts the ROB write of
  the next R beat (every beat is written to the ROB before it reaches the
  HBR). A row that took a request and is never read (its client cleared)
  gives ``inj_done`` and no ECC event.
* R responses outside the AXI protocol raise the same ``rerr_ev`` (AXI
  read-error source), one cycle after R1 like SLVERR/DECERR, once per
  offending beat (not once per burst):

  - stray beat: an R beat whose ID is not open (slot ``free``, or ``cmpl``:
    all ``len + 1`` beats already received). ``rerr_addr`` = 0 (no burst
    exists for the ID). The beat is dropped: nothing is written to the ROB
    and no slot state changes.
  - RLAST mismatch: a beat of an open slot with ``r_last`` high that is not
    the burst's last beat (``rcv < len``), or with ``r_last`` low on the
    burst's last beat (``rcv == len``). ``rerr_addr`` = burst address. The
    beat is handled as any other beat (completion is still counted from
    ``len``, the data are written and delivered); the slot's ``err`` bit and
    ``dsc_err`` are not set by it (only SLVERR/DECERR set them).

  A beat that is both an RLAST mismatch and the burst's first SLVERR/DECERR
  gives one event. A burst cut short by an early RLAST also times out if its
  remaining beats never come; beats sent after a late RLAST are stray beats.
  The bound checker (lsn_rdma_chk) checks that each of them is reported,
  with its address.
* ``flush``: no grant in the flush cycle (an allocation due in that cycle
  from the previous cycle's grant is cancelled: no AR, no slot); every stream
  stops; one cycle later all order FIFOs, staging regions and output FIFOs
  are cleared, every lease is set to 256 and every allocated slot gets
  ``drop``. An AR already in the skid buffer is still issued (AXI
  valid stability). Dropped slots take their R beats (``r_ready`` stays high,
  nothing is written to the ROB) and are freed after their last R.
  ``rd_idle`` is high when every slot is free, the AR buffer,
  the staging regions, the output FIFOs, the order FIFOs, the grant and
  allocation registers and both read pipelines are empty and no stream has
  bursts left. Each of the three sides registers its part of that level and
  ``rd_idle`` is their AND, registered: it shows the state of two cycles
  before (all three parts of the same cycle, so nothing on its way between
  two sides is missed).

Throughput
----------

Memory latency 150 bus cycles plus the crossing (about 4 bus cycles each way)
and the AR path (4 core cycles) gives a round trip of about 163 bus cycles;
in the block the host-side partition boundary adds one core cycle on AR and
two on R (partitions page, Host side), about 166 bus cycles.
At one beat per bus cycle that needs 166 beats in flight; the ROB allows 16
slots x 16 beats = 256. A slot is held for the round trip plus its 16 beats
plus the read-out (about 6 core cycles), about 184 bus cycles, so 16 full
slots sustain 256/184 = 1.4 beats per bus cycle: with the ROB emptied at
the R rate (staging for the groups, a draining kernel client), the R channel
is the limit (100% while full-length bursts are requested). In the unit
bench, with R one beat per core cycle and a 190-core-cycle latency, T (grant
to beat in staging) is about 200 core cycles and the 256-beat lease covers
it with a margin of 56 beats (section Slots, IDs and the slot policy). The
HBR write stage W1 (section Head-buffer RAM) adds one core cycle to T, one
beat of that margin; a ROB slot is freed at its ROB read, before W1, so the
slot round trip is unchanged.

* One input group and the kernel stream: both drain at one beat per core
  cycle; the group's lease covers T, the kernel holds up to 15 slots; R
  stays busy while either stream has bursts left; the first burst of a
  region may be short (window alignment), at most once per region.
* N input groups parsed row after row: whatever the row length, the parsed
  group finds one round trip of its data staged when the unpacker turns to
  it, and its new bursts are requested as it is read; the slots go to the
  groups whose leases the unpacker frees. The start-up costs one round trip
  (the first AR to the first R) and the end one drain of the last bursts.

Verification
------------

Multi-group read rate (for the test plan; the unit bench's utilization case
measures the same figure for one group). Memory latency 190 core cycles
(150 bus cycles), AR ready always, R one beat per cycle whenever a beat is
due (whole bursts, not interleaved), no error responses. One pass: a kernel
region of 16 KB and N = 1, 2, 4, 8 input groups of 64/N KB each (the same
bytes on both configurations). The kernel client is always ready. The input
consumer is always ready and parses rows: it holds ``in_sel`` (registered,
and ``rsv_grp`` = ``in_sel``) on group g until it has taken L beats of g,
then moves to group g + 1 (mod N), skipping groups that have ended; a group
ends with ``in_grp_done`` after its ``in_end`` beat. Row lengths L = 16
beats, L = 144/N beats (the front-camera 3x3 target layer: a 16-column row
of 128 channels at 50% density is 144 beats, split over N groups) and
L = 256 beats. Figure: R handshakes / cycles from the first AR to the last R;
target at least 90% (requirements: at least 90% read-channel utilization
with a 150-cycle memory model latency) for every N and L.

Run for the lease policy and the head-buffer RAM (commit of this page):

* The ten unit-test cases of tb_rdma on both configurations
  (``python3 dv/run_tests.py -k tb_rdma``): 20 of 20 passed.
  tb_rdma_util: 96.2% on front-camera, 98.1% on driver-monitor (one group
  and the kernel; 95.9% on front-camera before the change).
* The multi-group conditions above, run in a scratch bench in the build
  folder (the tb_rdma harness with a row-by-row consumer; not a unit test,
  the committed tests are the test plan's), front-camera: 93.3% to 96.0%
  over N = 1, 2, 4, 8 and the three row lengths (lowest: N = 2, 93.3%; the
  start-up round trip is most of the rest); driver-monitor (twice the
  beats for the same bytes): 96.5% to 98.0%. The same bench on the previous
  policy, front-camera, L = 16, 144/N, 64 and 256: 93.3% (N = 1), 61.2%
  to 92.7% (N = 2), 29.0% to 79.5% (N = 4), 10.0% to 69.2% (N = 8). With
  512 KB of input in total instead of 64 KB and rows up to 1,024 beats:
  94.4% (N = 8, L = 1,024) to 99.3%. With R beats interleaved across IDs
  (not part of the conditions), N = 8 and 128 KB of input: 93.2% with
  L = 18, 90.3% with L = 144; interleaving stretches every burst over the
  others, and the 16 slots, not the leases, are then the limit.
* Top level (dv/run_tests.py): top_3x3_directed, top_random_s1,
  top_abort_restart, top_err_rob_ce, top_err_rob_ue and top_mbist on
  driver-monitor, and top_perf on front-camera, passed. top_perf's read
  figure (top_perf@fc, the test of ``make perf``, run through
  dv/run_tests.py: R handshakes / bus cycles at a 150-cycle memory latency,
  one input group): 20,782 R beats in 22,648 bus cycles, 91.8% (90.5% with
  the previous policy).
* Not run: synthesis of the read DMA (no timing figure for the registered
  grant and free event); the head-buffer RAM is not in top_mbist's list of
  RAMs (that test checks the RAMs it names).

Run for the slot decisions from flops (section Slots, IDs and the slot
policy; commit 741c52d, dv/run_tests.py):

* The fourteen unit-test cases of tb_rdma on both configurations
  (``-k '^tb_rdma'``): 28 of 28 passed.
* Utilization against the unchanged read DMA (commit ceb73bc, the same
  benches): tb_rdma_util 96.2% on front-camera and 98.1% on driver-monitor,
  unchanged; tb_rdma_util_groups (the multi-group conditions above and the
  3x3 layer's rows) 92.7% to 96.1% on front-camera (before 92.7% to
  96.4%; the largest change N = 4, L = 16: 96.2% to 94.7%) and 94.6% to
  98.2% on driver-monitor (before 94.3% to 98.0%). The free ID chosen at
  the grant and the later free of dropped slots move individual bursts by
  a cycle; every figure stays above the 90% target.
* Top level (dv/run_tests.py through the top-level bench): on
  driver-monitor at commit 741c52d top_3x3_directed, top_abort_restart
  (abort with reads outstanding, then a restart: the drop engine's frees),
  top_kpass_pf, top_kpass_nopf, top_kpath_rand_s1, top_kpath_nopf,
  top_kpath_pf, top_kpath_abort_pf and the five top_kfmt tests passed;
  top_kpath_rand_s2 failed on its cover bins as listed on the known-issues
  page. On front-camera at commit bbde2e6 (same read DMA) top_3x3_directed,
  top_kpass_pf, top_kpass_nopf, top_kpath_rand_s2, top_kpath_pf,
  top_kpath_abort_pf and the five top_kfmt tests passed; top_kpath_nopf
  failed as listed (its dense layer's kernel blob overlaps the test's
  output region, the same values as before the change) and
  top_kpath_rand_s1 stopped at the bench's randomization of chain 2.
  ``make perf`` (top_perf_groups, the read figures of the README) was not
  run.
* Not run: synthesis of the read DMA (the paths above are not timed).


Run for the cut into request, response and staging sides (partitions page;
RTL of commit 1e2341d, dv/run_tests.py unless named otherwise):

* The fourteen unit-test cases of tb_rdma on both configurations
  (``-k '^tb_rdma_'``, with the three sides' bound checkers): 28 of 28
  passed. Against the same benches run on commit 3bccac0 (the uncut read
  DMA) every message of eleven cases per configuration is the same (tb_rdma_util 96.2% on
  front-camera, 98.1% on driver-monitor; tb_rdma_util_groups 92.7% to 96.1%
  on front-camera); tb_rdma_flush and tb_rdma_kstream differ after their
  first wait on ``rd_idle`` (one cycle later), tb_rdma_hbr_ecc in the
  staging row that takes the injection (row 62 of the group's last burst
  instead of 61: the HBR takes the request of the cycle before its write).
* ``make lint JOBS=2`` and ``make elab ELAB_JOBS=2``: passed, the
  registered-boundary check included (``lsn_part_rdma``,
  ``lsn_part_rdma_req``, ``lsn_part_rdma_rsp``, ``lsn_part_rdma_stg`` on
  both configurations).
* Top level on both configurations: top_3x3_directed, top_random_s1,
  top_abort_restart, top_err_rob_ce, top_err_rob_ue, top_drain_tmo,
  top_kpath_pf, top_slow_input and top_mbist, 18 of 18 passed; on
  front-camera top_perf and top_perf_groups passed with the figures of the
  uncut read DMA: read utilization at 150-cycle latency (kernel and initial
  input load) 92.39%, 91.39%, 92.80% and 91.65% with 1, 2, 4 and 8 input
  groups (20,774 R beats in 22,484 bus cycles with one group).
* Not run: synthesis of the three sides (their sizes are estimates, their
  input-fed paths are not timed); the other top-level tests.

Verification
------------

Run so far: Verilator ``--lint-only -Wall`` and slang on
both configurations, and a smoke simulation (not a unit test, run in the
build folder) with the bound checker: kernel and two group streams with a
150-cycle memory model, interleaved R across IDs and random back-pressure,
data order and content checked per client, ``in_end``, a group stop by
``in_grp_done`` and a flush with reads outstanding. With one group, the
kernel stream, 190 core cycles of latency (150 bus cycles) and R limited to
four beats in five core cycles, R was busy in 91.7% of its possible beats
from the first AR to the last R, the start-up latency included.

* Unit test (dv/unit/rdma, written from this page, independently of the RTL): an
  AXI memory model with 150-cycle latency, random R interleaving across IDs,
  random AR back-pressure, SLVERR/DECERR and withheld responses by address;
  random client back-pressure and ``in_sel`` changes; checks data order and
  content per client against the memory image, the burst rule above, caps,
  ``in_end``/``kd_last``/``dsc_last``, ``in_grp_done`` dropping, timeout
  window, error addresses, ECC injection, flush with reads outstanding
  followed by a new pass, and R utilization >= 90% for one kernel and one
  group stream with 150-cycle latency.
* Bound checkers: dv/sva/lsn_rdma_chk.sv on ``lsn_rdma`` (IDs unique among
  outstanding bursts at the AR, an R beat for an ID not outstanding reported
  with address 0 two cycles later, an ``r_last`` off the ``len``-th beat
  reported with the burst address, ``rd_idle`` only with nothing
  outstanding), and one per side, bound to the side's module so that they
  also run at the top level: dv/sva/lsn_rdma_req_chk.sv (AR valid/payload
  stability, no 4 KB crossing, ``ar_len`` <= 15, alignment, no allocation in
  a flush cycle, slot counts within 16, the allocation register),
  dv/sva/lsn_rdma_rsp_chk.sv (``r_ready``, an allocation names a free slot
  not outstanding and never comes with its client's clear, stray beats and
  RLAST mismatches reported, descriptor and kernel port stability and
  generation, the ROB and the HBR never injected in one cycle) and
  dv/sva/lsn_rdma_stg_chk.sv (``in_valid == in_avail[in_sel]``, group port
  stability, ``in_avail[g]`` held until the beat is taken or the group
  cleared); the arbiters' one-hot grants in lsn_rr_arb_chk.
* With ``in_avail`` and ``rsv_grp`` added, the unit tests drive ``rsv_grp``
  with their ``in_sel`` and check ``in_avail[in_sel]`` against ``in_valid``
  every cycle; all nine unit tests passed on both configurations.
* The reporting of R responses outside the protocol was run in a directed
  smoke simulation of the slot table alone (build folder, not a unit test): a
  beat for a free ID and one for a completed burst (event, address 0, no ROB
  write), ``r_last`` early and missing on one burst (one event each, burst
  address), a clean burst (no event). The nine earlier unit tests, which send
  no such responses, passed on both configurations with the change (no event
  without a cause). tb_rdma_protocol, added for these cases, passes on both
  configurations (114 events on front-camera, each matched in address and
  timing, every client's data exact).
