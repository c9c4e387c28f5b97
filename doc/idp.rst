IDP manager
===========

Unit 6 (``rtl/idp``): ``lsn_idp`` decodes the compressed rows that the stream
unpacker wrote into the pixel memory and sends the non-zero pixels of one
stripe column by column on the pixel bus. Reference: NullHop paper, section
III-B (row FSMs per vertical stripe, row-start pointers, find of the next
non-zero position, zero padding at the borders). Files: ``lsn_idp.v`` (the
unit: the control, the eight row FSMs, their pixel FIFOs and the merge,
connected directly), ``lsn_idp_ctl.v`` (control: setup, stripes, row-start
lookups, writer position, pass done), ``lsn_idp_rowfsm.v``
(one row FSM: state, row starts, lane roles, writer relations, credits),
``lsn_idp_lahead.v`` (the look-ahead of a fetch lane),
``lsn_idp_fetch.v`` (one fetch lane of a row FSM: request rules, look-ahead,
line FIFO; two per row FSM), ``lsn_idp_rdport.v`` (the pixel-memory read
port of a row FSM, shared by its two lanes), ``lsn_idp_fstage.v`` (stage F
of a row FSM: cursors, find state, one action per cycle),
``lsn_idp_grpnx.v`` (stage F's group order as registers: the last-group
flag and the group after the active one),
``lsn_idp_window.v`` (the two-line window of stage F and the value pick),
``lsn_idp_nxwin.v`` (the next window: the first two lines of the next
group's cursor), ``lsn_idp_find2.v`` (the two lowest set bits of an eligible
mask), ``lsn_idp_coord.v`` (channel pipeline), ``lsn_idp_merge.v`` (column
merge).

The input-side partitions (partitions page, Input side) compose the same
modules across partition boundaries: ``lsn_idp_ctl`` with ``FSM_LAT`` = 1
and the pixel FIFOs and merge in one partition, each row FSM in a partition
of its own. ``lsn_idp`` is the unit as this page describes it
(``FSM_LAT`` = 0); the partitions page gives the latencies the boundary adds.

Control and row FSMs (``lsn_idp_ctl``). The control drives every row FSM
input: per FSM ``clr`` (flush or pass start), ``launch`` (the used FSMs
only), ``s_we`` (its row start), ``pad`` and ``row_y``; shared ``s_grp``,
``s_line``, the registered writer position, ``cur_started``, ``wr_line``,
``resident``, the layer constants and the channel bases. It takes each
FSM's ``done``, ``idle``, ``zero_skip`` and ``stall_input``. With
``FSM_LAT`` = 0 these are the control's own wires and flops, as in the
description below; with ``FSM_LAT`` = 1 every output to the FSMs is a flop
(clr, launch and s_we one copy per FSM), the control ignores the FSMs'
``done`` in the first two cycles of a stripe's run state (until the launch
has reached the FSMs and their state has come back), and it clears the
pixel FIFOs (``fifo_clr``) in the cycle of ``clr`` and the next one.

Pixel FIFO credits. The pixel FIFO of a row FSM (``PXD`` entries) is outside
``lsn_idp_rowfsm``: the FSM writes it from its stage S3 register
(``ent_valid``, ``ent_data``, a flop) and receives one ``ent_pop`` pulse
per entry taken. Its occupancy counter (entries sent and not returned) is
the ``ent_count`` of the credit rule below; a pop seen later than it
happened only makes the count err on the full side.

Interfaces
----------

Ports as on the interfaces page (section lsn_idp), with the prefixes
``trk_`` and ``pm_`` on the two read ports (both ends call them ``rd_*``)::

  input  flush, pass_start, layer_cfg[LC_W], pass_cfg[PC_W]
  input  wr_row[10], wr_grp[3], wr_line[PM_LA_W], resident
  output keep_row[10], stripe_bot_row[10]                     // from flops
  output trk_rd_valid, trk_rd_row[9], trk_rd_grp[3]           // held until ready
  input  trk_rd_ready, trk_rd_resp_valid, trk_rd_resp_line[PM_LA_W]
  output pm_rd_req[8], pm_rd_addr[8*PM_LA_W]                  // held until gnt
  input  pm_rd_gnt[8], pm_rd_valid[8], pm_rd_data[8*128], pm_rd_ue[8]
  output px_valid, px_pix[4], px_value[64], px_chan[40], px_row[12], px_col[10],
         px_eoc, px_eos                                       // from flops
  input  px_ready
  output idp_pass_done, idp_idle, zero_skip, stall_input

