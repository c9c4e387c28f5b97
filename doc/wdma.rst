Write DMA (lsn_wdma)
====================

lsn_wdma is the AXI4 write manager of Lesath-NPU. It packs the word bundles of
PRE into bus beats, buffers them in a SEC-DED write buffer, issues a burst
only once all its beats are buffered, tracks up to 16 bursts by ID until
their B response, and keeps the per-layer byte count and CRC-32 of the output
stream. It also performs the 16-byte status write-back of seq. Ports are those
of the ``lsn_wdma`` section of the unit-interfaces page; the core-side AXI
channels go to lsn_axi_cdc. ``BB`` is the beat size in bytes and ``BW`` the
words per beat (16 and 8 on front-camera, 8 and 4 on driver-monitor).

Files: ``lsn_wdma.v`` (top, write buffer RAM, write-back), ``lsn_wdma_pack.v``
(word-to-beat packer), ``lsn_wdma_burst.v`` (address, bound check, burst
formation, byte count and CRC), ``lsn_wdma_wr.v`` (W reader),
``lsn_wdma_ids.v`` (AW issue, ID table, B, timeout scan).

Interfaces
----------

* ``wd_*`` (valid/ready, from PRE): ``wd_count`` words (1..8) of
  ``wd_words``, word 0 in bits [15:0] first; ``wd_last`` marks the last
  bundle of the pass. Word i of a pass is stored at byte
  ``PC_OUT_BASE + 2*i`` (little-endian, word k of a beat in bits
  [16k+15:16k]). ``wd_ready`` depends on registers only. After ``wd_last``,
  ``wd_ready`` stays low until the next ``pass_start``.
* ``wb_*`` (valid/ready, from seq): 16 bytes ``wb_data`` at ``wb_addr``
  (16-byte aligned): one beat on 128-bit AXI, two on 64-bit (bits [63:0]
  first). ``wb_ready`` is high when no write-back is in progress. ``wb_done``
  pulses two cycles after the B handshake of the write-back (any response;
  an error also raises ``berr_ev``).
* ``aw_*``/``w_*``/``b_*``: ``aw_len`` <= 15, ``aw_len`` [7:4] zero, IDs
  distinct among outstanding bursts (lowest free ID), ``b_ready`` always
  high. W beats follow AW order, no interleaving; ``w_last`` on beat
  ``aw_len``. ``w_strb`` is all ones except on the last beat of a pass (only
  the bytes of valid words) and after ``flush`` (zero). W beats may reach the
  core-side W channel before their AW handshake when AW is back-pressured
  (AXI4 allows it); AW is never issued before its data are buffered.
* ``wd_out_bytes``: bytes written since ``layer_start`` (all passes),
  updated in the cycle after the beat stage (P2) takes a beat.
  ``wd_out_crc``: zlib CRC-32 of the same bytes in stream order (lsn_crc32,
  ``init`` at ``layer_start``), same timing. Both exclude bytes dropped by
  the bound check.
* ``wd_pass_done`` (level, cleared by ``pass_start`` and ``flush``): the
  ``wd_last`` beat has passed the buffer stage and every data burst of the
  pass has its B response. ``wd_idle``: nothing packed or buffered, no burst
  waiting, no W beat pending and no ID outstanding, no write-back in
  progress. seq uses ``wd_idle`` as the layer fence.

Burst rule (exact)
------------------

The pass stream is cut into windows of 16 beats as in the read DMA: a burst
holds the beats of one window, the first starting at ``PC_OUT_BASE``
(rounded down to a beat), later ones at window starts, a burst ending at the
window end, at the pass's last beat, or before the first beat dropped by the
bound check. No burst crosses 4 KB. The write-back is one burst of 1 or 2
beats (a 16-byte-aligned block never crosses a window).

Bound check: ``rem`` starts at ``LC_OUT_STR`` at ``pass_start``; a beat with
``nb`` valid bytes is kept when ``rem >= nb`` and then ``rem -= nb``. The
first beat that does not fit raises ``bound_ev`` with ``bound_addr`` = that
beat's bus address; it and every later beat of the pass are dropped (not
written, counted or included in the CRC); the burst open at that point is
closed and written. The pass still ends normally at ``wd_last``.

Pipeline (2.0 ns per stage)
---------------------------

=====  ===================================================================
stage  work
=====  ===================================================================
P1     packer: an accumulator of ``BW + 8`` words and its fill count;
       merge the accepted bundle at the fill position (word shifter), emit
       one beat when ``BW`` words are held, or the rest after ``wd_last``
