lsn_trk: input tracker
======================

The tracker stores the start line of every (row, group) pair of the input
map, answers the idp's row-start reads, keeps the ring tail for the
unpacker and tells the sequencer whether the input stayed resident.
File: ``rtl/trk/lsn_trk.v``.

Ports
-----

As on the interfaces page (section lsn_trk) plus ``clk``, ``rst_n``,
``scan_en``, the MBIST bus, one output added for the unpacker and one for
the input side's idle level (lsn_part_idp)::

  output tail_stable   // tail_line is the start of (keep_row, group 0) or
                       // the safe value below; low while an update is due
  output rd_busy       // a tail lookup due or a RAM read in flight (also
                       // one that a flush cancelled); an OR of flops

Parameters ``LINES`` (``LSN_PM_LINES``), ``ROWS`` (``LSN_TRK_ROWS`` = 512).
Layer fields used: H_M1, NGRP_M1; pass field RESID.

Storage
-------

``lsn_ram_1r1w_ecc`` of ``ROWS*8`` entries x ``LA_W`` bits
(``MB_ID = LSN_MB_ID_TRK``); entry address ``{row[8:0], group[2:0]}``.
The write port takes ``trk_wr_*`` every cycle it is valid (no back-pressure)
into a write register (enable, address, line); the RAM writes the entry in
the next cycle. Reads go through a read register the same way (below), so
reads and writes reach the RAM in the order the tracker took them. The read
and write registers have 8 identical copies (``NCP`` = 8 of the RAM
wrapper, common cells page): with the platform's macros the RAM is 32
``fakeregfile_128x64`` tiles, and each copy drives the four tiles of one
eighth of the entries, so no register drives the address or enable pins of
all 32.
ROWS equals the largest H, so no entry of a map is overwritten within a
layer and every start stays valid for resident passes.

Read port
---------

* idp: ``rd_valid``/``rd_ready`` with ``rd_row``, ``rd_grp``;
  ``rd_ready`` comes from flops and is low only in a cycle where the tracker
  issues a tail lookup (tail lookups first).
* ``rd_resp_valid``/``rd_resp_line``: in request order, exactly 3 cycles
  after the accepted request (one cycle in the read register, then
  ``LSN_RAM_ECC_LAT`` = 2: RAM, decode register; the interfaces page
  promises 2 or more), no back-pressure; ``rd_resp_line`` comes from the
  decoder and is valid only in that cycle. One read (idp or tail lookup) is
  accepted per cycle.
* The idp reads an entry only after the writer position has passed the
  pair's start (the unpacker writes the entry before that); reading an entry
  in the cycle it is written is not allowed (checker). Since reads and
  writes both pass one register, a read accepted in a later cycle than the
  entry's write reaches the RAM after the write, and the RAM never sees a
  read and a write of one entry in the same cycle.

Tail
----

``tail_line`` is the first line still needed: the start line of
(``keep_row``, 0). State: ``keep_q`` (last ``keep_row`` seen), ``started``
(rows whose group-0 start was written in this pass), ``last_start`` (line of
the most recent tracker write), a lookup-needed flag and a follow flag.

* ``keep_row`` changes (``keep_row != keep_q``): ``keep_q`` takes it. If the
  row's group-0 start is already written (``keep_row < started``) a lookup
  of ``{keep_row, 0}`` is issued in the next cycle (before any idp read);
  its response, 2 cycles later, becomes ``tail_line`` unless ``keep_row``
  moved again (the response's row is compared with ``keep_q``).
* Otherwise (row not started; no line of a row >= ``keep_row`` exists) the
  tracker follows the writer: ``tail_line`` takes ``last_start`` and then the
  line of every tracker write, until the write of (``keep_q``, 0), whose line
  is the exact tail. Every value taken is the start of a pair of a row below
  ``keep_row`` (or the exact tail), so it never frees a needed line.
* ``tail_stable`` (flop) is low in the cycle after a ``keep_row`` change,
  while a lookup is pending or in flight, and in the cycle after a write
  taken in follow mode; high otherwise.
* Streamed ``pass_start``: tail 0, started 0, follow mode (the first write,
  (0, 0) at line 0, ends it). ``PC_RESID`` ``pass_start``: state kept; idp
  restarting ``keep_row`` at 0 causes a lookup (the tail is not used since
  nothing is written).
* Timing: a ``keep_row`` change in cycle n gives the new ``tail_line`` in
  cycle n+5 (``keep_q`` register, lookup issued in n+1, read register, RAM,
  decode register, tail register); ``tail_stable`` is low from n+1 to n+4.

Residency
---------

``trk_resident`` (flop) is high when, since the last streamed
``pass_start``, the tracker write of the last pair (row H-1, group NGRP-1)
was seen and ``wr_wrap_ev`` was not; ``flush`` and a streamed
``pass_start`` clear it, a ``PC_RESID`` ``pass_start`` keeps it. It is
valid once the unpacker has finished the map (``unp_pass_done``): a wrap
while the last pair's lines are still being written clears it again, so the
sequencer must sample it only after the unpacker is done.

Errors and injection
--------------------

``ce_ev``/``ue_ev`` (``LSN_ES_TRK_*``): from flops, the cycle after a read
(idp or tail lookup) returned a corrected/uncorrectable word; ``err_addr``
= the entry address zero-extended. A tail lookup with an uncorrectable error
still loads the (wrong) tail; the fault path flushes the layer.
``inj_ecc``/``inj_done`` connect to the RAM's write port: the next write
that reaches the RAM while ``inj_ecc`` is set is corrupted, and ``inj_done``
pulses in that cycle, which is the cycle after the ``trk_wr_valid`` of that
write. ``flush`` clears the tail state, the pending lookup and
the response pipeline (returning data of earlier reads are dropped). A read
already in the RAM stages still completes and still raises its ``ce_ev`` /
``ue_ev``.

``rd_busy = need_q | (|rd_pipe_q)``: a tail lookup is due, or a read (idp
read or tail lookup) is in its address, RAM or decode stage. ``rd_pipe_q``
is a 3-stage shift register of the RAM read enable that neither ``flush``
nor a streamed ``pass_start`` clears, so a read that a flush cancelled
keeps ``rd_busy`` high as well. Timing: for a read accepted in cycle n,
``rd_busy`` is high in n+1, n+2 and n+3 and its ``ce_ev`` / ``ue_ev`` flop
is high in n+4, so the event is out at the latest in the first cycle with
``rd_busy`` low. lsn_part_idp's idle level needs ``rd_busy`` low
(partitions page, IDP-control partition), so a tracker ECC event, also of a
cancelled read, leaves that partition no later than the idle level.

Timing
------

The RAM's read port (``rd_en``, ``rd_addr``) and write port (``wr_en``,
``wr_addr``, ``wdata``) are driven by the tracker's read and write
registers with no logic between them and the RAM wrapper: the choice
between a tail lookup and an idp read, and ``flush`` / ``pass_start``,
``keep_row`` and ``rd_valid``, act on the register inputs. Inside the
wrapper each address bit passes the MBIST multiplexer (one gate) and then
fans out to every macro tile: with ``LSN_ASAP7`` the 4,096-entry RAM is 32
``fakeregfile_128x64`` tiles, so the low 7 address bits each drive 32 macro
pins and the upper 5 bits the tile selects. The wrapper takes one address
per port, so copies of the address register in the tracker would meet
again at that multiplexer and were not added; the fan-out after it is left
to the layout's buffering. The MBIST select (``mbist_en`` and the 8-bit
``mbist_id`` compare) drives the multiplexers' selects: that path starts at
the MBIST bus inputs, which the host side registers once per partition
(partitions page, Events, injection, performance and MBIST).