``pm_rd_ue[i]`` (an addition to the pixel-memory port list) flags an uncorrectable line
in the cycle of ``pm_rd_valid[i]``. Layer fields used: ``H_M1, W_M1, CPG_M1,
NGRP_M1, CPGL_M1, KH_M1, PADT, PADR, POOL, NSTR_M1, SEGF, SEGL, INT8``.

* Pixel bus: valid/ready, payload stable until taken (``lsn_skid_buf``).
  ``px_pix[k]`` marks slot k (slots need not be contiguous); all pixels of a
  bundle belong to column ``px_col``. Every column 0..W-1+PAD_RIGHT of every
  stripe gets exactly one bundle with ``px_eoc``; the one of the last column
  has ``px_eos``. A bundle carries pixels, ``px_eoc``, or both.
* ``idp_pass_done``: level, set when the ``px_eos`` bundle of stripe NSTR-1
  is taken, cleared by ``pass_start`` and ``flush``.
* ``keep_row`` / ``stripe_bot_row``: first input row of the *decode stripe*
  (the stripe the row FSMs work on, at most one ahead of the pixel bus)
  clamped to >= 0, and its last row clamped to H-1. Both change together,
  in the cycle after every row FSM has finished the stripe.
* Contract assumed of the neighbours: the unpacker shows the writer position
  of the new pass within 14 cycles of ``pass_start``, and moves
  ``(wr_row, wr_grp)`` to (y, g) no earlier than its trk write of (y, g);
  trk answers a lookup accepted before ``flush`` within 16 cycles or not at
  all.

Pass setup and stripes
----------------------

``pass_start`` (or ``flush``) clears all state. Setup takes 16 cycles: the
channel base of group g, ``g*CPG``, is built by one add per cycle (no
multiplier), and the writer position is not used. Stripe s (s = 0..NSTR-1)
has ``nr`` = kh (POOL clear) or kh+1 (POOL set) rows; row FSM r gets input
row y = s - PAD_TOP + r, or 2s - PAD_TOP + r. A row outside 0..H-1 is
padding: its FSM pushes one end-of-row marker and reads nothing. FSMs
r >= nr are unused in the layer. At stripe start a lookup sequencer asks trk
for the start line of every (y, g), row by row, groups inside, one request
per cycle; a tag FIFO (4 entries) routes the in-order answers to FSM r,
cursor g. The next stripe starts when every FSM has pushed its end-of-row
marker.

Writer position (hazard)
------------------------

The idp registers the writer position (one cycle). (y, g) is *before* the
writer when {y, g} < {wr_row, wr_grp}; it is *current* when equal and the
position has changed to it at least 2 cycles ago after setup (so trk holds
its start line; the first row of a pass waits until the writer leaves it).
A lookup of (y, g) is issued only when (y, g) is before, current, or
``resident`` is high. Line i (counted from the row start S) of (y, g) is
fetched only when (y, g) is before, or current and i < (wr_line - S) mod
PM_LINES (a registered difference, one cycle old, which is conservative), or
``resident``. A waiting lookup or fetch raises ``stall_input``. This covers
the decoder catching the unpacker on the last rows of a stripe: the FSM
stops at the writer's line and goes on as lines complete.

Row FSM
-------

States: ``IDLE`` (no stripe), ``RUN`` (decoding), ``DONE`` (end-of-row
pushed), ``POISON`` (a UE line was taken: pushes nothing until flush).
Per group the FSM keeps a cursor: start line S (from trk), line index of the
window ``lw``, word pointer ``p`` (0..7), byte half ``h`` (INT8 only: the
next value is the high byte of word p), segment mask ``mask`` (bits not
yet sent), segments not yet read ``segs``, offset ``E``, a lower bound ``LB``
on the row length in words, and ``done``. The column ``xc`` is shared by the
groups. Initial cursor: lw = p = h = 0, mask = 0, segs = SEGF or SEGL,
E = -16, LB = segs.

