Layer descriptor, kernel blob and job queue
===========================================

This page is the in-memory contract between software, the test generators
and the sequencer (lsn_seq). Offsets and bit positions are those of
``lsn_defs.vh`` (``LSN_DO_*``, ``LSN_DC_*``, ``LSN_D*_LSB``, reserved masks);
status codes are ``LSN_ST_*``. The Python reference ``dv/model/desc_ref.py``
implements this page (pack, unpack, CRC, validation, derived fields).

All multi-byte fields are little-endian. A 64-bit field is two 32-bit words,
low word first. "Zero" means the bit must be written as 0; the block checks
every such bit (see Validation). Bits not named in a field table are zero.

Descriptor
----------

128 bytes, at a 128-byte aligned address, read as one burst. Bytes
0x00-0x6F are read by the block; 0x70-0x7F are written by it.

======  ======  =========================================================
offset  width   field
======  ======  =========================================================
0x00    64      NEXT: address of the next descriptor of the chain
0x08    32      CTRL
0x0C    32      MAGIC / VERSION
0x10    64      IN_BASE: byte address of input group stream 0
0x18    32      IN_GROUP_STRIDE: bytes from one input group stream to the next
0x1C    32      IN_SHAPE
0x20    32      IN_GROUP
0x24    32      KERNEL
0x28    64      KERNEL_BASE: byte address of the layer's kernel blob
0x30    64      OUT_BASE: byte address of the output stream of pass 0
0x38    32      OUT_GROUP_STRIDE: bytes from one pass's output stream to the next
0x3C    32      OUT_CFG
0x40    32      KERNEL_BYTES (VERSION 0x02; reserved and zero in VERSION 0x01)
0x44    40      reserved (bytes 0x44-0x6B): all zero
0x6C    32      DESC_CRC: zlib CRC-32 of bytes 0x00-0x6B
0x70    128     write-back block (below); software may leave any value here
======  ======  =========================================================

CTRL (0x08)

=======  ============  ====================================================
bits     name          meaning
=======  ============  ====================================================
0        LAST          last descriptor of the chain; NEXT is not used
1        IRQ_ON_DONE   pulse the layer interrupt when this layer ends
2        RELU          ReLU after the rescale
3        POOL          2x2 max-pooling (row-pair mode)
4        POOL_CEIL     with POOL: partial edge windows are kept (ceil);
                       without POOL the bit has no effect
5        CRC_CHECK     check DESC_CRC
6        NO_FENCE      pass 0 does not wait for the write DMA to be idle
7        INT8          VERSION 0x02: 8-bit pixels, weights and output
                       pixels (section INT8 and compressed weights);
                       zero in VERSION 0x01
8        WCOMP         VERSION 0x02: compressed kernel weights; zero in
                       VERSION 0x01
15:9     -             zero
31:16    LAYER_TAG     free tag, copied to STATUS and to error captures
=======  ============  ====================================================

MAGIC / VERSION (0x0C): MAGIC in 15:0 = 0x4C53, VERSION in 23:16 = 0x01 or
0x02, 31:24 zero. VERSION 0x02 (``LSN_DESC_VERSION2``) is the version of a
descriptor that uses INT8, WCOMP or KERNEL_BYTES; a VERSION 0x01 descriptor
runs as it always did and has these fields reserved (zero).

IN_SHAPE (0x1C): H-1 in 9:0, W-1 in 19:10, NIN-1 in 29:20, 31:30 zero.
H and W are rows and columns of the input map, NIN its channels.

IN_GROUP (0x20): CPG-1 in 6:0 (channels per group stream, 1..128), 31:7 zero.
Group g holds channels [g*CPG, min((g+1)*CPG, NIN)) and starts at
IN_BASE + g*IN_GROUP_STRIDE. NGRP = ceil(NIN/CPG); the last group holds
CPGL = NIN - (NGRP-1)*CPG channels. CPG may exceed NIN (then NGRP = 1 and
CPGL = NIN).

