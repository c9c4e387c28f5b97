Kernel memory and loader
========================

Unit 7 (``rtl/kmem``): ``lsn_kbank`` is the kernel bank of one MAC block;
``lsn_kmem_loader`` parses the kernel blob of a pass from the read DMA and
writes weights into the banks of the slices and biases into PRE. Reference:
NullHop paper, section III-C (kernel memory of M SRAM banks, one per MAC;
clustering when a kernel does not fit one bank).

lsn_kbank
---------

::

  input         clk, rst_n
  input         rd_en / rd_half / [KB_AW-1:0] rd_addr   // read, data 2 cycles later
  output        rd_valid
  output [15:0] rd_data                                 // corrected word
  output        rd_nz                                   // codeword not all-zero, from a flop
  input         wr_en / wr_half / [KB_AW-1:0] wr_addr / [15:0] wr_data
  output        ce_ev, ue_ev                            // with rd_valid
  output [KB_AW-1:0] err_addr                           // bank address of the read
  input  [1:0]  inj_ecc / output inj_done
  input         scan_en, MBIST bus (MB_ID parameter)

The bank is two *halves*, each one ``lsn_ram_1p_ecc #(KB_WORDS/2, 16,
MB_ID)`` (its own macros, SEC-DED encoder and decoder): half 0 holds bank
addresses 0 .. KB_WORDS/2-1, half 1 the addresses from KB_WORDS/2 up.
Next-pass kernel prefetch (architecture decisions for the next release)
reads one half for the running pass while the loader writes the other.

* Half of an access: ``h = half | addr[KB_AW-1]``, word ``addr[KB_AW-2:0]``
  within the half, for the read port (``rd_half``, ``rd_addr``) and the
  write port (``wr_half``, ``wr_addr``) alike. A bank used whole (no
  prefetch: ``rd_half`` = ``wr_half`` = 0) is addressed as one RAM of
  KB_WORDS words, the address MSB selecting the half. With prefetch the
  pass's kernel fits half a bank: ``half`` names the half and the address
  is within it (``half`` = 1 with ``addr[KB_AW-1]`` = 1 is illegal; the
  checker flags it).
* Half h: ``en = (rd_en & rh == h) | (wr_en & wh == h)``, ``we = wr_en & wh
  == h``, the address is the write word when writing h, else the read word
  (a 2:1 mux per half before the SRAM access). A read of one half and a
  write of the other in the same cycle both happen. A read and a write of
  the same half in one cycle are illegal (checker); the write wins and the
  read is dropped.
* Read in cycle n: ``rd_valid``, ``rd_data``, ``ce_ev``, ``ue_ev`` and
  ``err_addr`` in cycle n+2 (SRAM access stage with the ECC decode, then
  each half's result registers: common cells page, lsn_ram_1p_ecc), from
  the half that was read: ``rd_data`` is that half's corrected word (a 2:1
  mux of two flops selected by the halves' read-valid flops), ``ce_ev`` /
  ``ue_ev`` its events, ``err_addr = {h, word}`` the bank address of the
  read.
* ``rd_nz`` (valid with ``rd_valid``) is that half's ``rcode_nz`` (common
  cells page, lsn_ram_1p_ecc): low when the codeword read is all-zero, which
  is the codeword of a zero word (every check bit of the code is an XOR of
  data bits, so zero data gives zero check bits and parity). It comes from
  flops (the codeword-zero register of each half and the same read-valid
  select as ``rd_data``), so the MAC block's operand isolation selects on it
  without a zero test of ``rd_data`` in front of its multiplier (MAC array
  page, Pipeline). ``rd_nz`` low implies ``rd_data`` zero with no ECC event; a
  zero word read with a bit error has ``rd_nz`` high.
* ``inj_ecc`` goes to both halves and corrupts every write while it is
  non-zero; ``inj_done`` (the OR of the halves') is high in that write
  cycle (common-cell rule).
* MBIST: both halves carry the bank's ``MB_ID``; the MBIST address is the
  bank address (half ``mbist_addr[KB_AW-1]``, word ``mbist_addr[KB_AW-2:0]``):
  the bank passes ``mbist_en`` to half h only when ``mbist_addr[KB_AW-1]`` =
  h, and ``mbist_rdata`` is the OR of the halves' (each zero unless it was
  read). While MBIST selects the bank (``mbist_en`` and ``mbist_id`` =
  ``MB_ID``) both halves ignore the functional port, as the single RAM did:
  no functional read or write takes place in either half in that cycle (no
  ``rd_valid`` two cycles later), and only the addressed half makes the raw
  access. The raw word is the 22-bit codeword as before, so the MBIST
  address map and data of a bank are unchanged (registers page).
* The slice sets ``MB_ID = LSN_MB_ID_KB + 16*SLICE_IDX + i``.
* Macros (``LSN_ASAP7``): a half is 512 x 22 bits on driver-monitor (two
  ``fakeram7_256x32``, four per bank as before) and 2,048 x 22 on
  front-camera (one ``fakeram7_2048x39``, two per bank as before).

Without prefetch the bank behaves as the single RAM it replaces: same
latency, data, events, error address and MBIST map. Used by the MAC group
(partitions page): ``rd_half`` is ``PC_KHALF`` of the pass (registered at
``pass_start``), ``rd_addr`` the broadcast kernel address; ``wr_half`` is the
kernel-write bus bit ``kwr_half`` of the beat, ``wr_addr`` its ``kw_addr``.