Coordinate math (no divider, no table): pixel index i = 16s + b = x*N + c.
While the FSM works on column ``xc``, the cursor keeps E = 16s - xc*N for the
current segment s. Bit b of the segment is in column xc exactly when
b + E < N (bits below the column were sent before), and then c_local =
b + E; the pixel's column is ``xc``. Reading k segments adds 16k to E;
moving to the next column subtracts N. E stays within -16..239 (9 bits
signed), and L = N - E is kept as a second register so the eligible mask is a
thermometer of L. The channel of the layer is g*CPG + c_local.

One action per cycle in stage F (the loop stage):

* EMIT: eligible = mask & (bits b < L) is non-zero: the two lowest set bits
  b0, b1 (from the find state, below) take the value words at p and p+1 of
  the window; 1 or 2 pixels leave, the mask loses them, p advances. If no
  eligible bit is left and the column is over (mask still has bits, or
  L <= 16, or segs = 0), the column ends in the same cycle. INT8 layers:
  see INT8 values below.
* LOAD: mask = 0, L > 16, segs > 0: the word at p is a segment. The zero
  words from p to the end of the window line (at most ``segs``) are zero
  segments and are skipped in the same cycle; the first non-zero word after
  them becomes the mask. E, L, segs and p move by the number of words
  taken; ``zero_skip`` pulses when at least one zero segment was skipped.
* COLUMN END: nothing eligible and the column is over. If every group is
  done the FSM pushes an end-of-row marker (it stands for the end of this
  and every later column) and goes to DONE; else after the last group it
  pushes an end-of-column marker and increments ``xc``; else it switches to
  the next group. E -= N, L += N for the group that ended the column.

INT8 values. In an INT8 layer (``LC_INT8``) value j of a segment is byte
j mod 2 of list word j >> 1 (stream format page, section INT8 streams); the
cursor's value pointer is the byte 2p + h. An EMIT takes the bytes 2p + h
and 2p + h + 1 of the window (two pixels) or the first of them (one pixel),
sign-extends each to 16 bits and puts it on the value field of the pixel
(interfaces page: ``px_value`` slot k, the lane FIFO's ``value``), and
advances the pointer by the pixels sent. An EMIT that sends the segment's
last bit (nothing eligible is left and ``mask_hi`` is zero, both from
flops) rounds the pointer up to the next word, which skips the pad byte of
an odd count: a LOAD therefore always finds h = 0 and reads its segment at
word p, as in INT16 layers. Two pixels need word p + 1 only with h = 1, so
a two-pixel EMIT waits for W1 only when h = 1 and p = 7. The pointer moves
by 0, 1 or 2 words per EMIT (2 only with h = 1, two pixels and the pad
skip), within the window's shift by one line as in INT16. LB and the fetch
look-ahead's LA grow by the list length ceil(k/2) of a segment with k set
bits instead of k (in LB one more carry on the popcount register in the
cycle after the popcount; in the look-ahead ``nx`` holds the list length). The bit classification, E, L,
the column ends, the group switches and the markers do not depend on the
mode. The row FSMs read no pad byte: the unpacker has checked that it is
zero.

Find state. The FSM does not search the mask in the cycle that uses it:
the active cursor's find state (``lsn_idp_fstage``) is a register holding,
for eligible = mask & (bits b < L), the lowest set bit b0, the second b1
(one-hot), the bits above them, and whether at least one, two or three bits
are set. The action of a cycle, the mask update (mask & ~b0 & ~b1) and the
column-end decision are taken from these flops and the cursor registers
alone: when nothing is eligible after an EMIT, the mask left is
mask_hi = mask & ~(bits b < L), so "the column is over" is
mask_hi != 0, L <= 16 or segs = 0, all from flops. In the same cycle the find
state of every possible next cursor is computed from flops (one
``lsn_idp_find2`` each, bits classified by a prefix count of the set bits
below them) and the action selects one:

* after an EMIT: the bits above b1 (two pixels) or b1 and the bits above it
  (one pixel);
* after a LOAD: the selected word & (bits b < L - 16k), for k = words taken;
  the bound is formed per word of W0 from flops and selected with the word;
* after a column end: mask_hi & (bits b < L + N);
* after a group switch: the saved mask of the next group & (bits b < its L);
* at launch: none.

So the loop does not gain a cycle: a segment loaded in cycle n emits in
cycle n+1, as when the search ran at the start of the cycle.

Fetch lanes and group switches. A row FSM has two fetch lanes (A and B,
``lsn_idp_fetch``), each with its own line FIFO, look-ahead, credits and
writer relation, sharing the FSM's pixel-memory read port. One lane is
*active*: it fetches for the active group g and fills the window. The other
is the *next* lane: with more than one group it fetches, at the same time,
the lines of the group that follows g in the column (g+1, or 0 after the
last group) from that group's saved cursor (line ``lw`` of the cursor, its
bound LB), under the same rules as the active lane: credits of its own
FIFO, never past the row (its saved LB or its own look-ahead LA), never a
line the writer has not completed. The *next window* (``lsn_idp_nxwin``,
two lines WN0 and WN1) takes the next lane's FIFO head whenever one of its
slots is free at the start of the cycle, as the window does from the active
lane, so it holds the lines ``lw`` and ``lw + 1`` of the next group. So when
the active group ends its column, the lines the next group resumes on are
already there.