KERNEL (0x24): KH-1 in 2:0, KW-1 in 6:4, PAD_TOP in 10:8, PAD_BOTTOM in
14:12, PAD_LEFT in 18:16, PAD_RIGHT in 22:20. Reserved mask
``LSN_DK_RSVD_MASK`` = 0xFF88_8888 (bits 3, 7, 11, 15, 19, 23 and 31:24) zero.

OUT_CFG (0x3C): NOUT-1 in 9:0, NP-1 in 16:10 (VERSION 0x01) or 17:10
(VERSION 0x02), CLUSTER_LOG2 in 21:20, SHIFT in 28:24. Reserved bits zero:
VERSION 0x01 mask ``LSN_DO_RSVD_MASK`` = 0xE0CE_0000 (bits 19:17, 23:22,
31:29), VERSION 0x02 mask 0xE0CC_0000 (bits 19:18, 23:22, 31:29). NOUT is
the number of output maps of the layer, NP the maps per pass,
K = 2^CLUSTER_LOG2 the cluster size, SHIFT the rescale shift.

KERNEL_BYTES (0x40, VERSION 0x02): the bytes of the layer's whole kernel
blob from KERNEL_BASE, the read bound of the kernel stream in every weight
format (dense INT16, dense INT8, compressed). In a VERSION 0x01 descriptor
the word is reserved (zero) and the blob size is KBLOB (section Validation).

64-bit address fields (NEXT, IN_BASE, KERNEL_BASE, OUT_BASE): bits 63:40 are
zero (the address space is 40 bits). The descriptor's own address and NEXT
are 128-byte aligned; IN_BASE, KERNEL_BASE, OUT_BASE and both strides are
multiples of 16.

The layer computes, for output map o, row y and column x of the convolution
output (cross-correlation, as ``scipy.signal.correlate`` in "valid" mode on
the zero-padded input)::

  acc[o][y][x] = bias[o] + sum over c, ky, kx of
                 w[o][c][ky][kx] * in[c][y + ky - PAD_TOP][x + kx - PAD_LEFT]

with pixels outside the input map taking 0, then the rescale of the
architecture page (section 4). Sizes:

* HCV = H + PAD_TOP + PAD_BOTTOM - KH + 1, WCV = W + PAD_LEFT + PAD_RIGHT - KW + 1
  (convolution output rows and columns).
* Without POOL: HO = HCV, WO = WCV. With POOL: HO = floor(HCV/2) and
  WO = floor(WCV/2), or with POOL_CEIL ceil(HCV/2) and ceil(WCV/2).
* Passes: NPASS = ceil(NOUT/NP). Pass p computes maps [p*NP, p*NP + Np') with
  Np' = min(NP, NOUT - p*NP), and writes them as one stream with CPG = Np'
  channels (HO rows, WO columns) at OUT_BASE + p*OUT_GROUP_STRIDE. The next
  layer reads these streams with CPG = NP and IN_GROUP_STRIDE =
  OUT_GROUP_STRIDE. Every region the layer reads or writes lies below 2^40
  (rules IN_REGION, KERNEL_REGION and OUT_REGION under Validation), so no
  address sum of a valid descriptor wraps.

Write-back block (0x70-0x7F)
----------------------------

Written by the block as one 16-byte write when a layer ends with a write-back
(see Status codes); never read by the block.

======  ==========  ========================================================
offset  name        content
======  ==========  ========================================================
0x70    STATUS      code in 7:0 (``LSN_ST_*``), 15:8 zero, LAYER_TAG in 31:16
0x74    OUT_BYTES   bytes written by the layer's output streams, all passes
0x78    OUT_CRC     zlib CRC-32 over those bytes, pass 0 first, in stream order
0x7C    KERNEL_CRC  zlib CRC-32 over the kernel blob bytes loaded, all passes
======  ==========  ========================================================

For LSN_ST_DESC_ERR the last three words are zero (the layer did not start).
For a layer error they hold the totals reached when the units were idle.

Kernel blob
-----------

One blob per layer at KERNEL_BASE, pass after pass; pass p starts at byte
offset KOFF(p) = sum of KBYTES(q) for q < p. Within pass p, with
o' = o - p*NP (0..Np'-1):