P2     beat stage: bound compare on ``rem`` (32-bit subtract), beat
       address (window counter, 40-bit increment once per window), write
       buffer write, CRC and byte-count update, burst close into the burst
       queue (lsn_sync_fifo, 8 entries)
A1     AW issue: burst queue head, lowest free ID (priority encoder), ID
       table write, AW skid buffer (lsn_skid_buf), W order FIFO push
W1     W reader: one beat per cycle from the write buffer (or the
       write-back register) while the W output FIFO has credit
W2     write buffer RAM read
W3     registered SEC-DED decode; W output FIFO (4 beats) push; ``w_*``
B1     B register: free the ID, error event, pass and write-back accounting
=====  ===================================================================

The packer emits a beat only when the buffer has a free entry for it beyond
the beat already in P2, and the burst queue has room for three more entries,
so P2 never stalls. On front-camera a bundle never gives more than one beat,
so ``wd_ready`` is high whenever the buffer has room; on driver-monitor a
full bundle of 8 words gives two beats and the packer takes a bundle when it
holds at most 4 words after the beat it emits.

Write buffer: lsn_ram_1r1w_ecc of 64 beats (4 bursts) used as a ring with
write pointer ``wptr`` (P2), read pointer ``rptr`` (W reader) and issue
pointer ``iptr`` (end of the last burst sent to AW). A beat leaves the buffer
when the W reader reads it; the B response does not hold buffer space.
Hazard: a burst enters the burst queue in the cycle its last beat is written,
and the W reader reads it at the earliest two cycles later, so the RAM never
sees a read and a write of one row in one cycle.

ID table
--------

Per ID: ``busy``, ``addr``, ``is_wb``, ``ts``, ``tmo_fired``, ``aw_done``,
``w_done``. ``FREE --AW into the skid buffer--> BUSY --B--> FREE``.
``aw_done`` is set by the AW handshake of the ID on the core-side AW channel
(``aw_valid`` and ``aw_ready``), ``w_done`` by the handshake of the burst's
last W beat (``w_valid``, ``w_ready`` and ``w_last``) on the core-side W
channel; both are cleared when the ID is allocated. W bursts leave in AW
issue order, so an ID order FIFO (16 entries of 4 bits, pushed at issue,
popped at each last-W handshake) names the ID of each last W beat.

A B handshake in cycle n is checked in the B1 stage (cycle n+1) against the
ID table as it stands after cycle n: a handshake of cycle n counts as before
the B. Three outcomes:

* regular: the ID is busy with ``aw_done`` and ``w_done`` set. The ID is
  freed; SLVERR/DECERR (``b_resp[1]`` set) raise ``berr_ev`` with the burst
  address; pass and write-back accounting as below.
* stray: the ID is not busy. Outside the AXI protocol: ``berr_ev`` (AXI
  write-error source) with ``berr_addr`` = 0 (no burst exists for the ID).
* early: the ID is busy but its AW handshake or its last W handshake has not
  happened yet. Outside the AXI protocol (a B follows the AW handshake and
  the last W handshake of its burst, and the core-side handshakes precede
  the bus-side ones through the crossing FIFOs): ``berr_ev`` with
  ``berr_addr`` = the burst address of the ID.

A stray or early B raises ``berr_ev`` two cycles after the B handshake as
for SLVERR/DECERR, once per such B, whatever its ``b_resp``, and is
otherwise dropped: no ID freed, no change to the ID's entry (it stays busy,
its flags and its timeout run on), no pass or write-back accounting (no
``wb_done``, no effect on ``wd_pass_done`` or ``wd_idle``). The burst's own
B, when it comes after its last W handshake, is then a regular B. If it
never comes, the response timeout of the ID fires as for any missing B. The
bound checker checks that stray and early B responses are reported.