A group switch (in its cycle, from the decision of stage F):

* saves the cursor of g and loads the cursor of the next group, as before;
* copies the next window into the window (W0, W1, with what the next
  window takes in that cycle) and empties the next window. The switch only
  selects register inputs: no FIFO is popped by it, the pops of both
  heads are decided from flops. Lines the next window did not hold yet
  fill the window from the lane's FIFO when they arrive, as usual;
* swaps the roles: the next lane becomes active;
* the lane that was active takes the group after the new active one and
  restarts in the next cycle (``restart``, from flops): its FIFO is
  emptied, its answers in flight are dropped (a request not yet granted
  stays until its grant, its answer dropped) and it fetches from the saved
  cursor of its new group (line ``lw`` of that cursor). With two groups
  this is the group just left, whose cursor was saved by the switch.

In that restart cycle the lane's first line may already be requested when
the writer allows it without a compare (resident input); otherwise the
writer relation of the lane's new (row, group) is one cycle old then, and
its first request goes out in the cycle after. The lines a switch discards
(the window, and the FIFO of the lane that was active) are fetched again by
that lane while the other groups decode; the refetch is off the decode
path. With one group lane B is never used: nothing is saved and nothing
refetched. At a stripe launch lane A restarts for group 0 and lane B (with
more than one group) for group 1, both from line 0.

Read port (``lsn_idp_rdport``). One request register (``pm_rd_req``,
``pm_rd_addr``, the lane it belongs to and whether its answer is kept) is
held until granted. A lane may issue in a cycle when the register is empty
or granted in that cycle; when both lanes may issue, they alternate (the
lane not served last goes first), so a lane that consumes a line per cycle
cannot keep the other from filling its FIFO. A grant enters a 3-cycle pipe
tagged with the lane; the answer goes to that lane's FIFO, or is dropped
when the lane restarted or a flush came after the grant. A kept answer of
either lane with ``pm_rd_ue`` puts the FSM in ``POISON``.

Pipeline (one add or compare per stage at 2.0 ns)
-------------------------------------------------

=====  ==================================================================
stage  work
=====  ==================================================================
R      fetch: request register of the read port (``pm_rd_req``, address
       S + i of the lane served, one add in the lane); each lane's fetch
       allowed from registered compares (credits, LB or LA, writer)
M1-M3  pixel memory (fixed 3 cycles); a 3-bit valid pipe per lane marks the
       grants whose answer is kept, so a lane restart or flush drops the
       rest
Q      line FIFO per lane (``lsn_sync_fifo``, ``LBD`` = 3 lines); zero flag
       per word computed at the FIFO head; the window (two lines, W0 and
       W1) takes the active lane's head when one of its slots is free at
       the start of the cycle, the next window (WN0, WN1) the next lane's
       head likewise; a switch copies the next window into the window
F      action from flops (find state, cursor, window valid, credits); value
       mux by p and p+1, then (INT8) the byte pick by h and the sign
       extension; first non-zero segment word of W0; updates of p, h,
       E, L, segs; find state of the next cursor, selected by the action
S2     c_local = b + E (8-bit add) for both pixels
S3     channel = g*CPG + c_local (10-bit add); entry into the FSM's pixel
       FIFO (``lsn_sync_fifo``, 4 entries of {2 pixels, eoc, eor})
