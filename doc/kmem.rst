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
  ``err_addr`` in cycle n+2 (SRAM access stage, ECC decode stage), from the
  half that was read: ``rd_data`` is that half's corrected word (a 2:1 mux
  selected by the halves' read-valid flops), ``ce_ev`` / ``ue_ev`` its
  events, ``err_addr = {h, word}`` the bank address of the read.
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

lsn_kmem_loader
---------------

::

  input         clk, rst_n, flush
  input  [LC_W-1:0] layer_cfg / [PC_W-1:0] pass_cfg
  input         layer_start, pass_start
  input         kd_valid / output kd_ready / [AXI_DW-1:0] kd_data / kd_last
  output        kw_valid / [C_W-1:0] kw_slice / [15:0] kw_be /
                [KB_AW-1:0] kw_addr / [255:0] kw_data      // from flops
  output        bias_valid / [6:0] bias_base / [3:0] bias_be /
                [127:0] bias_data                           // from flops
  output        kl_pass_done       // level, cleared by pass_start
  output [31:0] kl_kernel_crc
  output        kl_idle
  output        stall_kernel       // loading and no beat offered

State machine: IDLE --pass_start--> BIAS --last bias chunk--> WEIGHT --last
weight chunk--> TAIL (beats past the structure, ignored) --last beat--> DONE
(``kl_pass_done`` high) --pass_start--> BIAS. ``flush`` returns to IDLE and
clears ``kl_pass_done``; ``layer_start`` goes to IDLE as well.

* ``kd_ready`` is high in BIAS, WEIGHT and TAIL (a register: the loader takes
  one beat per cycle; the banks never back-pressure, because no product runs
  before ``kl_pass_done``). A beat counter loaded with PC_KBYTES / (AXI_DW/8)
  at ``pass_start`` finds the last beat; the structure counters (bias chunk,
  weight chunk t, tap p, channel c, lane, base) place the chunks. TAIL is
  reached only when PC_KBYTES exceeds the structure (a descriptor-side
  error; the checker flags it).
* Stage L1 (beat accepted in cycle n): 64-bit only, the low half waits in a
  register. Output registers take the chunk with its slice, enables and
  address computed from the counters: ``kw_valid``/``bias_valid`` in n+1.
  The counters advance in the same cycle (compares and one 16-bit add for
  the base).
* ``kl_pass_done`` rises in the cycle after the last ``kw_valid`` or
  ``bias_valid`` (n+2 for the last beat in cycle n), so the slices see the
  last write before any read.
* Nin = ``LC_NIN_M1`` + 1, Np' = ``PC_NP_M1`` + 1, kh*kw = ``LC_KHKW``.

CRC: ``lsn_crc32 #(AXI_DW)`` with ``init = layer_start``, ``en`` = every
``kd`` handshake, all byte enables; ``kl_kernel_crc`` is zlib's CRC-32 of
every blob byte taken since ``layer_start`` (all passes, padding included),
valid one cycle after the last beat.

``kl_idle`` = IDLE or DONE with no output valid. ``stall_kernel`` = BIAS,
WEIGHT or TAIL and no ``kd_valid``.

Errors
------

Bank ECC: ``ce_ev`` (corrected, counted) and ``ue_ev`` (fault) with the
word address go through the slice to safety (sources KM_CE, KM_UE). The
loader has no error output; a blob of the wrong length is the sequencer's
descriptor validation.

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
an address within the half, and that ``rd_valid`` follows each functional
read by two cycles.