What stays undetectable: the write DMA sees only the handshakes on its own
ports. In the block an AW and a W beat that leave them pass the partition
skid buffers (write DMA partition on W, bus partition on AW and W) before
the crossing FIFOs, so a B that the subordinate sends after the burst's AW
and last W beat have left the write DMA but before their handshakes on the
bus is outside the protocol and is taken as a regular B: it frees the ID
while the AW may still be on its way to the bus. So is a B carrying the ID
of another outstanding burst, which cannot be told apart from that burst's
own response once its handshakes are done.
Timeout: a 32-bit cycle counter is stored at
allocation; a scan visits one ID per cycle in three stages (read, subtract,
compare with re-check); ``tmo_ev`` with ``tmo_addr`` = burst address fires
once per ID when the B is still missing ``axi_timeout`` cycles after
allocation, between ``axi_timeout`` and ``axi_timeout + 19`` cycles after it;
0 disables. SLVERR/DECERR: ``berr_ev`` with ``berr_addr`` = burst address,
two cycles after the B handshake (B1 register, then the event flop). ECC: ``wbuf_ce_ev``/``wbuf_ue_ev`` with
``wbuf_err_addr`` = buffer row, one cycle after the decode.

Flush
-----

In the ``flush`` cycle nothing is packed, written or issued. Then: the packer
and P2 are cleared, the burst queue is cleared (unissued bursts dropped),
``wptr`` returns to ``iptr`` (unissued data dropped), a write-back not yet
issued is dropped (no ``wb_done``). Bursts already issued (AW in the skid
buffer or sent) complete their W beats with ``w_strb`` zero; beats read from the
buffer before the flush (at most 6: the W output FIFO and the two-stage read
pipeline) keep their strobes, as AXI payload stability requires. Their B responses are collected; ``wd_idle``
rises when all are back. The zero-strobe mode ends at ``wd_idle``.

Throughput
----------

W is sent from the buffer at one beat per core cycle (1.25 beats per bus
cycle), above the bus rate, so W is limited by the bus and by PRE. AW runs
ahead of W through the AW and W-order queues; 16 IDs of 16 beats cover
256 beats, more than the B round trip of about 162 bus cycles at 150-cycle
latency (in the block the host-side partition boundary adds one core cycle
on AW and two each on W and B, partitions page, Host side), so IDs do not
limit W. On the write target (1x1, 3 in, 16 out, K=8)
PRE delivers full bundles; the 64-beat buffer absorbs the bursty PRE output
and W reaches the bus rate between the first and the last W (>= 90%).

Verification
------------

Run so far: Verilator ``--lint-only -Wall`` and slang on
both configurations, and a smoke simulation (not a unit test, run in the
build folder) with the bound checker: two passes across a 4 KB boundary with
random bundle sizes and AW/W/B back-pressure compared byte for byte with the
expected image, byte count and CRC against a bitwise CRC-32, the bound check,
the write-back, a flush with bursts outstanding, and full 8-word bundles
with W ready four cycles in five (the bus rate seen from the core): W busy
in every ready cycle on both configurations.

* Unit test (dv/unit/wdma, from this page, independently of the RTL): random word
  streams with random counts and ``wd_valid`` gaps, several passes and
  layers, AXI slave model with latency, random AW/W back-pressure,
  out-of-order B, SLVERR/DECERR and withheld B; checks the memory image and
  strobes against a model of the packing and burst rules, byte count and CRC
  against zlib, bound check, timeout window, write-back, flush with bursts
  outstanding, ECC injection, W utilization.
* Bound checker dv/sva/lsn_wdma_chk.sv: AW/W valid and payload stability, no
  4 KB crossing, ``aw_len`` <= 15, IDs unique among outstanding, W beats per
  burst equal ``aw_len + 1`` with ``w_last`` on the last, a B for an ID not
  outstanding reported (``berr_ev`` with address 0 two cycles later), a B
  before the AW or the last W handshake of its burst reported (``berr_ev``
  with the burst address two cycles later), no AW
  without its beats buffered, ``wd``/``wb`` handshake stability.
* A B for an ID not busy was run in a directed smoke simulation of the ID
  table alone (build folder, not a unit test): before the ID was issued and
  after its B freed it (``berr_ev``, address 0, ID table unchanged), and a
  regular B (no event). The earlier unit tests, which send no such B, and
  tb_wdma_protocol, added for this case, passed on both configurations with
  the change.
* A B before the AW or the last W handshake of its burst was run in a
  directed smoke simulation of the ID table alone (build folder, not a unit
  test): a B before the AW handshake and one after the AW but before the last
  W (``berr_ev`` with the burst address, the ID stays busy), a stray B
  (address 0), then the burst's regular B (ID freed, no event), and a burst
  whose last W ran ahead of its AW (early B reported until the AW handshake,
  then its SLVERR reported with the burst address and the ID freed). The
  unit tests of dv/unit/wdma, which send no early B, passed on both
  configurations with the change and the checker's early-B assertion.
