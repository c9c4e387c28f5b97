lsn_unpack: stream unpacker
===========================

The unpacker takes the input group streams from the read DMA one beat at a
time, finds the segments and row ends, and writes every (row, group) pair
line-aligned into the pixel-memory ring, recording each pair's start line
in the input tracker. The format is on the stream-format page.

Files: ``rtl/unpack/lsn_unpack.v`` (top), ``lsn_unpack_parse.v`` (beat
register, segment parse, group switching, format checks),
``lsn_unpack_chain.v`` (segment chain of a beat), ``lsn_unpack_pack.v``
(realign, line assembly, ring pointer, tracker writes), ``lsn_unpack_wq.v``
(line write queue and writer position). ``lsn_unpack`` connects the three
directly; the input-side partitions put the write queue and the writer
position with the pixel memory and feed the queue on credits, with the
tracker writes one cycle later (partitions page, Input side).

Ports
-----

Those of the interfaces page (section lsn_unpack) plus ``clk``, ``rst_n``
and one input added for the free-space rule::

  input  tail_stable   // from lsn_trk: tail_line is up to date with keep_row

Parameters: ``AXI_DW`` (`LSN_AXI_DW), ``PM_LINES`` (`LSN_PM_LINES),
``OVF_FILT`` (4, 2..15): cycles the overflow condition must hold,
``WQ_DEPTH`` (4, >= 2): line write queue. ``BW = AXI_DW/16`` words per beat.
Layer fields used: H_M1, W_M1, CPG_M1, CPGL_M1, NGRP_M1, SEGF, SEGL,
IN_BASE, IN_STR, INT8; pass field RESID.

INT8 layers (``LC_INT8`` set; stream format page, section INT8 streams)
are parsed at the same rate, one beat per cycle: the only differences are
the length of a segment's value list, ``ceil(k/2)`` words for k set bits
instead of k, and the pad-byte check (section Errors). Rows are stored in
the pixel memory unchanged, exactly as the words arrive, so the line
layout, the row starts and the writer position are those of INT16 rows.

Handshakes and timing
---------------------

* ``in_sel`` is a register: the group being parsed. The read DMA shows the
  head beat of group ``in_sel`` in the same cycle (``in_valid``,
  ``in_data``, ``in_end``); ``in_ready`` pops it. ``in_ready`` depends on
  ``in_valid`` and on the parse of the beat held in stage 1 (it is high in a
  cycle where that beat is used up, or stage 1 is empty). ``in_sel`` changes
  only at a row end; in a cycle where it changes ``in_ready`` is low. It is
  a copy of the parser's group register (``sel_q``, kept apart from
  ``grp_q`` in synthesis, loaded in the same cycles), so that the select of
  the head beat does not wait behind the loads of ``grp_q`` (synthesis
  page, Partitions alone before placement).
* ``in_grp_done[g]``: one-cycle pulse, one cycle after the row end of row
  H-1 of group g was parsed. No beat of g is taken from that cycle on.
* ``pm_wr_req``/``pm_wr_gnt``: the head of the line write queue; the
  request and ``pm_wr_addr``/``pm_wr_data`` stay stable until ``pm_wr_gnt``
  except on ``flush``, a streamed ``pass_start`` or a format or overflow
  error, which empty the queue.
* ``trk_wr_valid``: one cycle per pair, no back-pressure, at the latest in
  the cycle the pair's first line enters the write queue and always before
  that line is granted. ``trk_wr_row`` is row[8:0].
