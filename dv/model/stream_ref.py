"""Reference model of the Lesath-NPU feature-map stream (pure NumPy).

Written from the stream-format page, not from the
RTL. It encodes a map into group word streams, decodes and checks them,
packs words into bytes and beats, lays the group streams out in memory, and
produces what the stream unpacker must write into the pixel-memory ring:
the line write sequence, the final ring image and the row-start table.

    m = np.zeros((H, W, NIN), dtype=np.int16)     # map [row][column][channel]
    lay = group_layout(NIN, cpg)                  # NGRP, CPGL, SEGF, SEGL
    streams = encode_groups(m, cpg)               # list of uint16 arrays
    mem = stream_memory(streams, stride)          # bytes, group g at g*stride
    back = decode_groups(streams, H, W, NIN, cpg) # equals m
    pm = pm_image(streams, H, W, NIN, cpg, ring_lines=32768)
    pm.writes        # [(line, words[8], row, grp, last_line_of_pair), ...]
    pm.starts        # {(row, grp): start line}
    pm.ring          # final ring image, uint16 [ring_lines][8]
    pm.wrapped       # the write pointer wrapped (input not resident)

INT8 streams (stream-format page, section INT8 streams): the same calls with
int8=True take an int8 map [H][W][NIN]; a segment with k bits set is followed
by ceil(k/2) list words, value j in byte j mod 2 of list word j >> 1 (low
byte first), the high byte of the last word zero when k is odd (a non-zero
pad byte raises FormatError('pad_byte', i) with i the list word's index; its
byte address is the word's address plus one).

    s8 = encode_groups(m8, cpg, int8=True)
    back = decode_groups(s8, H, W, NIN, cpg, int8=True)
    pm = pm_image(s8, H, W, NIN, cpg, ring_lines, int8=True)
"""

import numpy as np

SEG_PIX = 16  # pixels per segment
LINE_WORDS = 8  # words per pixel-memory line


class FormatError(Exception):
    """A stream format error: kind ('padding', 'past_stride') and word index."""

    def __init__(self, kind, word, grp=0):
        super().__init__(f"{kind} at word {word} of group {grp}")
        self.kind = kind
        self.word = word
        self.grp = grp

    def byte_addr(self, base, stride):
        """Byte address the unpacker reports with fmt_ev: the word's first byte, or
        for a non-zero pad byte of an INT8 list the pad byte (word address + 1)."""
        off = 1 if self.kind == "pad_byte" else 0
        return (base + self.grp * stride + 2 * self.word + off) % (1 << 40)


def segs_per_row(w, n):
    """Segments in one compressed row of w columns and n channels."""
    return (w * n + SEG_PIX - 1) // SEG_PIX


def group_layout(nin, cpg, w=None):
    """Channel groups of a map: dict NGRP, CPG, CPGL (and SEGF, SEGL with w).

    SEGF: segments per row of a full group (CPG channels, groups 0..NGRP-2);
    SEGL: of the last group (CPGL channels). With NGRP = 1 only SEGL is used.
    """
    ngrp = (nin + cpg - 1) // cpg
    cpgl = nin - (ngrp - 1) * cpg
    lay = {"NGRP": ngrp, "CPG": cpg, "CPGL": cpgl}
    if w is not None:
        lay["SEGF"] = segs_per_row(w, cpg)
        lay["SEGL"] = segs_per_row(w, cpgl)
    return lay


def group_channels(nin, cpg):
    """List of (first channel, channel count) per group."""
    lay = group_layout(nin, cpg)
    out = []
    for g in range(lay["NGRP"]):
        n = lay["CPGL"] if g == lay["NGRP"] - 1 else cpg
        out.append((g * cpg, n))
    return out


# ---------------------------------------------------------------- encode
def encode_row(row):
    """Encode one row, int16 array [W][N], into a list of 16-bit words."""
    row = np.asarray(row, dtype=np.int16)
    flat = row.reshape(-1)  # pixel index i = x*N + c
    nseg = (flat.size + SEG_PIX - 1) // SEG_PIX
    words = []
    for s in range(nseg):
        chunk = flat[s * SEG_PIX:(s + 1) * SEG_PIX]
        seg = 0
        vals = []
        for b, v in enumerate(chunk):
            if v != 0:
                seg |= 1 << b
                vals.append(int(v) & 0xFFFF)
        words.append(seg)
        words.extend(vals)
    return words


def encode_row_int8(row):
    """Encode one INT8 row, int8 array [W][N], into a list of 16-bit words: each
    segment, then its non-zero bytes two per word (value j in byte j mod 2 of
    list word j >> 1), the high byte of an odd count's last word zero."""
    row = np.asarray(row, dtype=np.int8)
    flat = row.reshape(-1)
    nseg = (flat.size + SEG_PIX - 1) // SEG_PIX
    words = []
    for s in range(nseg):
        chunk = flat[s * SEG_PIX:(s + 1) * SEG_PIX]
        seg = 0
        vals = []
        for b, v in enumerate(chunk):
            if v != 0:
                seg |= 1 << b
                vals.append(int(v) & 0xFF)
        words.append(seg)
        if len(vals) % 2:
            vals.append(0)  # pad byte
        for j in range(0, len(vals), 2):
            words.append(vals[j] | (vals[j + 1] << 8))
    return words