MG     merge: heads of all FSM FIFOs, up to two FSMs with pixels (fixed
       priority; order within a column is free), every marker entry of the
       column; column end = every used FSM has ended the column (the last
       column only by its end-of-row marker); a bundle is offered to
       ``lsn_skid_buf`` only while its ``in_ready`` (a flop) is high, so it
       is taken in the cycle it is formed
=====  ==================================================================

Credits make every stage non-stalling: a lane issues a fetch only while its
lines requested plus lines in its FIFO < 3; F makes an entry only while FIFO count
plus entries in S2/S3 < 4. The window keeps two lines so a pixel pair may
straddle lines. The fetch never passes the row: line i is requested only
when 8i < LB or 8i < LA. LB starts at the segment count and grows by the
population count of each segment the FSM reads (a lower bound on the row
length), so no line of another row or an unwritten line is read. LA is the
same bound computed ahead of the FSM by a look-ahead (``lsn_idp_lahead``,
one per fetch lane): it watches the kept answers, which arrive in line
order, at most one per cycle, and reads all the segments of the row that
start in an answer line in one cycle. Stage A, the answer's cycle,
registers for each word j of the line ``nx[j] = j + 1 + v[j]`` (v the
population count, or ceil of half of it in INT8 layers: the list length).
Stage B, the next cycle, walks the line from the word of the next unread
segment ``pos`` (when ``pos`` is in that line) through the chain of
``nx`` (one-hot AND-OR levels, as in the unpacker's segment parse), up to
the line's last segment or the row's last one, and sets ``pos`` to the
word after it and ``left`` (segments not read) accordingly; the row end is
found by comparing ``left`` with 1..8 from flops, and ``left - k`` is
formed for every k in parallel. ``LA = pos + left`` (every unread segment
is at least one word) is registered one cycle later, so it lags the walk
and stays a lower bound. It starts at ``pos = 0``, ``left`` = segment
count, with every lane restart from line 0 (launch, or a restart for a
cursor still on line 0), and stops after the last segment (LA is then the
row length); an answer line past the line of ``pos`` (not possible with
answers in line order) also stops it, LA keeping its last value. As every
answer line is walked in the cycle after it arrives, the look-ahead never
falls behind the answers, in INT16 and INT8 layers alike. It only reads
words below LA, so LA stays a lower bound and keeps every rule above; on a
dense row it lets the fetch run up to the credit limit instead of about two
lines ahead of the FSM. Writer rules and credits are unchanged.

Timing of stage F: the flow synthesizes each module on its own (the
synthesis page keeps the hierarchy), so a signal that enters a module late is
not known there to be late. The signals stage F sends to the fetch lanes are flops
(``nx_restart`` and the copies ``nx_lw``, ``nx_lb`` of the next cursor,
``lb``, the pops of both FIFO heads) or, for the one flop per lane that
records a change of its (row, group), a shallow decode of the switch; the
window, whose shift and switch copy are decided late in the cycle, sits in
``lsn_idp_fstage`` with the decision, and the switch reaches the next
window only as the clear of its two valid flops. The decision logic of
stage F (find state, action, column end, switch) is unchanged by the
lanes; the switch selects one more input of the window registers.

Group order from flops (``lsn_idp_grpnx``). The group after the active one
(``g_next``) selects the saved cursors that a switch loads, the cursor the
switch-target find state is computed from and, as ``grp_nx``, the next
lane's group, its row start and its segment count: about a hundred loads.
As logic (``g_q == ngrp_m1``, then the increment) it reached those loads
late and, through the lanes' request and the read port's choice, set the
row FSM partition's worst path (``make synth-unit UNIT=lsn_part_rowfsm``:
-479.2 ps, synthesis page, Partitions alone before placement). It is a
register now, with the last-group flag: loaded for group 0 at a clear or a
launch, with the group after it at a switch (``g_nn``, the one piece of
logic left, from the register), and from ``g_q`` in every other cycle, so
it equals the former logic in every cycle (``ngrp_m1`` changes only
between layers, while no row FSM runs, and is taken one cycle later). No
cycle of the row FSM changes.