* Writer position (``wr_row``, ``wr_grp``, ``wr_line``): from flops, updated
  at each ``pm_wr_gnt``. Every line of the pairs before (wr_row, wr_grp) in
  pair order, and the lines of (wr_row, wr_grp) before ``wr_line``, have been
  granted (a line granted in cycle n may be read from a grant in cycle
  n+1 on). The position moves on to a pair only once that pair's tracker
  entry has been written (a count of entries written ahead of the position
  holds it back otherwise, with ``wr_line`` at the end of the previous pair,
  which is the next pair's start line). After the last line of the map:
  ``wr_row = H``, ``wr_grp = 0``.
  Reset and streamed ``pass_start``: 0, 0, 0. ``PC_RESID`` passes leave it.
* ``wr_wrap_ev``: pulse, one cycle after the line ``PM_LINES-1`` entered the
  queue (the write pointer wrapped to 0).
* ``unp_pass_done``: level, set when the last line of the map is granted,
  cleared by a streamed ``pass_start`` and by ``flush``; a ``PC_RESID``
  ``pass_start`` is ignored and leaves it set.
* ``unp_idle``: no pass running, pipeline and write queue empty.
* ``stall_space``: a cycle in which a line is ready but the ring is full.
* Latency: a beat taken in cycle n can produce its first line in the queue
  at edge n+3 and ``pm_wr_req`` from cycle n+4.

Pipeline (2.0 ns per stage)
---------------------------

S1 (beat register ``_s1``), loaded from ``in_data`` or from the holding
register of the group being switched to. In front of it: 16-bit popcount of
every word ``pc[j]``, the list length ``v[j] = pc[j]`` (INT16) or
``(pc[j] + 1) >> 1`` (INT8), the next-segment position
``nx[j] = j + 1 + v[j]`` (5 bits), decoded one-hot over the positions of
the beat (``nxoh[j][t]``: ``nx[j] == t``), and two INT8 flags per word:
``odd[j]`` (INT8 and ``pc[j]`` odd: the list of a segment at j ends in a
pad byte) and ``pbad[j]`` (``odd[j]``, the pad word ``nx[j] - 1`` lies in
the beat and its high byte is not zero). Both flags are zero in INT16
layers. Both candidate beats (read DMA and holding register) are
computed in parallel; the parse result only picks one.

S2 (segment parse, combinational on S1 and the loop state): for every start
offset s of the beat in parallel, the chain of segment positions:
``oh[s][1] = onehot(s)``, ``oh[s][k+1][t] = OR_j oh[s][k][j] & nxoh[j][t]``
(k = 1..BW; a k-th segment that would start past the beat is absent). From
it, for each (s, k): present, position, end ``E = nx`` of that segment, and
a padding flag (the word ANDed with the padding mask of the group), the
pad-byte flag ``pbad`` of that segment and its ``odd`` flag; per s: the
segment count, the values still owed after the beat (in words) and the
``odd`` flag of the last segment of the beat. The chain is a
ripple of BW AND-OR levels on registered inputs. The loop-carried state is
``o`` (start offset in the beat), ``owed`` (value words still owed by the
last segment, 0..16), ``owed_odd`` (that segment's list ends in a pad byte:
INT8 only) and ``segs_left`` (segments not yet seen in the row); after
a row end ``owed = 0``, so the start is ``s = o | owed``, one one-hot mux on
registered values. The parse then takes one of:

=====================================  ===================================
condition                              result this cycle
=====================================  ===================================
segs_left = 0 (values owed only)       owed <= BW: row ends at word owed;
                                       else the beat is used, owed -= BW
owed >= BW                             beat used, owed -= BW
segs_left segment present from s       row ends at E (E <= BW); E > BW:
                                       beat used, segs_left = 0, owed = E-BW
otherwise                              beat used, segs_left -= count,
                                       owed = values owed after the beat
=====================================  ===================================

Each cycle S2 emits one chunk (S1 words ``o..e-1``) with its row, group,
"first chunk of the pair" and "row ends" flags into the ``_s2`` register.
``segs_left - k`` for k = 1..BW is computed from the register in parallel.

S3 (``_s3``): the chunk is shifted down by ``o`` (log shifter) and the words
past its length are zeroed.

S4 (line assembly, ``acc`` of 8 words and ``fill`` 0..7): the chunk,
zero-extended to 8 words, is rotated up by ``fill``. If ``fill + len >= 8``
a complete line (``acc`` below ``fill``, rotated words above) enters the
write queue and the wrapped words become the new ``acc``; at a row end the
partial line is completed with zeros and queued. A row end that leaves
wrapped words queues a second line in the next cycle, in which S2..S4 hold
(one extra cycle). Each queued line takes the write pointer ``wp`` and
advances it (modulo ``PM_LINES``). The first chunk of a pair writes the
tracker entry (row, group, ``wp``).

All of S1..S4 advance together on one enable (``adv``) computed from flops:
write-queue not full, ring not full for a line to be queued now, no second
line pending.

Groups, holding registers, throughput
-------------------------------------

Pairs are parsed in the order of the stream-format page. At a row end with
NGRP > 1 the unused rest of the S1 beat (offset, words, ``in_end`` flag,
address) goes to the holding register of the current group, and S1 loads the
holding register of the next group in the same cycle, or, if it is empty, the
next group's head beat one cycle later (``in_sel`` changes at the row end).
With NGRP = 1 the rest stays in S1 and the next cycle parses it. After row
H-1 of a group its rest is dropped and ``in_grp_done`` pulses.

Throughput: one beat per cycle while no row ends; each row end inside a beat
takes the cycle it ends in (the rest of the beat is parsed in the next
cycle); a switch to a group with an empty holding register costs one bubble;
a row end that leaves a second line costs one cycle in S4.

Free space and overflow
-----------------------

A line is queued only when ``wp + 1 != tail_line`` (modulo ``PM_LINES``):
line ``tail_line - 1`` is never written. A stale ``tail_line`` is always
behind the true tail (``keep_row`` only grows), so writing against it is
safe. Overflow (``ovf_ev``, ``ovf_addr`` = byte address of the first word of
the blocked chunk): a line waits for space, ``tail_stable`` is high and the
blocked row is at most ``stripe_bot_row``, in ``OVF_FILT`` consecutive
cycles. The tracker drops ``tail_stable`` from the cycle after a
``keep_row`` change until the new tail is in ``tail_line``, so the few
cycles between idp moving ``keep_row`` and the tracker updating the tail
never count; idp must move ``keep_row`` no later than ``stripe_bot_row``.

Errors, flush, pass start
-------------------------

``fmt_ev`` (source ``LSN_ES_FORMAT``), two cycles after the cycle that
finds it (for the errors of a beat, its S2 cycle), with ``fmt_addr``:

* set padding bit in the last segment of a row: the segment's byte address;
* INT8: a non-zero pad byte (the high byte of the last list word of a
  segment with an odd count, any segment of the row): the pad byte's byte
  address, that is the list word's byte address plus one;
* the S1 beat carrying ``in_end`` is used up while its group still has rows
  to parse (inside a row: read past stride; at a row end: map ends early):
  the byte after that beat;
* ``IN_STR`` zero: every group region is empty and the read DMA sends no
  beat, so the first beat needed (row 0, group 0: S1 empty in the first
  running cycle of a streamed pass) is a read past stride: ``IN_BASE``,
  the first byte after the empty region. The condition (``zstr_q``, loaded
  at the streamed ``pass_start``) is formed from flops only, beside the
  overflow stop, and does not lengthen the S2 error path; with a non-zero
  stride it is never set.

The pad byte of a segment is checked in the S2 cycle of the beat that
holds it: for a segment whose list ends in the same beat through its
``pbad`` flag (every segment of the chunk that S2 takes, up to and
including the row's last segment), for a list that runs into a later beat
through ``owed_odd`` and the high byte of word ``owed - 1`` of the beat in
which the owed words end (``owed`` from 1 to BW). When one S2 cycle finds
several errors, the one with the lowest byte address is reported: the pad
byte of an owed list, then the pad bytes of the chunk's segments in stream
order, where the row's last segment's padding bits (at its segment word)
come before its own pad byte; a read past the stride comes last. The
address is formed in the cycle after the S2 cycle from registered copies
of the beat's flags (a priority pick of BW words, then the byte offset OR-ed
into the beat address, which is a multiple of the beat size).

On a format error or an overflow the unpacker stops: it takes no more beats,
clears S1..S4 and the write queue, writes nothing more and reports
``unp_idle`` (the sequencer then flushes). ``flush`` clears everything in
the same way and returns to idle. A streamed ``pass_start`` clears and
starts parsing group 0 at ``IN_BASE``; group g's byte address is
accumulated (``IN_BASE + g*IN_STR``, one addition when the group is first
entered), so no multiplier is used.

Hazards
-------

* A line is granted before any reader can see it as written: the position
  moves at the grant; pixmem orders a write before any later read of the
  same bank.
* The tracker entry of a pair is written before the writer position reaches
  that pair.
* The holding register of group g is written only when leaving g and read
  only when entering g; it never holds more than one beat.

How it is tested
----------------

Unit tests (``dv/unit/unpack``) drive random maps from
``dv/model/stream_ref.py`` (densities 0 to 1, all-zero rows and maps, one
to eight groups, W*N not a multiple of 16, rows shorter than a beat) through
a read-DMA model with random ``in_valid`` gaps and ``in_end`` at the stride,
a pixel-memory model with random grants and a tracker/idp model moving
``tail_line``/``stripe_bot_row``; they compare the line writes, row starts,
``wr_*`` and ``in_grp_done`` with ``pm_image``, inject padding bits and short
strides, force overflow, and flush and restart under traffic.

INT8 parse (this tree): the unit tests of the list passed in both
configurations (``python3 dv/run_tests.py -k '^unpack_'``, 34 of 34). The
INT8 cases that the test writers wrote from this page and the stream format
page (``unpack_i8_*``: random maps, small and wide rows, groups, all odd and
even counts, zero data, padding bits, non-zero pad bytes in the same and in a
later beat with their addresses, a short stride, flush, INT16 and INT8 layers
in turn, the beat rate) were run from a scratch copy of their branch's
benches on this RTL, in the build folder: 24 of 24 passed, and the 34 INT16
cases passed with their changed generator. No synthesis of the unpacker was
run on this tree: the added S2 logic (the pad-byte flags of the chain, one
more AND-OR select per flag, the owed-list check) is parallel to the padding
check of the same stage, and the error address is formed one cycle later.

Zero-stride stop (this tree): the unit tests of the read DMA and the
unpacker passed in both configurations (``python3 dv/run_tests.py -k
'^(tb_)?(rdma|unpack)'``, 104 of 104), as did top_3x3_directed,
top_err_fmt_pad, top_err_fmt_stride, top_err_fmt_early and top_resident
(10 of 10), whose logs, cycle counts included (top_3x3_directed: 17,912
busy cycles on front-camera, 18,845 on driver-monitor), equal those of
commit ea6b207, which has no zero-stride stop. The zero stride itself was run only in scratch
copies of the benches (build folder, not tests of the lists): the unit
bench with zero-stride INT16 and INT8 passes of one to four groups between
good ones (one ``fmt_ev`` at ``IN_BASE``, no line written, the good passes
exact), and top_err_fmt_stride with IN_GROUP_STRIDE set to 0
(LSN_ST_FORMAT_ERR written back, ERR_FIRST source FORMAT at ``IN_BASE``, no
fault, the next layer correct), both configurations. The elaboration
checks of ``make elab`` (``syn/elab.tcl``) for lsn_part_unpack,
lsn_part_input and lsn_npu passed in both configurations (the registered
boundaries of both partitions included); Verilator -Wall on lsn_unpack,
lsn_part_unpack and lsn_part_input and slang on lsn_npu found nothing.
No synthesis was run for it: the stop adds two flops (``zstr_q``,
``err_zs_q``), an AND of flops beside ``ovf_stop`` and a 2:1 select before
each of the error base and error address registers.

The bound checker ``dv/sva/lsn_unpack_chk.sv`` asserts request hold, never
writing ``tail_line - 1``, consecutive line addresses, pulse widths and
one-hot ``in_grp_done``; and that the owed pad-byte flag is set only with
owed words in an INT8 layer, that the layer mode does not change during a
pass, and that an odd error address (only a pad byte has one) comes only
in an INT8 layer.