Kernel-write half: the kernel-write bus carries ``kwr_half`` with each beat
(the loader drives it; 0 without prefetch). With ``kwr_half`` = 0,
``kw_addr`` is a bank address (its MSB selects the half); with ``kwr_half``
= 1, ``kw_addr`` is below KB_WORDS/2 and addresses half 1. A loader that
prefetches the next pass writes the half that the running pass does not
read (``PC_KHALF``), with the address within that half.

Blob format (one pass)
----------------------

Architecture, section 4: ceil(Np'/4) 16-byte bias chunks, chunk t = biases
of maps 4t..4t+3 (int32 little-endian, bias k in bytes 4k..4k+3), then for
each (c, ky, kx), c outer and kx inner, ceil(Np'/8) 16-byte weight chunks,
chunk t = weights of maps 8t..8t+7 (int16, weight k in bytes 2k, 2k+1).
Padding entries (maps >= Np') are read and ignored. The pass has
``PC_KBYTES`` = 16*(ceil(Np'/4) + Nin*kh*kw*ceil(Np'/8)) bytes. On the 64-bit
configuration a chunk is two beats, low half first.

Placement of weight chunk t of (c, ky, kx), L = ``CLUSTER_LOG2``:

* slice ``kw_slice = ((t >> 1) << L) | (c & (K-1))`` (slice of lane c mod K
  that holds maps 16*(t >> 1) ..);
* blocks ``kw_be = mask << 8*(t & 1)``, mask bit k set when 8t + k < Np';
* ``kw_data`` = the chunk twice ({chunk, chunk}), so block i reads bits
  16i+15:16i;
* address ``kw_addr = (c >> L)*kh*kw + ky*kw + kx``, kept by counters: tap
  counter p = ky*kw + kx (0..kh*kw-1) and a base that grows by kh*kw when c
  passes a multiple of K; ``kw_addr = base + p`` (one add).

Bias chunk t: ``bias_valid``, ``bias_base = 4t``, ``bias_be`` bit k when
4t + k < Np', ``bias_data`` = the chunk.

INT8 and compressed blobs (next release)
----------------------------------------

The descriptor page (section INT8 and compressed weights) gives the blob;
this section gives how the loader reads it. ``LC_INT8``, ``LC_WCOMP`` and
``LC_KBYTES`` (KERNEL_BYTES; zero for a VERSION 0x01 descriptor) come from
``layer_cfg``.

Dense INT8 pass. ceil(Np'/4) bias chunks as in INT16 mode (Np' up to 2M/K,
so up to 64 chunks, ``bias_base`` 8 bits), then per (c, ky, kx)
ceil(Np'/16) weight chunks; chunk t holds the bytes of maps 16t..16t+15,
byte pair (2k, 2k+1) = bank word of MAC block 8t+k of the pass ({map
16t+2k+1 in 15:8, map 16t+2k in 7:0}). Chunk t is placed exactly like
INT16 chunk t (slice ``((t >> 1) << L) | (c & (K-1))``, blocks ``8*(t & 1)``
.., address ``(c >> L)*kh*kw + ky*kw + kx``); only the mask differs: block
8t+k is enabled when ``16t + 2k < Np'`` (its map 2j exists; the byte of map
2j+1 is then data or padding, which PRE ignores). Chunks per tap:
``(PC_NP_M1 >> 3) + 1`` in INT16 mode, ``(NP_M1 >> 4) + 1`` in INT8 mode.

Compressed pass (WCOMP). The dense biases as above, then the pass's dense
weight sequence (the chunks above, in their order, padding included, as a
sequence of 16-bit words: an INT16 weight or an INT8 byte pair per word)
written as segments: a 16-bit map, then the non-zero entries of the 16
entries it covers in increasing bit order.

* INT16: a segment covers 16 dense words (two chunks); its values are
  16-bit words. A segment is ``1 + popcount(map)`` words.
* INT8: a segment covers 16 dense bytes (one chunk); map bit b is byte b of
  the chunk; the values are bytes, value v in byte ``v & 1`` of word
  ``v >> 1`` of the value list (low byte first). A segment is
  ``1 + ceil(popcount(map)/2)`` words; with an odd count the high byte of
  its last word is zero (pad byte).
* The dense sequence of a pass has ``TC = NIN*KH*KW*chunks per tap`` chunks.
  In INT16 mode with TC odd the last segment covers one chunk: its map bits
  15:8 are padding bits and zero.
* After the last segment the part is padded with zero words to a multiple
  of 16 bytes from the pass's first byte; the next pass's biases follow.

Format errors (``kf_ev``, source KFORMAT, a layer error; ``kf_addr`` =
KERNEL_BASE + the byte offset given). In the order the loader meets them:

=====  ===================================================  ===================
check  fails when                                           address (offset of)
=====  ===================================================  ===================
PADB   INT16, TC odd: map bits 15:8 of the last segment     the map word
       set
PADV   INT8: odd count and the pad byte (high byte of the   that value word
       segment's last word) not zero
PADW   a padding word after the last segment not zero       the lowest such
                                                            word
PAST   the pass needs a byte at or past KERNEL_BYTES        the first byte
       rounded down to 16, or a beat after the kernel       needed
       region's last beat (``kd_last`` taken) (VERSION
       0x02, every format)
SHORT  the last pass's part ends before KERNEL_BYTES        that end
       (VERSION 0x02, every format)
=====  ===================================================  ===================

PAST and SHORT apply to dense blobs too (KERNEL_BYTES is the bound in every
format; the sequencer does not compare it with KBLOB). A pass whose part
ends short of its weight count shifts every later part; the loader cannot
see that at the pass itself, and it shows as PAST, SHORT or a padding
error of a later part. For a VERSION 0x01 descriptor (``LC_KBYTES`` = 0)
PAST and SHORT are off. On a format error the loader pulses ``kf_ev`` once,
stops taking beats and writing, and waits in state ERR for ``flush`` (the
sequencer ends the layer with LSN_ST_KFORMAT_ERR). Timing: a check that
fails in cycle n is registered; from n+1 the loader takes no beat, writes
nothing and ends no part, it is in ERR from n+2, and ``kf_ev`` with
``kf_addr`` comes in n+4 (the kind and the address candidates registered in
n, the word offset in the step added in n+1, the blob offset formed in n+2,
KERNEL_BASE added in n+3: one add per stage). A write in cycle n itself is
of a step that passed its checks (the chunk of a failing step is dropped
in the expander), so the writes before the error are a prefix of the
part's writes; a SHORT part's last write is among them. The beat taken in
cycle n, if any, is counted in the CRC as before. What moved out of the
cycle of the checks: the word-offset add of the expander's error (it
returns the step's offset and the offset in the step apart), the add of
the part's first byte, the address candidates' selects, and the checks'
gating of the beat, write and part-end enables and of the state (these
now use the registered error). The loader alone (make synth-unit
UNIT=lsn_kmem_loader, driver-monitor) had -387.4 ps at WC before
placement at commit 2f2af17 on the path from the expander's step words
through its set-bit count and both adds to the offset register, and
-85 ps to -50 ps through the checks into the state and the write enables;
the loader of commit bbde2e6 was not synthesized. kmem_* (both
configurations) passed on it. The loader alone at commit 7eb432d (after
the change of section Beat decision timing) has +374.5 ps (synthesis page,
Kernel loader timing).

Overrun of a compressed part. The maps of a part *overrun* it when they
claim more values than the part holds: a segment (usually the last) whose
map has more set bits than values follow it before the part's end, so that
the expander's steps need words past the 16-byte boundary that ends the
part as written. The loader knows a compressed part's end only by parsing
it; the bounds it knows beforehand are KERNEL_BYTES and the end of the
kernel client's region, which for a compressed layer is the same byte (the
region of kernel pass k runs from the part's first byte to KERNEL_BYTES and
``kd_last`` marks the beat holding byte KERNEL_BYTES - 1). So:

* Overrun of the last pass's part: the words it needs are past the blob.
  Stage H is starved (it needs words of its step that are not buffered)
  while the next beat would start at or past KERNEL_BYTES rounded down to
  16, or after the region's last beat was taken: check PAST, address
  KERNEL_BASE + the offset of the first beat needed (KERNEL_BYTES rounded
  down to 16), found in that cycle without waiting for a beat. No beat
  after ``kd_last`` ever comes (the read DMA ends the region there), so the
  loader never waits for one; the layer ends as a layer error
  (LSN_ST_KFORMAT_ERR), not by the watchdog.
* Overrun of an earlier part: the words past its end are the next part's
  first bytes (its biases), and the expander takes them as values of the
  overrunning segment; nothing in the blob marks the boundary. The part then
  ends later than written (``kl_kend``), every later part is read from a
  shifted offset, and the layer ends with the first check that the shifted
  bytes fail: a padding check (PADB, PADV, PADW) of a later step, or PAST or
  SHORT at the blob's end, with that check's address (not the overrunning
  segment's). If the shifted bytes pass every check (all padding read as
  zero and the last part ending exactly at KERNEL_BYTES), the layer ends
  with wrong kernels and no error; the format has no end marker per part
  that would catch it.
* After the event: ``kf_ev`` once (then ``kf_addr`` holds the address), no
  write of the failing step or after it, state ERR: beats of the current generation are
  no longer taken (the read DMA keeps them) and stale ones are still
  dropped, ``kl_pass_done`` stays low, no ``kd_stop``. The sequencer ends
  the layer with ``flush``; the loader returns to IDLE in the next cycle
  with both done levels clear, the read DMA drops the rest of the region
  and drains its bursts, and the next layer loads from its kernel pass 0.

lsn_kmem_loader
---------------

::

  input         clk, rst_n, flush
  input  [LC_W-1:0] layer_cfg / [PC_W-1:0] pass_cfg
  input         layer_start, pass_start
  // kernel-pass command (sequencer, section Kernel passes)
  input         kp_start           // pulse: load the next kernel pass
  input  [7:0]  kp_np_m1           // Np' - 1 of that pass
  input         kp_half            // half (and bias bank) it is written to
  input         kp_last            // it is the layer's last pass
  // kernel stream (read DMA, kernel client)
  input         kd_valid / output kd_ready / [AXI_DW-1:0] kd_data / kd_last
  input         kd_gen             // region generation of the beat
  output        kd_stop            // pulse: drop the rest of the region
  // kernel-write bus and biases
  output        kw_valid / [C_W-1:0] kw_slice / [15:0] kw_be /
                [KB_AW-1:0] kw_addr / kw_half / [255:0] kw_data   // from flops
  output        bias_valid / [7:0] bias_base / [3:0] bias_be /
                bias_bank / [127:0] bias_data                     // from flops
  // status
  output        kl_pass_done       // level: kernel of the running pass loaded
  output [31:0] kl_kend            // blob offset after the last part taken
  output [31:0] kl_kernel_crc
  output        kl_idle
  output        stall_kernel       // loading and no beat offered
  output        kf_ev / [39:0] kf_addr   // kernel blob format error

Kernel passes. The loader loads one *kernel pass* per ``kp_start``: the
blob part of the pass the sequencer names (``kp_np_m1``, ``kp_half``,
``kp_last``), whose bytes the read DMA's kernel client streams from the
part's first byte (read DMA page, Kernel client). Without prefetch each
kernel pass starts in the cycle of its ``pass_start``; with prefetch (the
sequencer page, Kernel passes) kernel pass p+1 starts while pass p runs.
States::

  IDLE --kp_start--> BIAS --last bias chunk--> WGT --last weight chunk-->
  (WCOMP: PAD --padding consumed-->) DONE --kp_start--> BIAS ...
  any state --format error--> ERR;  flush or layer_start --> IDLE

* Placement as in section Blob format with the chunk counts of section INT8
  and compressed blobs. ``kw_half`` = ``kp_half`` of the kernel pass;
  ``bias_bank`` = ``kp_half``. Without prefetch the sequencer gives
  ``kp_half`` = 0 and ``kw_addr`` is the whole bank address (kernel-bank
  rule above: its MSB selects the half); with prefetch the capacity rule
  keeps ``kw_addr`` below KB_WORDS/2.
* Done levels. ``cur_done`` (the kernel of the running pass is in the
  banks) drives ``kl_pass_done``; ``nxt_done`` (the kernel of the next pass
  is). A kernel pass started in the same cycle as a ``pass_start`` is the
  running pass's (``cur_done`` cleared); one started alone is the next
  pass's (``nxt_done`` cleared; ``cur_done`` unchanged). A ``pass_start``
  without ``kp_start`` moves the prefetched pass to the running one:
  ``cur_done <= nxt_done`` (or the load in progress now counts for the
  running pass). The end of a kernel pass sets the flag of its pass: for a
  dense part in the cycle after its last ``kw_valid`` (the slices see the
  last write before any read, as before); for a compressed part in the later
  of that cycle and the fourth cycle after the handshake of the part's last
  beat (its padding is parsed from the buffer in the cycle after that beat
  is written and checked in the next). ``flush`` and ``layer_start`` clear
  both.
* Beats taken: ``kd_ready`` only in BIAS, WGT and PAD, for a beat of the
  current generation (``kd_gen`` equal to the generation counted by
  ``kp_start``), and (WCOMP) only while the beat lies inside the pass's part
  (below). A beat of another generation, or any beat while the loader is
  not loading, is taken and dropped (no CRC): it is the rest of an earlier
  region that the read DMA had delivered before ``kd_stop`` reached it.
* ``kd_stop`` pulses at the end of a part whose last taken beat was not
  ``kd_last`` (always in WCOMP mode, where the region runs to KERNEL_BYTES;
  never for a dense pass, whose region is exact).
* Byte offset. A counter of the beats taken since ``layer_start`` gives the
  blob offset of the next beat; ``kl_kend`` = that offset (the next part's
  first byte when no part is loading). A beat is needed only while its end
  is at or below ``LC_KBYTES`` rounded down to 16 (VERSION 0x02); the first
  beat needed past it is check PAST, found without waiting for the beat. No
  beat is taken after the region's last beat (``kd_last``) until the next
  ``kp_start``; one needed then is PAST too.
* CRC: ``lsn_crc32 #(AXI_DW)``, ``init = layer_start``, ``en`` = every beat
  taken and used (dropped beats excluded). Because a compressed part is
  never over-read (below), ``kl_kernel_crc`` is zlib's CRC-32 of exactly
  the blob bytes of the kernel passes loaded since ``layer_start``, valid one
  cycle after the last beat.
* ``kl_idle`` = IDLE, DONE or ERR with no output valid. ``stall_kernel`` =
  BIAS, WGT or PAD and no ``kd_valid``.

Dense path (INT16 and INT8): as before, one chunk per beat (front-camera)
or per two beats (driver-monitor, low half first); stage L1 registers the
chunk with slice, enables and address (``kw_valid``/``bias_valid`` in n+1).
The pass ends on its last weight chunk (the structure, not a beat count).
INT16 dense layers load exactly as before: same writes, same cycles.

Compressed path (WCOMP): the expander. One chunk (8 dense words) per cycle
to the same L1 output stage and the same placement counters:

* Word buffer: 32 words in flops (a circular buffer of 32/BW beat slots),
  with pointers counted from the part's first word: ``wp`` (words written,
  always a multiple of BW) and ``hp`` (next word the header stage parses).
  A beat offered is written when ``wp - hp <= 32 - BW`` (BW = 8 or 4 words
  per beat; the slot is free), whole, into slot ``wp[4:log2(BW)]``: beat
  word k goes to buffer word BW*slot + k, so each buffer word has one write
  source (its slot's enable), not one per beat word. ``wp`` advances only
  for a beat taken (below); a beat offered and not taken leaves words at and
  above ``wp``, which nothing reads before a beat taken rewrites the slot.
  Beside each word the lengths of a step that starts at it (section Beat
  decision timing) are written the same way.
* No over-read: the remaining words of the part from ``hp`` are at least
  ``MR`` = 8 x (bias chunks not yet parsed) + (segment maps not yet
  parsed), and the part ends on an 8-word boundary, so every word below
  ``roundup8(hp + MR)`` is in the part (``MRX`` words from ``hp``). The
  loader takes a beat only when H is starved (it needs words of its step
  that are not buffered: those are in the part) or when ``wp - hp < MRX``,
  so it never takes a beat of the next pass: the CRC and ``kl_kend`` count
  the part exactly. ``MR`` starts at ``8*ceil(Np'/4) + NSEG`` (NSEG = TC in
  INT8 mode, ceil(TC/2) in INT16 mode; TC by a registered multiply of
  NIN*KH*KW by the chunks per tap, after ``kp_start``; no segment is parsed
  before it is set).
* Stage H (header, one step per cycle): the step at ``hp`` is a bias chunk
  (8 words); a whole INT16 segment (``1 + popcount(map)`` words, two chunks)
  when its chunks are t (even) and t+1 of one tap (a *pair*: H keeps its own
  copy of the chunk-in-tap counter; with an even number of chunks per tap
  every segment pairs); otherwise an INT16 segment half (h = 0: the map and
  the values of map bits 7:0, ``1 + popcount(map[7:0])`` words; h = 1: the
  values of bits 15:8, ``popcount(map[15:8])`` words, the map kept in a
  register from h = 0; only h = 0 for the last segment with TC odd); two
  INT8 segments when their chunks are t (even) and t+1 of one tap and both
  are buffered (an INT8 pair), else one INT8 segment (``1 +
  ceil(popcount(map)/2)`` words); or the padding step (words ``hp`` to the
  next multiple of 8). For the INT8 pair the length of a segment starting
  at any buffered word is formed when the word is written (a popcount per
  written word, kept beside it), so H chains two lengths in a cycle (two
  5-bit selects and adds). The step issues when all its words are
  buffered; its words are copied into X's registers and ``hp`` advances
  past them, so they are free at once.
* H's copy: one rotation of the buffer by ``hp`` (2:1 select levels of
  shift 16, 8, 4, 2 and 1, each keeping only the words the later levels
  need) gives the 18 words R0..R17 from ``hp`` on. R0 is the map at ``hp``
  that the parse loop reads (the same five select levels as a 32:1 word
  select). ``x_w`` = R0..R16 (a map and up to 16 values, or a bias chunk,
  or padding words). For an INT8 pair, ``x_mb`` = R[la] (the second
  segment's map) and ``x_wb`` = R[la+1] .. R[la+8] (its values), a shift of
  R1..R17 by ``la - 1`` in four 2:1 levels, ``la`` = 1..9 the first
  segment's stored length. H also registers the gather maps in the form X
  uses them: ``x_ma`` = the map (a whole INT16 segment, an INT8 segment),
  ``{8'h00, map[7:0]}`` (INT16 h = 0) or ``{8'h00, map[15:8]}`` (h = 1,
  from the kept map); ``x_mb`` = the second segment's map (INT8 pair),
  ``x_ma`` (INT16), zero (a single INT8 segment). ``x_w``, ``x_wb`` and the
  maps load only with a step (datapath registers with an enable).
* Stage X (extract, from the copy): INT16 pair: dense word i (0..15) = map
  bit i ? word ``1 + popcount(map[i-1:0])`` : 0, chunk t in words 0..7 and
  t+1 in 8..15, written as one kernel write of both block halves of the
  slice (``kw_be`` = {mask of t+1, 8'hFF}, ``kw_data`` = {chunk t+1, chunk
  t}); INT8 pair: the first segment as below, the second from its map at
  word ``la`` (the first segment's length), written the same way; INT16
  h = 0: dense word i = map bit i ?
  word ``1 + popcount(map[i-1:0])`` : 0; h = 1: dense word i = map bit 8+i ?
  word ``popcount(map[8+i-1:8])`` : 0; INT8: byte b = map bit b ? byte ``v &
  1`` of word ``1 + (v >> 1)`` with ``v = popcount(map[b-1:0])`` : 0; bias:
  words 0..7; padding: the zero check. The chunk goes to L1 (registered) as a
  dense chunk would; PADB, PADV and PADW are found here and end the part at
  once (the chunk of a failing step is not written).
* X's structure: one gather of 16 positions forms every segment step's
  chunk(s). Input position v (0..15) is 16 bits: INT16, word ``x_w[1+v]``
  (a whole segment, h = 0) or ``x_w[v]`` (h = 1, whose step has no map
  word); INT8, low byte = byte ``v & 1`` of ``x_w[1 + (v >> 1)]`` (value v
  of the first segment) and high byte = byte ``v & 1`` of ``x_wb[v >> 1]``
  (value v of the second). Output position i: low byte = ``x_ma[i]`` ? low
  byte of input ``pa(i)`` : 0, high byte = ``x_mb[i]`` ? high byte of input
  ``pb(i)`` : 0, where ``pa(i)`` and ``pb(i)`` count the set bits of
  ``x_ma`` and ``x_mb`` below bit i (the balanced prefix count). As
  ``pa(i), pb(i) <= i``, output i selects among inputs 0..i only. The chunk
  data: INT16, dense word i = output i (chunk t in words 0..7, t+1 in
  8..15 for a whole segment; words 8..15 of a half step are zero, its map
  having no bit there); INT8, byte i of chunk t = the low byte of output i
  and byte i of chunk t+1 = its high byte (zero without a pair); bias, words
  0..7 = ``x_w[0..7]``, words 8..15 zero. This is the chunk the definitions
  above give. The PADV pad bytes are the high bytes of ``x_w[1 + (n >>
  1)]`` and ``x_wb[m >> 1]`` (n, m the segments' counts, when odd); PADW
  checks ``x_w[0..6]`` below the step's length, lowest first.
* End of the part: the padding step leaves X without error (a padding of
  zero words when the last segment ends on an 8-word boundary) -> DONE,
  ``kd_stop``. X holds the padding step one cycle after H parsed the last
  segment step, so with the padding buffered the part ends in the cycle of
  its last chunk.

Rates: the expander writes up to two chunks per cycle: a pair (a
compressed INT16 segment whose two chunks are t, even, and t+1 of one tap,
every segment when ``ceil(Np'/8)`` is even; or two INT8 segments of chunks
t, t+1 of one tap, when ``ceil(Np'/16)`` is at least 2) in one kernel write,
otherwise one chunk (unpaired chunks, bias chunks).
With pairs a compressed INT16 pass takes about half as many write cycles as
its chunks, so at 25% weight density (a segment of 5 words, 2.5 words per
chunk) the load takes about 0.5 cycles per chunk where the dense load takes
1.25 (one chunk per beat at 0.8 beats per core cycle): about 40% of the
dense cycles; INT8 likewise (two 3-word segments per cycle at 25%).
Passes whose chunks do not pair (one chunk per tap) write one chunk per
cycle (about 80% of the dense cycles at low density). The loader takes one beat
per cycle while the look-ahead allows it (``wp - hp < MRX``, or H
starved), and a beat that expands to more chunks than the write rate
back-pressures the stream. Near the end of a part the look-ahead shrinks
with ``MR``, which counts one word per remaining segment: once fewer
segments remain than words are buffered, a beat is taken only when H needs
it, so at full density (17-word INT16 segments, 9-word INT8 segments) about
one beat every second cycle is taken over the last 32 segments of a part (at
most about 35 cycles more than the beat count for a part). With next-pass
prefetch these cycles overlap the previous pass.

Timing (2.0 ns): stage H's parse loop (one step per cycle: the next map
depends on this step's length only) is the stored length at ``hp`` (a 32:1
select of 5 or 4 bits, five 2:1 levels), a 6-bit compare for the issue and
a 6-bit add for ``hp``; INT8 pairs chain a second stored length (a 5-bit
add and a second 32:1 select, then a 5-bit add), which sizes the step but
does not decide whether it issues (section Beat decision timing). Off the
loop and in parallel: the rotation into ``x_w`` (five
levels), and for an INT8 pair the four-level shift by ``la - 1`` into
``x_wb`` after the length select (nine 2:1 levels in all). Stage X is the
prefix count of ``x_ma`` / ``x_mb`` from their flops (four adder levels),
at most four 2:1 levels of the gather, the zero AND and the INT16 / INT8 /
bias output select; no search loop. The multiplies (NIN x KH*KW at layer
start, then x chunks per tap) are in their own stages. The counters for
``MR`` (21 bits), the offset (28 bits) and the pointers are single adds or
decrements.

Beat decision timing. In the cycle of a beat the loader decides whether to
take it (``kd_ready``; the beat is used, ``kd_use``): for a compressed part
that is the expander's room (space in the buffer, and the beat inside the
part: H starved on its step, or fewer words ahead of H than ``MRX``). The
decision fans out to the word buffer's write enables (32 words and their
stored lengths), the CRC enable, the beat offset, the receiving skid buffer
of lsn_part_kload and the part-end checks (SHORT, ``kd_stop``, the part's
end). At commit ca6d732 the starved test sat behind the 16-bit map select,
the map's popcount and the INT8 pair's two chained length selects, so the
decision settled about 1.4 ns into the 2.0 ns period (synthesis page,
Kernel loader timing). It is now formed from flops through short paths,
with no cycle added or moved:

* Stored step lengths. Each word written into the buffer carries two
  lengths of a step that starts at it, formed from the beat as it is
  written (one popcount per beat word, which the INT8 length already had):
  ``seglen`` (5 bits), a whole segment (INT8 ``1 + ceil(popcount/2)``,
  INT16 ``1 + popcount``; the layer's mode is fixed before the part's first
  beat), and ``lenlo`` (4 bits), an INT16 half 0 (``1 + popcount`` of bits
  7:0). H reads the length at ``hp`` through one 32:1 select instead of
  selecting the map and counting its bits; half 1 counts the kept map's
  bits 15:8 from its register. These lengths are read only where a step
  starts at that word (a map), like the INT8 length before.
* Starved test without the pair's chain. H waits (starved, no step) when no
  word is buffered (outside half 1) or when fewer words are buffered than
  the step without a pair needs: the first INT8 segment, an INT16 whole
  segment (pair), half 0 or half 1. An INT8 pair issues only when both of
  its segments are buffered, so this is the test ``wp - hp <`` the step's
  words of before, in every case. The chained second length sizes the step
  that issues (``hp``'s advance, the step's length in X, ``MR``), not
  whether it issues or whether a beat is taken.
* Counters off H's loop. The part offset of ``hp`` (for the error
  addresses) is kept one step behind: the offset before the last step plus
  that step's length, both in flops, added off the loop; its low six bits
  are ``hp`` itself, which the padding step's length and ``MRX`` use.
  ``MR``'s next value is one of ``MR`` - 8, - 2, - 1 and ``MR`` (each with
  the TC load), all formed from flops; the step's issue and the INT8 pair
  select among them.
* Write enables apart from the decision. The word buffer and its stored
  lengths are written for every beat offered while its slot is free (the
  beat's valid from the receiving skid buffer's flop and the free-slot test
  of the pointers), taken or not; only ``wp``, the CRC, the beat offset and
  the receiving skid buffer wait on the decision. A beat taken always has
  its slot free, so every word below ``wp`` is a word of a beat taken, as
  before.
* A second copy of ``hp``. ``hp`` selects every level of the rotation (18
  words of 16 bits); a second register, updated like it, drives the stored
  length selects, the INT8 pair's second select, the buffered count ``wp -
  hp`` and the padding length, so these do not wait on the buffering of
  the rotation's selects.
* SHORT. The end of a part is compared with KERNEL_BYTES for both beat
  offsets, with and without this cycle's beat, from the beat-offset flops;
  the beat decision selects the result. The error pipe registers the beat
  offset and a one-bit increment (SHORT with a beat taken in the failing
  cycle) in S1 and adds them in S2, beside the word-offset add: ``kf_ev``
  and ``kf_addr`` keep their cycle (n+4) and their value.

The same beats are taken in the same cycles, the same steps issue and the
same writes, biases, events, CRC, ``kl_kend``, ``kd_stop`` and done levels
come in the same cycles as before; the ports of the loader, the expander
and lsn_part_kload are unchanged, so the partitions page's crossings and
the rates (section Rates) stay as they are. The stored half-0 lengths add
128 flops (32 x 4 bits) and their select, the second ``hp`` 6 flops.

Run on this change (commit 7eb432d, the existing tests; the tests written
for the change are the test plan's): ``python3 dv/run_tests.py -k
'^kmem_'``, 58 of 58 passed (both configurations; also on b1fe09c and
26f7e53); through ``/work/bin/topslot``, ``-k
'^top_(3x3_directed|kpath_.*|kpass_.*|i8_3x3|kfmt_.*|wcomp_.*)@dm$|^top_perf_kernel@fc$'``,
22 of 22 passed, with ``top_perf_kernel`` at the README's figures
(compressed kernel load 30.46% of the dense bytes and 42.85% of its cycles,
11,558 against 26,974 core cycles; MAC-active with prefetch 99.93%);
``make lint``, 61 of 61 checks. ``make synth-unit UNIT=lsn_part_kload``:
+477.1 ps before placement (synthesis page, Kernel loader timing). ``make
elab TOPS="lsn_part_kload lsn_kmem_loader"`` on commit 401e8df (the RTL of
7eb432d): both tops in both configurations and the boundary check of every
partition wrapper passed (lsn_part_kload: 1,203 output bits checked, 144
exempt, on driver-monitor; 2,953 and 144 on front-camera, as before).
``dv/mutants/run.py --only C04,C05`` on d3d081b (the same RTL): both killed (kmem_loader1@fc,
kmem_kload_ovr@dm). Not run on it: the rest of the suite, make synth-dm,
the other tops' elaboration.

Area of the expander (driver-monitor, BW = 4). Measured alone in the
loader (``make synth-unit UNIT=lsn_kmem_loader``, commit 2f2af17, synthesis
page, Kernel path area): 27,159 cells, 1,412 flops. A count of that
structure from the RTL, in two-input cells (an n:1 select is n-1 cells per
bit, a flop one cell, as measured), names what dominates; the same count of
the present structure is its estimate. Both columns are hand counts, not
synthesis results. Synthesized in the kernel-loader partition (make
synth-unit UNIT=lsn_part_kload, synthesis page, Kernel loader timing), the
expander of this structure is 19,172 cells at commit ca6d732 and 19,579
at 7eb432d (with the stored lengths of section Beat decision timing).

=============================================  ==========  ==========
structure                                      2f2af17     present
=============================================  ==========  ==========
word and length buffer writes (a beat at any   2,900       700
word offset; now by beat slot)
H's copy (18 words of 32:1 selects; now one    8,900       1,900
rotation)
H's map and length selects (the map now R0)    800         300
second INT8 segment's shift into ``x_wb``      --          800
X, whole INT16 segment (16 x 18:1 words)       4,400       --
X, INT16 half (8 x 16:1 words, index adds)     2,000       --
X, first INT8 segment (16 x 16:1 words, byte   4,100       --
select)
X, second INT8 segment (its map and 16 x 18:1  5,000       --
words)
X, one gather (input arrangement 400, 120      --          2,600
selects per bit over 16 bits, zero AND 300)
X, merge of the modes into the chunk           800         500
prefix counts (X two, H one, four for the      1,700       1,700
written words' lengths)
pad checks                                     400         300
flops and their enables (not the buffer's)     2,000       2,200
counters, ``MR``, TC multiply, control         1,500       1,600
sum                                            34,500      12,600
=============================================  ==========  ==========

The select trees are about three quarters of the 2f2af17 count (H's copy
alone a quarter, X's four separate gathers, each with selects over all 18
copied words, more than a third); popcounts, arithmetic and flops are a
small share. The count is 27% above the measurement (synthesis shares
select levels and trims constant ranges); at the same ratio the present
structure is about 9,900 cells. The estimate used for the partition is the
count itself, about 12,600 cells (partitions page, PRE side). The rate,
the ports and every cycle of the expander are those of the structure it
replaces: the same steps in the same cycles, the same chunks, events and
offsets.

Run on this expander (``python3 dv/run_tests.py -k '^kmem_'``, both
configurations): the kmem_* tests of commit a147743, 26 of 26 passed; with
the loader cases of commit 742c929 merged (kmem_kload_abort, _stall,
_errstall, _shortstall, _stop, _struct), 38 of 38 on commit 3b38730.
kmem_kload_shortstall had failed on the loader before commit 3b38730: at
the end of a SHORT part the loader spent the cycle after the check in DONE
and took (and dropped) a beat of the current region there; since then a
failing check stops every current-region beat from the next cycle on, as
stated above (stale beats are still dropped, as in ERR). The expander was
not synthesized then (see Area of the expander for the later runs).

Tests of these loads (``dv/unit/kmem``, from this page): dense INT8 passes
(Np' 1..2M/K, all K, kernel sizes, Nin), WCOMP passes in both modes
(densities 0% to 100%, all-zero segments, TC odd), each format error with
its address, PAST and SHORT with dense and compressed blobs, ``kd_gen``
stale beats and ``kd_stop``, the done levels over prefetch command orders,
``kw_half``/``bias_bank``; expected writes, CRC and ``kl_kend`` from a
Python model of this page. The bound checker ``lsn_kmem_loader_chk`` now
checks: kd valid and payload (with ``kd_gen``) stable until taken, a beat
used only while a part loads, ``kw_be`` within one half and ``kw_slice`` < C,
``kw_addr`` within the half when ``kw_half`` is set, bias enables
contiguous, one kind of write per cycle, writes only from a loading state,
no write of the running pass's part once its level is high, ``kd_stop`` and
``kf_ev`` single pulses. It no longer compares ``kd_last`` with a beat
count: a part ends on its structure (and, compressed, its padding).

Errors
------

Bank ECC: ``ce_ev`` (corrected, counted) and ``ue_ev`` (fault) with the
word address go through the slice to safety (sources KM_CE, KM_UE). Blob
format: ``kf_ev`` with ``kf_addr`` (section INT8 and compressed blobs), a
layer error (source KFORMAT, status LSN_ST_KFORMAT_ERR). A VERSION 0x01
blob of the wrong length is the sequencer's descriptor validation.

How it is tested
----------------

Unit tests (``dv/unit/kmem``, from this page, independently of the RTL): lsn_kbank
write/read with random addresses, ECC injection (single: corrected data and
``ce_ev``; double: ``ue_ev``), MBIST raw access of both halves; halves: reads
of one half with writes of the other in the same cycles (both take effect),
``rd_half`` / ``wr_half`` against the address MSB, error addresses of both
halves; lsn_kmem_loader with blobs
from a Python generator of this page's format (random Np' 1..128, K, kernel
size, Nin, both AXI widths, random ``kd_valid`` gaps), expected bank writes
and biases from the generator, CRC from ``zlib.crc32``. The checker
``lsn_kmem_loader_chk`` checks the kd handshake, ``kw_be`` within one half,
``kw_slice`` < C, ``kd_last`` on the counted last beat, and
``kl_pass_done`` only after the last write.
The bank's checker ``lsn_kbank_chk`` checks that a read and a write never
meet in one half in one cycle, that ``rd_half`` / ``wr_half`` come only with
an address within the half, that ``rd_valid`` follows each functional
read by two cycles, that ``rd_nz`` is low only with a zero ``rd_data`` and
no ECC event, and that it is low with every zero ``rd_data`` that has no
ECC event. ``kmem_kbank`` and ``kmem_kbank_halves`` compare every read's
``rd_nz`` with the model's stored codeword (high when it has a set bit), and
end with a phase of zero words in both halves: zero data written with
``inj_ecc`` 00, 01 and 1x among non-zero data, and MBIST raw writes of the
all-zero codeword and of one-bit codewords, all read back through the
functional port (zero data: ``rd_nz`` low, no event; one set bit: ``rd_nz``
high, data corrected to zero, ``ce_ev``; two flipped bits: ``rd_nz`` high,
``ue_ev``). The driver fails when one of these kinds was not read in a half.
Run on c591b1e (``python3 dv/run_tests.py -k
'^(common_ram_1p_ecc|kmem_kbank)'``): ``common_ram_1p_ecc`` (front-camera,
its only configuration), ``kmem_kbank`` and ``kmem_kbank_halves`` (both
configurations) passed, 5 of 5. Three one-line faults of the flag, each
applied to a copy of that tree and run against the same tests, were found:
``rcode_nz`` as the OR of the data bits only (all 5 fail), ``rd_nz`` taken
from half 0 whatever half was read (the 4 kbank tests fail) and ``rcode_nz``
as the OR of the corrected word (all 5 fail). The rest of the
suite was not run with these benches.