How it is tested
----------------

Unit tests (``dv/unit/trk``): random row-start writes in pair order and idp
reads with random ``rd_valid``, checked against a table model (order,
3-cycle latency); ``keep_row`` moves (single steps, jumps, moves during a
lookup, moves to rows not yet started) with ``tail_line`` checked against
the model value once ``tail_stable`` is high and never ahead of the true
tail (paused after a tail lookup that returns an uncorrectable entry, which
loads a wrong tail, until ``keep_row`` has moved and ``tail_stable`` is high
again); residency with and without ``wr_wrap_ev``; injection (``inj_done``
the cycle after the corrupted write) and ce/ue. In every cycle of every
test (``trk_latency.svh``) the bench checks the Tail timing above against
its own model of started rows and follow mode: ``rd_ready`` low exactly in
the cycle after a ``keep_row`` change to a started row; after a change in
cycle n to a row written by then, the new ``tail_line`` with
``tail_stable`` high in n+5 (in follow mode, by the later of n+5 and two
cycles after the write of (``keep_row``, 0)); ``tail_stable`` low in the
cycle after a change, from n+1 to n+4 for a lookup and in the cycle after a
write taken in follow mode, and high once ``keep_row`` has stayed four
cycles with no such write. An answer that does not come in its cycle
(``rd_ready`` low with no lookup due, ``tail_stable`` low when the tail is
due, a missing read response or ``inj_done``) ends the test at once with
the cycle numbers, so every wait of the bench on the tracker is bounded by
the page's latencies and no test ends by the runner's time limit. The
bound checker ``dv/sva/lsn_trk_chk.sv`` asserts the idp handshake,
responses exactly 3 cycles after each accepted read, no read of the entry
written in the same cycle, that a tail lookup blocks the idp read, ``ce_ev``
and ``ue_ev`` never together, and ``a_ev_busy``: a ``ce_ev`` or ``ue_ev``
only in a cycle after one with ``rd_busy`` high. The checker is also
compiled into every top-level test.

``trk_busy`` (``tb_trk_busy.svh``, both configurations) compares
``rd_busy`` in every cycle with the bench's own model of the definition in
section Errors and injection (a tail lookup due, or an idp read or a tail
lookup accepted 1 to 3 cycles before, also one that a flush cancelled).
Two reads that this page does not describe, an idp read or a tail lookup
in a flush cycle and a lookup due in a cycle in which ``keep_row`` changes
again, may leave ``rd_busy`` high or low in their three cycles, and nothing
else may. Every ``ce_ev`` / ``ue_ev`` must belong to a read of a corrupted
entry of that kind accepted exactly 4 cycles earlier (cancelled or not) and
come in the cycle after one with ``rd_busy`` high. Directed: maps of one
group with a single- or double-bit error injected into two entries; one idp
read of one of them, or one tail lookup of it, accepted 0 to 4 cycles before
a flush; idp reads of both by turns in each of the 5 cycles up to the
flush; a lookup 3 cycles before the flush with idp reads after it. Random:
16 maps with random injections, reads and ``keep_row`` moves, and a flush
while reads are in flight. The test fails if no event of a read that a
flush cancelled is seen.
