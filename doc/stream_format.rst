Feature-map stream format
=========================

This page gives the exact format of a feature map in system memory (the
Sparsity Map plus Non-Zero Value List of the NullHop paper, section III-A
and III-B-1) and how the stream unpacker lays it out in the pixel memory.
The Python reference ``dv/model/stream_ref.py`` is written from this page;
every example below was produced with it.

Terms
-----

* word: 16 bits. A segment (sparsity-map word) or a pixel value (int16).
* A map has H rows, W columns and N channels. Within a row the pixel index
  is ``i = x*N + c``: all channels of column 0, then all channels of
  column 1, and so on.
* Segment s of a row covers pixels ``16s .. 16s+15``; bit b set means pixel
  ``16s+b`` is non-zero.

Compressed row
--------------

* A row is ``S = ceil(N*W/16)`` segments. Each segment is followed at once
  by its non-zero values, in increasing bit order; a segment with k bits set
  is followed by exactly k values. An all-zero segment stands for 16 zero
  pixels and is followed directly by the next segment.
* The first word of every row is a segment (the row's segment 0).
* Where ``N*W`` is not a multiple of 16, the last segment has
  ``r = N*W - 16*(S-1)`` valid bits (bits r-1..0); its bits 15..r are
  padding and must be zero. A set padding bit is a format error
  (``LSN_ES_FORMAT``).
* A value word may be any 16-bit pattern except zero (a zero value is not
  stored; a stored zero value decodes as 0 and is legal but wasteful).
* Rows follow each other without a gap: the first segment of row y+1 is the
  word after the last value of row y. The stream of one group is its H rows,
  top row first; it has no header and no end marker.

Groups
------

A map of NIN channels is stored as ``NGRP = ceil(NIN/CPG)`` group streams.
Group g (``0 <= g < NGRP-1``) holds channels ``g*CPG .. g*CPG+CPG-1`` and has
``N = CPG``; the last group holds ``CPGL = NIN - (NGRP-1)*CPG`` channels.
Each group stream is a complete map of its own N channels in the format
above, so its rows have ``SEGF = ceil(CPG*W/16)`` (full group) or
``SEGL = ceil(CPGL*W/16)`` (last group) segments. With NGRP = 1 the only
group is the last group (N = CPGL = NIN, SEGL segments).

Memory layout
-------------

* Group g starts at byte ``IN_BASE + g*IN_GROUP_STRIDE`` (16-byte aligned;
  the stride is a multiple of 16 bytes). Words are little-endian; word k of
  a stream is at byte offset 2k. In a beat of ``BW`` words (8 on
  front-camera, 4 on driver-monitor) word j lies in bits ``16j+15:16j``.
* Rows are not aligned: a row may end in the middle of a beat, and the rest
  of that beat starts the next row of the same group.
* The stream of group g must end within its stride region
  ``[IN_BASE + g*IN_GROUP_STRIDE, IN_BASE + (g+1)*IN_GROUP_STRIDE)``. The
  unpacker reads the region beat by beat; when it needs a word past the last
  beat of the region before it has parsed H rows, that is a format error
  ("read past stride"; when it happens at a row boundary it is also called
  "map ends early"). Bytes after the H-th row, up to the end of the region,
  are ignored. A zero IN_GROUP_STRIDE is a valid descriptor (descriptor
  page, Region rules) whose regions are all empty: the first word needed,
  row 0 of group 0, is past its region, a read past stride at ``IN_BASE``
  (layer status LSN_ST_FORMAT_ERR, no fault).
* Error address: for a set padding bit, the byte address of that segment;
  for a read past the stride, the first byte after the group's region.

Pixel-memory layout
-------------------

The unpacker writes (row, group) pairs in the order row 0 group 0, row 0
group 1, ..., row 0 group NGRP-1, row 1 group 0, ... Each pair starts on a
new 128-bit line; its words are packed 8 per line in stream order, word k of
a line in bits ``16k+15:16k``; the last line of the pair is completed with
zero words. Lines follow each other in the ring of ``PM_LINES`` lines; the
ring starts at line 0 at every streamed ``pass_start`` and wraps from
``PM_LINES-1`` to 0. The input tracker holds the start line of each pair.

Example 1: a row with an all-zero segment
-----------------------------------------

H = 1, W = 8, N = 4 (32 pixels, 2 segments). Non-zero pixels: (x=5, c=1) =
0x0012 (pixel 21), (x=6, c=3) = -2 (pixel 27), (x=7, c=0) = 0x0300
(pixel 28). Pixels 0..15 are zero.

::

  word   0       1       2       3       4
  value  0x0000  0x1820  0x0012  0xFFFE  0x0300
  role   seg 0   seg 1   px 21   px 27   px 28
         (all zero, no values follow)

Front-camera beat 0 (128 bits, word 0 in bits 15:0), zero after the stream::

  0x0000_0000_0000_0300_FFFE_0012_1820_0000

Pixel memory: one line, ``{0x0000, 0x1820, 0x0012, 0xFFFE, 0x0300, 0, 0, 0}``
(word 0 first), start line of (0, 0) = 0.

Example 2: a padded last segment, a row ending mid-beat
-------------------------------------------------------

H = 2, W = 5, N = 4 (20 pixels, 2 segments; the last segment has 4 valid
bits, bits 15..4 are padding). Row 0: (0,0) = 7, (2,1) = 0x55, (4,3) = -1.
Row 1: (3,2) = 9.

::

  word   0       1       2       3       4       5       6       7
  value  0x0201  0x0007  0x0055  0x0008  0xFFFF  0x4000  0x0009  0x0000
  row    0       0       0       0       0       1       1       1
  role   seg 0   px 0    px 9    seg 1   px 19   seg 0   px 14   seg 1

Row 0 is 5 words, row 1 is 3 words. Setting any of bits 15..4 of word 3 or
word 7 is a padding error (address ``IN_BASE + 6`` or ``IN_BASE + 14``).
Front-camera: one beat,
``0x0000_0009_4000_FFFF_0008_0055_0007_0201``; row 1 starts at word 5 of
that beat. Driver-monitor: beat 0 = ``0x0008_0055_0007_0201``, beat 1 =
``0x0000_0009_4000_FFFF`` (row 0 ends at word 0 of beat 1).

Pixel memory::

  line 0  {0x0201, 0x0007, 0x0055, 0x0008, 0xFFFF, 0, 0, 0}   (row 0, start 0)
  line 1  {0x4000, 0x0009, 0x0000, 0, 0, 0, 0, 0}            (row 1, start 1)

Example 3: a two-group map
--------------------------

H = 2, W = 3, NIN = 6, CPG = 4: NGRP = 2, CPGL = 2, SEGF = SEGL = 1.
Group 0 (channels 0..3, 12 pixels per row, padding bits 15..12), group 1
(channels 4, 5, 6 pixels per row, padding bits 15..6). Non-zero pixels
(y, x, c) = value: (0,0,0)=1, (0,1,2)=2, (0,2,4)=3, (0,2,5)=4, (0,0,5)=10,
(1,0,1)=5, (1,1,3)=6, (1,1,4)=7, (1,2,0)=8, (1,2,3)=9.

::

  group 0: 0x0041 0x0001 0x0002 | 0x0982 0x0005 0x0006 0x0008 0x0009
           row 0 (3 words)        row 1 (5 words)
  group 1: 0x0032 0x000A 0x0003 0x0004 | 0x0004 0x0007
           row 0 (4 words)               row 1 (2 words)

Group 0, row 0, segment 0x0041: pixel 0 = (x0,c0) and pixel 6 = (x1,c2).
Group 1, row 0, segment 0x0032: local pixels 1 (x0,c5), 4 (x2,c4), 5 (x2,c5).

Memory, front-camera, IN_GROUP_STRIDE = 32 bytes::

  IN_BASE + 0x00  0x0009_0008_0006_0005_0982_0002_0001_0041   group 0, beat 0
  IN_BASE + 0x10  0 (rest of group 0's region)
  IN_BASE + 0x20  0x0000_0000_0007_0004_0004_0003_000A_0032   group 1, beat 0
  IN_BASE + 0x30  0

Pixel memory (pair order row 0 g0, row 0 g1, row 1 g0, row 1 g1)::

  line 0  {0x0041, 0x0001, 0x0002, 0, 0, 0, 0, 0}               (0, 0)
  line 1  {0x0032, 0x000A, 0x0003, 0x0004, 0, 0, 0, 0}         (0, 1)
  line 2  {0x0982, 0x0005, 0x0006, 0x0008, 0x0009, 0, 0, 0}    (1, 0)
  line 3  {0x0004, 0x0007, 0, 0, 0, 0, 0, 0}                   (1, 1)

Row starts: (0,0) = 0, (0,1) = 1, (1,0) = 2, (1,1) = 3. The unpacker reads
beat 0 of group 0, writes row 0 (words 0..2), keeps words 3..7 of that beat
for group 0, switches to group 1, writes its row 0 (words 0..3), keeps
words 4..7 of group 1's beat, switches back to group 0 and parses row 1 from
the kept words.

Example 4: a row longer than a line
-----------------------------------

H = 1, W = 6, N = 2 (12 pixels, 1 segment, padding bits 15..12); pixels
0..7 are 1..8, pixel 11 (x5, c1) = 11. The row is 10 words:
``0x08FF, 1, 2, 3, 4, 5, 6, 7, 8, 0x000B``. Pixel memory: line 0 =
``{0x08FF, 1, 2, 3, 4, 5, 6, 7}``, line 1 = ``{8, 0x000B, 0, 0, 0, 0, 0, 0}``.
Driver-monitor beats: ``0x0003_0002_0001_08FF``, ``0x0007_0006_0005_0004``,
``0x0000_0000_000B_0008``.

INT8 streams
------------

A layer whose descriptor sets CTRL.INT8 (descriptor page, section INT8 and
compressed weights) reads and writes its maps as INT8 streams. The stream
unpacker parses them and checks the pad bytes (unpacker page), the IDP row
FSMs take the values apart (IDP manager page) and PRE's encoder writes them
(PRE page).

* Segments, rows, groups, the pixel index ``i = x*N + c``, the padding bits
  of a row's last segment and the memory layout are exactly as above.
* A pixel value is a signed 8-bit integer. The value list of a segment with
  k bits set holds its k values as bytes, two per 16-bit word: value j of the
  segment is byte ``j mod 2`` of list word ``j >> 1`` (byte 0 is bits 7:0,
  the lower byte address), in increasing bit order as in INT16 streams.
* With k odd, the high byte of the last list word is a pad byte and is zero.
  A non-zero pad byte is a format error (``LSN_ES_FORMAT``); its error
  address is the byte address of the pad byte (the list word's address plus
  one). A value byte that is zero inside the list decodes as 0: legal but
  wasteful, as a stored zero value in an INT16 stream.
* A segment with k bits set is therefore ``1 + ceil(k/2)`` words; an
  all-zero segment is one word, followed directly by the next segment.
* The unpacker stores the words of an INT8 row in the pixel memory unchanged
  (same line layout as INT16 rows); the row FSMs take the bytes apart.

Example 5: an INT8 row
~~~~~~~~~~~~~~~~~~~~~~

The map of Example 1 with INT8 values: (x=5, c=1) = 0x12 (pixel 21),
(x=6, c=3) = -2 = 0xFE (pixel 27), (x=7, c=0) = 0x30 (pixel 28).

::

  word   0       1       2       3
  value  0x0000  0x1820  0xFE12  0x0030
  role   seg 0   seg 1   px 21 (low byte), px 27 (high byte)
                                 px 28 (low byte), pad byte 0x00

Setting the high byte of word 3 (byte address ``IN_BASE + 7``) is a pad-byte
error with address ``IN_BASE + 7``. Front-camera beat 0:
``0x0000_0000_0000_0000_0030_FE12_1820_0000``.