* Biases: Np' int32 values, bias of map o' at byte 4*o', padded with zero
  bytes to BBYTES(p) = ceil(Np'/4)*16 bytes.
* Weights: for each (c, ky, kx) in that order (c outermost, kx fastest), a
  row of Np' int16 weights, map o' at word o', padded with zero words to a
  multiple of 8 weights: RBYTES(p) = ceil(Np'/8)*16 bytes per row. Weight
  w[o][c][ky][kx] is at byte
  ``KOFF(p) + BBYTES(p) + ((c*KH + ky)*KW + kx)*RBYTES(p) + 2*o'``.
* KBYTES(p) = ceil(Np'/4)*16 + NIN*KH*KW*ceil(Np'/8)*16.

Padding values are not used by the block; they are part of KERNEL_CRC.
One beat of weights fills up to 8 kernel banks in one cycle. The loader
places weight (o, c, ky, kx) in the bank of the MAC block of cluster o' in
lane c mod K, at bank address (c >> CLUSTER_LOG2)*KH*KW + ky*KW + kx.

Job queue
---------

Software writes a chain-head address to JOB_HEAD_LO/HI (bits 39:7; bits 6:0
read as zero and are ignored by the block) and writes DOORBELL. The doorbell
pushes the head into a four-entry job queue; a push while four heads are
queued is dropped (JOB_FULL shows the state; software reads JOB_COUNT before
pushing). When no chain runs and the Q-channel does not hold the block, the
sequencer pops the oldest head and runs its chain: it fetches the head
descriptor, then follows NEXT until a descriptor with LAST (or until a
descriptor error ends the chain), keeping up to four descriptors fetched
ahead of the running layer. Chains run one after the other in push order. An
abort ends only the running chain; queued heads stay and run normally.

Validation
----------

Each descriptor is checked when it becomes the running layer, before any
unit is started. The rules are checked in the order below; the first failing
rule ends the layer with the status given (LSN_ST_DESC_ERR = 0x02 for all),
writes the status back (except for FETCH) and ends the chain. Rule names are
those returned by the Python reference. The number (column #) is fixed per
rule; rules 40 and 41 apply to VERSION 0x02 only and sit in the order where
the table shows them. V1 and V2 below stand for a descriptor with VERSION
0x01 and 0x02; a rule without either applies to both versions.

=== ================ ======================================================
#   rule             fails when
=== ================ ======================================================
1   FETCH            the descriptor read returned SLVERR or DECERR (no
                     write-back)
2   MAGIC            MAGIC[15:0] != 0x4C53
3   VERSION          MAGIC word bits 23:16 neither 0x01 nor 0x02
4   RSVD_MAGIC       MAGIC word bits 31:24 != 0
5   RSVD_CTRL        V1: CTRL bits 15:7 != 0; V2: CTRL bits 15:9 != 0
6   RSVD_SHAPE       IN_SHAPE bits 31:30 != 0
7   RSVD_GROUP       IN_GROUP bits 31:7 != 0
8   RSVD_KERNEL      KERNEL & 0xFF888888 != 0
9   RSVD_OUTCFG      V1: OUT_CFG & 0xE0CE0000 != 0; V2: OUT_CFG &
                     0xE0CC0000 != 0
10  RSVD_AREA        V1: any bit of bytes 0x40-0x6B set; V2: any bit of
                     bytes 0x44-0x6B set
11  CRC              CRC_CHECK set and zlib.crc32(bytes 0x00-0x6B) != DESC_CRC
12  NEXT_RANGE       LAST clear and NEXT bits 63:40 != 0
13  NEXT_ALIGN       LAST clear and NEXT bits 6:0 != 0
14  IN_BASE_RANGE    IN_BASE bits 63:40 != 0
15  IN_BASE_ALIGN    IN_BASE bits 3:0 != 0
16  KBASE_RANGE      KERNEL_BASE bits 63:40 != 0
17  KBASE_ALIGN      KERNEL_BASE bits 3:0 != 0
18  OUT_BASE_RANGE   OUT_BASE bits 63:40 != 0
19  OUT_BASE_ALIGN   OUT_BASE bits 3:0 != 0
20  IN_STRIDE_ALIGN  IN_GROUP_STRIDE bits 3:0 != 0
21  OUT_STRIDE_ALIGN OUT_GROUP_STRIDE bits 3:0 != 0
40  KBYTES_ZERO      V2: KERNEL_BYTES == 0
22  H_MAX            H > 512
23  W_MAX            W > 512
24  KH_MAX           KH > 7
25  KW_MAX           KW > 7
26  PAD_TOP          PAD_TOP >= KH
27  PAD_BOTTOM       PAD_BOTTOM >= KH
28  PAD_LEFT         PAD_LEFT >= KW
29  PAD_RIGHT        PAD_RIGHT >= KW
30  CLUSTER          K > C (C = slices: 8 front-camera, 2 driver-monitor)
31  NP_LANES         NP > M/K (M = MAC blocks: 128 or 32); with INT8 (V2)
                     NP > 2*M/K (each MAC block carries two output maps)
32  NP_NOUT          NP > NOUT
33  HCV_MIN          HCV < 1, or HCV < 2 with POOL set and POOL_CEIL clear
34  WCV_MIN          WCV < 1, or WCV < 2 with POOL set and POOL_CEIL clear
35  GROUPS           ceil(NIN/CPG) > 8
36  CAPACITY         ceil(NIN/K)*KH*KW > KB_WORDS (4,096 or 1,024)
37  IN_REGION        IN_BASE + NGRP*IN_GROUP_STRIDE > 2^40
38  KERNEL_REGION    V1: KERNEL_BASE + KBLOB > 2^40
41  KBYTES_REGION    V2: KERNEL_BASE + KERNEL_BYTES > 2^40
39  OUT_REGION       OUT_BASE + NPASS*OUT_GROUP_STRIDE > 2^40
=== ================ ======================================================

Region rules (37-39, 41). Each region is the byte range [base, base + size)
of one field group, and the rule fails when its end passes the 40-bit
address space, that is when base + size > 2^40 in exact integer arithmetic
(no wrap, no truncation of the sum or of the size). A region that ends
exactly at 2^40 (last byte 2^40 - 1) is valid; a size of zero (a stride of
zero) never fails. The bases are those of rules 14, 16 and 18 (below 2^40
once those rules passed); strides and sizes are unsigned.

* Input: NGRP = ceil(NIN/CPG) group streams of IN_GROUP_STRIDE bytes each
  (the group rule above), size NGRP*IN_GROUP_STRIDE.
* Kernel blob, VERSION 0x01: KBLOB = KBYTES(0) + ... + KBYTES(NPASS-1), the whole blob of
  the section Kernel blob (biases and weights of every pass, with their
  padding). With Q = NPASS - 1 and the last pass's map count
  NPL = NOUT - Q*NP (1..NP)::

    KBLOB = 16*(Q*ceil(NP/4) + ceil(NPL/4))
          + 16*NIN*KH*KW*(Q*ceil(NP/8) + ceil(NPL/8))

  which equals the sum above; KBLOB < 2^31 for every descriptor that passed
  rules 1-36.
* Kernel blob, VERSION 0x02 (rule 41): size KERNEL_BYTES (unsigned 32 bits),
  in every weight format. KBLOB is not checked for a VERSION 0x02
  descriptor; what the kernel loader does with a blob whose passes need more
  than KERNEL_BYTES is on the kernel memory page.
* Output: NPASS = ceil(NOUT/NP) pass streams of OUT_GROUP_STRIDE bytes each,
  size NPASS*OUT_GROUP_STRIDE (the output of pass p lies in
  [OUT_BASE + p*OUT_GROUP_STRIDE, OUT_BASE + (p+1)*OUT_GROUP_STRIDE), the
  output bound of the write DMA).

The region rules count the whole region, not only the bytes a stream
actually uses: a stream shorter than its stride still reserves its stride.
A failing region rule is a descriptor error like every other rule: status
LSN_ST_DESC_ERR written back, the DESC_ERR error event with the descriptor's
address, the chain ends, no unit is started.

Notes: CPG <= 128, NIN <= 1,024, NOUT <= 1,024, SHIFT <= 31 and
CLUSTER_LOG2 <= 3 hold by the field widths. The chain-head address is
aligned by construction (JOB_HEAD bits 6:0 do not exist). The rules are
evaluated by the RTL in the seven groups FETCH..CRC, NEXT_RANGE..
KBYTES_ZERO, H_MAX..NP_NOUT, HCV_MIN..WCV_MIN, GROUPS, CAPACITY,
IN_REGION..OUT_REGION; within a group the first failing rule in the order
of the table is reported. Only the status is visible at the ports; the RTL
keeps the number of the failing rule (column #) in the ``rule`` output of
``lsn_seq_valid`` (instance ``u_valid``) for waveforms and white-box tests.

Status codes
------------

====  ==================  ================================================  ================
code  name                meaning                                           write-back
====  ==================  ================================================  ================
0x00  LSN_ST_NONE         no layer has ended since reset                    -
0x01  LSN_ST_OK           layer completed                                   yes
0x02  LSN_ST_DESC_ERR     validation failed, layer not started              yes (not FETCH)
0x03  LSN_ST_FORMAT_ERR   input stream format error                         yes
0x04  LSN_ST_PM_OVERFLOW  one stripe does not fit the pixel memory          yes
0x05  LSN_ST_OUT_BOUND    output stream would pass its group stride         yes
0x06  LSN_ST_ABORTED      software abort                                    no
0x07  LSN_ST_FAULT        uncorrectable fault (ECC, parity, AXI, watchdog)  no
0x08  LSN_ST_DRAIN_TMO    a response never came after a flush               no
0x09  LSN_ST_KFORMAT_ERR  compressed kernel blob format error               yes
====  ==================  ================================================  ================

Codes 0x03-0x05 and 0x09 come from the units through the layer error event. Every
status other than OK ends the chain. LAST_STATUS, LAST_DESC and the three
totals of the registers page hold the values of the last layer that ended,
also when there was no write-back. A layer that ends before its start (a
descriptor error, or an abort while its descriptor is waited for or being
loaded) reports its own descriptor's address and zero totals, and its
LAYER_TAG once the sequencer has loaded it (zero for an abort while it is
waited for; for FETCH the tag as read); sequencer page, Events.

Worked example
--------------

A 3x3 layer with padding 1 on every border, 2x2 floor pooling and ReLU, valid
in both configurations: H = W = 64, NIN = 16, CPG = 16, NOUT = 32, NP = 16,
CLUSTER_LOG2 = 1 (K = 2), SHIFT = 8, LAYER_TAG = 0x0003, CRC_CHECK, LAST and
IRQ_ON_DONE set; IN_BASE = 0x10_0010_0000, IN_GROUP_STRIDE = 0x2_0000,
KERNEL_BASE = 0x00_0008_0000, OUT_BASE = 0x00_0020_0000,
OUT_GROUP_STRIDE = 0x1_0000, NEXT = 0.

Words (little-endian 32-bit, offset: value)::

  0x00: 00000000 00000000 0003002F 00014C53
  0x10: 00100000 00000010 00020000 00F0FC3F
  0x20: 0000000F 00111122 00080000 00000000
  0x30: 00200000 00000000 00010000 08103C1F
  0x40: 00000000 00000000 00000000 00000000
  0x50: 00000000 00000000 00000000 00000000
  0x60: 00000000 00000000 00000000 FD4EDD0F
  0x70: (written back)

Bytes 0x00-0x3F, byte 0 first (0x40-0x6B are zero, 0x6C-0x6F are
``0f dd 4e fd``)::

  00 00 00 00 00 00 00 00  2f 00 03 00 53 4c 01 00
  00 00 10 00 10 00 00 00  00 00 02 00 3f fc f0 00
  0f 00 00 00 22 11 11 00  00 00 08 00 00 00 00 00
  00 00 20 00 00 00 00 00  00 00 01 00 1f 3c 10 08

After an OK layer the block writes at 0x70: ``01 00 03 00`` (STATUS 0x00030001)
followed by OUT_BYTES, OUT_CRC and KERNEL_CRC.

Derived values: HCV = WCV = 64, HO = WO = NSTR = 32, KH*KW = 9,
NGRP = 1, CPGL = 16, SEGF = SEGL = 64, NPASS = 2. Pass 0: Np' = 16,
OSEG = 32, KOFF = 0, KBYTES = 64 + 16*9*32 = 4,672, output at 0x20_0000.
Pass 1: Np' = 16, OSEG = 32, KOFF = 4,672, KBYTES = 4,672, output at
0x21_0000. Capacity ceil(16/2)*9 = 72 words per bank. The blob is 9,344 bytes.

INT8 and compressed weights
---------------------------

These fields exist in a VERSION 0x02 descriptor only (architecture page,
section Next release).

* CTRL.INT8: pixels, weights and output pixels are signed 8-bit; the input
  and output streams are INT8 streams (stream format page, section INT8
  streams); biases stay int32 and the accumulation int32, modular. A MAC
  block carries two output maps, so NP may be up to 2*M/K (256 on
  front-camera with K = 1, 64 on driver-monitor); the bank capacity rule is
  unchanged (``ceil(NIN/K)*KH*KW`` bank words). A layer whose output
  another layer reads uses NP <= 128: the next layer reads each pass's
  stream as one group with CPG = NP, and CPG <= 128 in both modes.
* CTRL.WCOMP: the weights of each pass are stored compressed (below), in
  INT16 or INT8 layers.
* KERNEL_BYTES: the blob's size in bytes, not zero; the blob ends at or
  below 2^40 (rule 41).
* OUT_CFG NP-1 has 8 bits (17:10).

The layer bus carries ``LC_INT8`` = CTRL.INT8, ``LC_WCOMP`` = CTRL.WCOMP,
``LC_KBYTES`` = KERNEL_BYTES and the 8-bit ``LC_NP_M1``; in a VERSION 0x01
descriptor the first three are zero and ``LC_NP_M1`` bit 7 is zero.

INT8 kernel blob (dense), pass after pass as in section Kernel blob; pass p
starts at KOFF(p) = sum of KBYTES(q) for q < p. Within pass p:

* Biases: Np' int32 values as in INT16 layers, BBYTES(p) = ceil(Np'/4)*16.
* Weights: for each (c, ky, kx) (c outermost, kx fastest) a row of Np'
  weight bytes, map o' at byte o', padded with zero bytes to a multiple of
  16: RBYTES(p) = ceil(Np'/16)*16. Weight w[o][c][ky][kx] is at byte
  ``KOFF(p) + BBYTES(p) + ((c*KH + ky)*KW + kx)*RBYTES(p) + o'``. The byte
  pair (2j, 2j+1) of a row is the bank word of MAC block j of the pass (low
  byte: map 2j, high byte: map 2j+1).
* KBYTES(p) = ceil(Np'/4)*16 + NIN*KH*KW*ceil(Np'/16)*16.

Compressed kernel blob (WCOMP), per pass: the dense biases as above, then
the pass's dense weight sequence (its dense order and padding, INT16 words
or INT8 byte pairs) written in the stream format: 16-weight segments, each
a 16-bit map followed by its non-zero weights (16-bit words, or bytes two
per word in INT8 layers, with the pad-byte rule of INT8 streams). Each
pass's part ends padded with zero bytes to a multiple of 16 bytes; the
next pass's biases follow. The offset of a compressed pass depends on the
data: the kernel loader finds it (kernel memory page); the sequencer gives
each pass its dense size (sequencer page, Pass loop). KERNEL_CRC covers
the bytes read.

Example: an INT8 layer with NIN = 16, KH = KW = 3, NOUT = 40, NP = 32,
K = 1: NPASS = 2. Pass 0: Np' = 32, BBYTES = 128, RBYTES = 32,
KBYTES = 128 + 16*9*32 = 4,736. Pass 1: Np' = 8, BBYTES = 32, RBYTES = 16,
KBYTES = 32 + 16*9*16 = 2,336, KOFF = 4,736. The dense blob is 7,072
bytes, the KERNEL_BYTES of that layer.