def seg_words(seg, int8=False):
    """Words of a segment including itself: 1 + k (INT16) or 1 + ceil(k/2) (INT8)."""
    k = bin(int(seg)).count("1")
    return 1 + ((k + 1) // 2 if int8 else k)


def encode_map(m, int8=False):
    """Encode a map int16 (or int8) [H][W][N] (one group) into a uint16 word array."""
    m = np.asarray(m, dtype=np.int8 if int8 else np.int16)
    enc = encode_row_int8 if int8 else encode_row
    words = []
    for y in range(m.shape[0]):
        words.extend(enc(m[y]))
    return np.array(words, dtype=np.uint16)


def encode_groups(m, cpg, int8=False):
    """Encode a map [H][W][NIN] into one word stream per channel group."""
    m = np.asarray(m, dtype=np.int8 if int8 else np.int16)
    return [encode_map(m[:, :, c0:c0 + n], int8)
            for (c0, n) in group_channels(m.shape[2], cpg)]


# ---------------------------------------------------------------- decode
def row_lengths(words, h, w, n, grp=0, int8=False):
    """Words of each of the h rows of a group stream; checks the format.

    Raises FormatError('padding', i) for a set padding bit in the last
    segment of a row (i = index of that segment),
    FormatError('past_stride', len(words)) when the stream ends before h
    rows are complete and, in an INT8 stream, FormatError('pad_byte', i) for a
    non-zero pad byte (i = index of the segment's last list word). Errors are
    raised in stream order (a segment's padding bits before its pad byte).
    """
    nseg = segs_per_row(w, n)
    valid_last = w * n - SEG_PIX * (nseg - 1)  # valid bits of the last segment
    pad_mask = (0xFFFF << valid_last) & 0xFFFF
    lens = []
    i = 0
    for _ in range(h):
        start = i
        for s in range(nseg):
            if i >= len(words):
                raise FormatError("past_stride", len(words), grp)
            seg = int(words[i])
            if s == nseg - 1 and (seg & pad_mask):
                raise FormatError("padding", i, grp)
            k = bin(seg).count("1")
            if int8 and k % 2:
                last = i + (k + 1) // 2
                if last < len(words) and int(words[last]) >> 8 & 0xFF:
                    raise FormatError("pad_byte", last, grp)
            i += seg_words(seg, int8)
        if i > len(words):
            raise FormatError("past_stride", len(words), grp)
        lens.append(i - start)
    return lens


def decode_map(words, h, w, n, grp=0, int8=False):
    """Decode one group stream into int16 (int8) [H][W][N]; checks the format."""
    row_lengths(words, h, w, n, grp, int8)
    out = np.zeros((h, w * n), dtype=np.int8 if int8 else np.int16)
    nseg = segs_per_row(w, n)
    i = 0
    for y in range(h):
        for s in range(nseg):
            seg = int(words[i])
            i += 1
            j = 0
            for b in range(SEG_PIX):
                if seg >> b & 1:
                    if int8:
                        byte = int(words[i + (j >> 1)]) >> (8 * (j & 1)) & 0xFF
                        out[y, s * SEG_PIX + b] = byte - 256 if byte & 0x80 else byte
                    else:
                        out[y, s * SEG_PIX + b] = np.int16(np.uint16(words[i]).view(np.int16))
                        i += 1
                    j += 1
            if int8:
                i += (j + 1) // 2
    return out.reshape(h, w, n)


def decode_groups(streams, h, w, nin, cpg, int8=False):
    """Decode group streams back into the map [H][W][NIN]."""
    parts = []
    for g, (c0, n) in enumerate(group_channels(nin, cpg)):
        parts.append(decode_map(streams[g], h, w, n, g, int8))
    return np.concatenate(parts, axis=2)


# ---------------------------------------------------------------- memory
def pack_bytes(words):
    """Words to bytes, little-endian (word k of a beat in bits 16k+15:16k)."""
    return np.asarray(words, dtype="<u2").tobytes()


def beats(words, beat_words, pad_to=None):
    """Words grouped into beats (list of lists); the last beat zero-padded.

    pad_to: total number of beats (the group's stride region), extra beats
    are zero.
    """
    words = [int(x) for x in words]
    nb = (len(words) + beat_words - 1) // beat_words
    if pad_to is not None:
        nb = max(nb, pad_to)
    words = words + [0] * (nb * beat_words - len(words))
    return [words[k * beat_words:(k + 1) * beat_words] for k in range(nb)]


def beat_int(beat):
    """A beat (list of words) as one integer: word k in bits 16k+15:16k."""
    v = 0
    for k, x in enumerate(beat):
        v |= (int(x) & 0xFFFF) << (16 * k)
    return v


def stream_memory(streams, stride):
    """Bytes of the group streams laid out at g*stride (relative to IN_BASE)."""
    if stride % 16:
        raise ValueError("stride must be a multiple of 16 bytes")
    mem = bytearray(stride * len(streams))
    for g, s in enumerate(streams):
        b = pack_bytes(s)
        if len(b) > stride:
            raise ValueError(f"group {g} stream of {len(b)} bytes passes the stride")
        mem[g * stride:g * stride + len(b)] = b
    return bytes(mem)


# ---------------------------------------------------------------- pixel memory
class PmImage:
    """What the unpacker writes: line sequence, row starts, final ring."""

    def __init__(self, ring_lines):
        self.ring_lines = ring_lines
        self.writes = []
        self.starts = {}
        self.ring = np.zeros((ring_lines, LINE_WORDS), dtype=np.uint16)
        self.wrapped = False
        self.lines_total = 0


def pm_image(streams, h, w, nin, cpg, ring_lines, int8=False):
    """Line-aligned pixel-memory image of a map given as group streams.

    Pairs (row, group) are written in the order row 0 group 0, row 0 group
    1, ..., row 1 group 0, ...; each pair starts on a new line, words are
    packed 8 per line in stream order (word k in bits 16k+15:16k), the last
    line is completed with zero words. The write pointer starts at line 0
    and wraps at ring_lines (the model ignores free space: it lists what is
    written, in order; the tail rule only delays writes). INT8 rows are
    stored unchanged, in the same layout.
    """
    chans = group_channels(nin, cpg)
    lens = [row_lengths(streams[g], h, w, n, g, int8) for g, (c0, n) in enumerate(chans)]
    offs = [np.concatenate([[0], np.cumsum(lg)]).astype(int) for lg in lens]
    pm = PmImage(ring_lines)
    wp = 0
    for y in range(h):
        for g in range(len(chans)):
            words = [int(x) for x in streams[g][offs[g][y]:offs[g][y + 1]]]
            pm.starts[(y, g)] = wp
            nl = (len(words) + LINE_WORDS - 1) // LINE_WORDS
            words += [0] * (nl * LINE_WORDS - len(words))
            for k in range(nl):
                line = words[k * LINE_WORDS:(k + 1) * LINE_WORDS]
                pm.writes.append((wp, line, y, g, k == nl - 1))
                pm.ring[wp] = line
                wp += 1
                pm.lines_total += 1
                if wp == ring_lines:
                    wp = 0
                    pm.wrapped = True
    return pm


def line_int(line):
    """A line (8 words) as a 128-bit integer: word k in bits 16k+15:16k."""
    return beat_int(line)


# ---------------------------------------------------------------- self check
def _self_check(seed=1):
    rng = np.random.default_rng(seed)
    for _ in range(50):
        h, w = int(rng.integers(1, 9)), int(rng.integers(1, 40))
        nin = int(rng.integers(1, 20))
        cpg = int(rng.integers(1, nin + 1))
        dens = rng.random()
        m = rng.integers(-3000, 3000, size=(h, w, nin)).astype(np.int16)
        m[rng.random((h, w, nin)) > dens] = 0
        st = encode_groups(m, cpg)
        assert np.array_equal(decode_groups(st, h, w, nin, cpg), m)
        pm = pm_image(st, h, w, nin, cpg, ring_lines=64)
        assert len(pm.starts) == h * len(st)
    # a set padding bit is caught
    m = np.zeros((1, 3, 1), dtype=np.int16)
    s = encode_map(m)
    s[0] |= 1 << 5
    try:
        decode_map(s, 1, 3, 1)
        raise AssertionError("padding not caught")
    except FormatError as e:
        assert e.kind == "padding" and e.word == 0
    # INT8: round trip, the stream-format page's Example 5, the pad byte
    for _ in range(50):
        h, w = int(rng.integers(1, 9)), int(rng.integers(1, 40))
        nin = int(rng.integers(1, 20))
        cpg = int(rng.integers(1, nin + 1))
        m8 = rng.integers(-128, 128, size=(h, w, nin)).astype(np.int8)
        m8[rng.random((h, w, nin)) > rng.random()] = 0
        st = encode_groups(m8, cpg, int8=True)
        assert np.array_equal(decode_groups(st, h, w, nin, cpg, int8=True), m8)
        pm = pm_image(st, h, w, nin, cpg, ring_lines=64, int8=True)
        assert len(pm.starts) == h * len(st)
    ex5 = np.zeros((1, 8, 4), dtype=np.int8)
    ex5[0, 5, 1], ex5[0, 6, 3], ex5[0, 7, 0] = 0x12, -2, 0x30
    s5 = encode_map(ex5, int8=True)
    assert [int(x) for x in s5] == [0x0000, 0x1820, 0xFE12, 0x0030]
    assert beat_int(beats(s5, 8)[0]) == 0x0000_0000_0000_0000_0030_FE12_1820_0000
    s5[3] |= 0x0100
    try:
        decode_map(s5, 1, 8, 4, int8=True)
        raise AssertionError("pad byte not caught")
    except FormatError as e:
        assert e.kind == "pad_byte" and e.word == 3 and e.byte_addr(0x1000, 0) == 0x1007


if __name__ == "__main__":
    _self_check()
    print("stream_ref self check passed")