Unit-level synthesis (driver-monitor, ``lsn_idp`` alone in the stock flow
with the settings of syn/config.mk, kept hierarchy, 2.0 ns with 30% of the
period on every input and output; timing as in the synthesis page: WC,
setup, data pins, before placement), once with the structure before this
stage F (the search at the start of the cycle, the window in the fetch, the
restart in the switch cycle) and once with this one. These two runs were
made with a flow set-up outside the repository before ``make synth-unit
UNIT=lsn_idp`` existed; that target has the same settings
(syn/lsn_unit.sdc). The target itself, run on a clean clone of commit
5aade38 (648 s), gives the same worst slack, +384.6 ps (the flush input to
a line FIFO's flags), no failing endpoint, and 128,548 cells. The two
set-up runs gave:

* worst register-to-register path: before +107.9 ps, 38 cells (L of a row
  FSM, the search, the column-end and switch decision, the fetch restart,
  the look-ahead's line counter); now +793.9 ps, 22 cells (a layer
  constant, the column-end candidate of the find state);
* deepest of the 300 worst register-to-register paths: before 38 cells, now
  24 cells;
* worst path overall: before +53.9 ps (flush input to the look-ahead's line
  counter), now +384.6 ps (flush input to the line-FIFO flags, 15 cells);
* size: before 115,101 cells and 17,737 flops, now 128,548 cells and 18,201
  flops.

The flush input carries the SDC's 600 ps input delay here; in the block it
comes straight from a copy flop of the host partition (partitions page).
These figures are of the row FSM with one fetch lane. The two fetch lanes,
the read port and the next window have not been synthesized: ``make
synth-unit UNIT=lsn_idp`` was not run on them, so no timing or size figure
of the present tree exists. By construction the new paths start at flops
(the pops, the lane restarts and the cursor copies) or end one multiplexer
after the switch decision (the window registers); the request path of a
lane gains the lane arbitration of the read port (two gates) and its
bound's multiplexer (next cursor copy or active cursor).

Column order: the FSMs run ahead into their FIFOs; the barrier is in the
merge, which takes entries only of its column X and of FSMs that have not
yet ended X, so no pixel of X+1 leaves before all of X.

Throughput
----------

* Per FSM: 2 pixels per EMIT cycle; one LOAD cycle per non-zero segment. With
  N >= 16 a segment with k set bits costs 1 + ceil(k/2) cycles: 1.52
  pixels/cycle at 50% density, 1.78 at full density. INT8 layers have the
  same cycle counts (two values per EMIT, one byte each); they read fewer
  lines, since a row is 1 + ceil(k/2) words per segment. A column end costs no
  cycle when it falls in the last EMIT of the column, else one cycle.
* Zero data: a whole window line of zero segments per cycle; the fetch
  loop (request, 3 cycles, FIFO, window) gives 3 lines per 5 cycles per FSM
  with the 3-line FIFO of a lane, after the two lines of the window; the
  bus needs one cycle per column.
* Total: up to 4 pixels per cycle on the bus, one column per cycle at most.
  The front-camera 3x3, 128-channel, 50% layer with K = 1 needs 1/3 pixel
  per cycle; 3 FSMs give up to 4 per cycle. At a column change the bus loses
  no cycle when the last FSM's column end rides on its last pixels, else one
  empty bundle with ``px_eoc``.
* Stripe change: lookups (rows x groups cycles) + trk latency + 5 cycles of
  fetch + 1 LOAD, about 12 cycles for 3 rows and 1 group, overlapped with
  the merge draining the previous stripe.
* Groups > 1: a group switch costs no refetch cycle once the next lane has
  the next group's line ``lw`` in its FIFO: the next group acts in the cycle
  after the switch, as after a column end with one group. The next lane has
  the whole decode time of the active group to fetch it (restart, about 5
  cycles to its FIFO); only a group whose column takes fewer cycles than
  that (zero or nearly empty columns, a group that has ended its row)
  leaves the following group waiting on its lines. The lines dropped by a
  switch are read again by the other lane: at most two extra line reads
  per group, column and FSM.

Storage
-------

The storage rule of the architecture (section Timing and layout: an array
of 1,024 bits or more read or written one entry at a time sits behind the
RAM wrappers) is met without a RAM: no array of the IDP reaches 1,024 bits.
Per row FSM the arrays read or written one entry at a time are the two line
FIFOs (one per lane, each ``LBD`` x 128 = 384 bits, 768 bits per row FSM),
the saved cursors (8 x 83 bits), the pixel FIFO (4 x 56 bits) and the row
starts (8 x 15 bits); in the top the trk tag FIFO (4 x 6 bits). The window
(two lines, read at any word pair) and the next window (two lines, copied
whole at a switch) are read in parallel (flops), as is the look-ahead's
stage-A register (8 x 5 bits per lane). The lines
come from the pixel memory already corrected (its SEC-DED); the IDP has no
RAM of its own, and the safety unit has no IDP error source, injection kind
or MBIST ID.

Errors
------

A line with ``pm_rd_ue`` that the FSM keeps puts it in ``POISON``: no data
of that line or after it reaches the bus (its pixel FIFO stops growing), the
pixel memory reports the error to safety and the fault path aborts the
layer with ``flush``. ``flush`` empties every FIFO and the skid buffer,
returns the FSMs to IDLE and drops pixel-memory answers still due (a request
not yet granted stays until its grant, as the handshake requires).
``idp_idle`` = no stripe running, no request or answer outstanding, every
FIFO, pipeline stage and the skid buffer empty. A pixel-memory answer due
for a granted read counts as outstanding also after ``flush`` (the read
port counts it until its cycle and the lane drops it). A tracker lookup
that ``flush`` cancelled does not count (the flush clears the tag FIFO),
although its read is still in the tracker's RAM stages: the tracker's
``rd_busy`` keeps the input side's idle level low until that read's ECC
event is out (tracker page, Errors and injection).

Testing
-------

``dv/model/idp_ref.py`` gives, for a map [H][W][N], groups, kernel height,
pads and mode, the pixels (stripe, column, row r, channel, value) and the
ordered column markers (stripe, column, eos). The unit test models trk and
the pixel memory (random grant delay, fixed 3-cycle data), a writer that
fills the ring while the idp runs, random ``px_ready``; it checks the
multiset of pixels per (stripe, column) and the markers in order, measures
pixels per cycle on the target layer, and runs flush under traffic.
The fetch look-ahead was run in the idp unit tests (both configurations,
including the writer-race and slow-writer cases, whose models flag reads of
unwritten lines and of rows outside the stripe), the top-level directed 3x3
and two-layer chain tests, and the front-camera perf test: on the 1x1,
3-in, 16-out, K=8 layer the write-beat utilization went from 80.98% to
99.68% with the other measured figures unchanged.

The registered find state, the fetch restart after a switch and the window
fill were run in the idp unit tests (both configurations, every case of the
unit's list, with the checkers below), the top-level directed 3x3 and
random seed-1 tests (driver-monitor) and the front-camera perf test. In the
unit tests every layer took the same number of cycles as with the search at
the start of the cycle, except where random ``px_ready`` and grants shifted
against the changed request timing of a group switch (a few runs of
idp_rand1, idp_flush_setup and idp_wrap: from 0.2% more to 3.8% fewer cycles);
idp_rate measured 2.906 and 2.830 pixels per cycle, as before. A set of
extra layers with every port ready (50% and full density, an all-zero map,
zero segments, zero rows, 2, 4 and 8 groups resident or not, 3 channels,
pooling, 7x7 with borders, 70% grants) took the same cycles, layer for
layer, in both structures; that set is not part of the unit's list. The perf
test measured MAC-active 99.97%, 25% against 100% density 31.27%, read
utilization 90.50% and write-beat utilization 99.63%.

The two fetch lanes with the next window were run in the idp unit tests
(``python3 dv/run_tests.py -k '^idp_'``: 70 of 70 passed, both
configurations, with the checkers below). Against the single-lane structure
every one-group layer of the list took the same number of cycles, run for
run (idp_rate included: 11,295 and 11,619 cycles); every multi-group run
took fewer cycles, except one run of idp_rand_abort2 (a flush) with 0.4%
more (idp_g2 20.3% fewer, idp_g3 8.1%, idp_g8 19.0%; over the list
413,649 cycles against 443,410); pixel-memory reads grew by at most 7%
(idp_g2: 545 against 511). Extra layers outside the list, run with the
unit bench, one row FSM (1x1 kernel, 4x32 map, 50% density unless stated),
every port ready, in pixels per cycle (single-lane structure in brackets):
128 channels in one group 1.473 (1.473); 256 in two groups of 128 1.484
(1.305); 512 in four groups 1.489 (1.307); 256 in two groups at 25% 1.197
(0.980) and at full density 1.729 (1.601); 64 in four groups of 16 1.208
(0.669). With line FIFOs of 4 lines per lane the same layers took the same
cycles except the last (1.217); a second set (one and two groups of 128
channels at 50% and 25%, four groups of 16, one and two groups with 60% of
the segments all-zero) also differed by at most 0.7% between 3 and 4
lines. With three row FSMs (3x3, 6x32 map, two groups of 128, resident
input) the merge's bus limit governs: 2.913 pixels per cycle (2.804); the
same with the writer running 2.816 (2.697), at 25% density 2.732 (2.486).

At the top level (front-camera, a scratch copy of the tree whose perf test
takes the map size and channels from plusargs, the RTL unchanged), the
3x3 layer with 256 input maps in two groups (CPG 128), 128 output maps,
K = 1, 16x16 map, measured as the perf test measures: MAC-active 99.95%
after the initial load at 50% density, 25% against 100% density 31.36%
(188,412 against 600,860 core cycles); on a 32x32 map 26.48% (624,894
against 2,360,123). The main tree before the lanes gave the same cycles in
the same scratch run on the 16x16 map (99.95%, 31.36%; its 32x32 run was
not made): at three cycles of MAC work per pixel the MAC array, not the
decoder, sets the pace of this layer. Read utilization of that 50% layer
at 150-cycle latency was 89.44% in both trees (41,538 R beats in 46,442 bus
cycles; the read target names the 128-channel layer). top_perf@fc
(``python3 dv/run_tests.py -k top_perf@fc``) passed with MAC-active
99.97%, 25% against 100% density 31.27%, read utilization 90.50% and
write-beat utilization 99.63%, the figures of the tree before. The top-level directed 3x3, random seed 1 and 2, cover
and resident tests passed on driver-monitor.

INT8 values and the line look-ahead (this tree): the unit tests that the
test writers wrote from this page for INT8 (``idp_i8_*``: byte extraction,
sign extension at the byte extremes, borders, row pairs, groups, zero data,
random layers, aborts, and the cycles of an INT8 layer against the same
layer in INT16 mode) and the INT16 list with their changed generator were
run from a scratch copy of their branch's benches on this RTL, in the build
folder, with the checkers below: 94 of 94 passed (72 INT16 and 22 INT8
runs, both configurations). With the earlier look-ahead (one segment per two
cycles) idp_i8_rate failed: the 1x1, 128-channel full-density layer took
9,399 cycles in INT8 mode against 9,287 in INT16 mode, since an INT8
segment of 9 words lets answer lines pass the look-ahead, which then
stopped; with the line-per-cycle look-ahead both took 9,287 cycles, and
idp_rate measured 2.930 and 2.853 pixels per cycle (2.906 and 2.830 before).
No synthesis of the IDP was run on this tree: the look-ahead's stage B (a
chain of eight one-hot AND-OR levels on registered offsets, a one-hot select
and a 4:1 choice of precomputed line numbers) and stage A (a popcount and a
5-bit add per word of the answer) have no figure yet.

``dv/sva/lsn_idp_chk.sv`` asserts bus stability, one ``px_eoc`` per column
in increasing order, ``px_eos`` only with ``px_eoc`` and only on the last
column, held pixel-memory and trk requests, lookups in (row, group) order
and no answer without a lookup; ``dv/sva/lsn_idp_rowfsm_chk.sv`` asserts the
FIFO credits, in INT8 layers the byte half h = 0 in every LOAD and the
sign extension of every pixel value, the layer mode constant while RUN, one action per cycle, the registered find state against the
two lowest eligible bits recomputed from the cursor (two's-complement
isolation, not ``lsn_idp_find2``) in every cycle of ``RUN``, the restart
of the lane that was active in the cycle after each group switch, no FIFO
head of a lane taken in its restart, at most one answer per cycle, and per
lane the row-length bounds of the fetch (a lane's answers counted for the
group of its last restart).
