"""Kernel blob encoder and decoder of Lesath-NPU (compressed weights, WCOMP; dense
INT16 and INT8 for reference).

Written from the descriptor page (Kernel blob; Fields of the next release) and the
architecture page (section 15), independently of the RTL and of the SystemVerilog
reference model. Used by the Python golden path of the top-level cases and by the
unit tests of the kernel loader.

One pass of a layer (o' = 0..Np'-1 the pass-local map):

* biases: Np' int32, bias of map o' at byte 4*o', zero-padded to ceil(Np'/4)*16 bytes;
* dense weights: for each (c, ky, kx), c outermost, kx fastest, a row of RW weights,
  map o' at entry o', entries o' >= Np' zero (padding): INT16 RW = ceil(Np'/8)*8 int16
  words, INT8 RW = ceil(Np'/16)*16 bytes (byte pair (2j, 2j+1) is the bank word of MAC
  block j, low byte map 2j);
* WCOMP: the dense weight sequence of the pass (the rows above, padding included, in
  their order) cut into 16-weight segments, each a 16-bit map (bit b set: weight 16s+b
  is non-zero) followed at once by its non-zero weights in increasing bit order: INT16
  one word each; INT8 two per word, value k of the segment in byte k (low byte first),
  an odd count padding the last word's high byte with zero. A sequence whose length is
  not a multiple of 16 (INT16 with an odd number of 8-weight groups) ends in a segment
  whose unused high map bits are zero. The pass's part then ends zero-padded to a
  multiple of 16 bytes, and the next pass's biases follow.

Words are little-endian (word k of a 16-byte line in bytes 2k, 2k+1).
"""
import struct

import numpy as np


def ceil_div(a, b):
    return -(-a // b)


def row_weights(npp, int8):
    """RW: dense weights per (c, ky, kx) row of a pass with Np' maps."""
    return ceil_div(npp, 16) * 16 if int8 else ceil_div(npp, 8) * 8


def bias_bytes(bias):
    """The dense bias part of a pass: int32 little-endian, zero-padded to 16 bytes."""
    b = [int(v) for v in bias] + [0] * (ceil_div(len(bias), 4) * 4 - len(bias))
    return struct.pack("<%di" % len(b), *b)


def dense_sequence(w, int8, pad=None):
    """The dense weight sequence of a pass: w[o', c, ky, kx] (Np' x Nin x kh x kw).

    Returns a 1-D int64 array of Nin*kh*kw*RW signed weights in blob order. pad, when
    given, is an array of the same length whose entries replace the padding entries
    (maps >= Np'): the block reads and ignores them, tests use it to make them
    non-zero."""
    w = np.asarray(w, dtype=np.int64)
    npp, nin, kh, kw = w.shape
    rw = row_weights(npp, int8)
    seq = np.zeros((nin, kh, kw, rw), dtype=np.int64)
    if pad is not None:
        seq[...] = np.asarray(pad, dtype=np.int64).reshape(seq.shape)
        seq[..., :npp] = 0
    seq[..., :npp] = np.transpose(w, (1, 2, 3, 0))
    lo, hi = (-128, 127) if int8 else (-32768, 32767)
    assert seq.min(initial=0) >= lo and seq.max(initial=0) <= hi, "weight out of range"
    return seq.reshape(-1)


def dense_bytes(seq, int8):
    """Dense weight part: int16 words or bytes (INT8), in sequence order."""
    seq = np.asarray(seq, dtype=np.int64)
    return seq.astype("<i1" if int8 else "<i2").tobytes()


def compress_words(seq, int8):
    """The stream-format words (16-bit) of a weight sequence (WCOMP)."""
    seq = [int(v) for v in seq]
    words = []
    for s in range(0, len(seq), 16):
        seg = seq[s:s + 16]
        nz = [v for v in seg if v != 0]
        words.append(sum(1 << b for b, v in enumerate(seg) if v != 0))
        if int8:
            for k in range(0, len(nz), 2):
                lo = nz[k] & 0xFF
                hi = nz[k + 1] & 0xFF if k + 1 < len(nz) else 0
                words.append(lo | hi << 8)
        else:
            words += [v & 0xFFFF for v in nz]
    return words


def pad16(data):
    data = bytes(data)
    return data + bytes(ceil_div(len(data), 16) * 16 - len(data))


def words_to_bytes(words):
    return struct.pack("<%dH" % len(words), *words)


def compress_weights(dense, int8):
    """The WCOMP weight part of a pass from its dense weight part (bytes: int16
    little-endian words, or INT8 bytes, in blob order, padding included): the
    stream-format words, zero-padded to a multiple of 16 bytes."""
    dense = bytes(dense)
    seq = np.frombuffer(dense, dtype="<i1" if int8 else "<i2").astype(np.int64)
    return pad16(words_to_bytes(compress_words(seq, int8)))


def pass_part(bias, w, int8=False, wcomp=False, pad=None):
    """Bytes of one pass: biases, then the dense or compressed weights.

    bias: Np' int32; w: [Np', Nin, kh, kw]; pad: see dense_sequence. A WCOMP part is
    padded to a multiple of 16 bytes (a dense part always is one)."""
    seq = dense_sequence(w, int8, pad)
    if wcomp:
        body = pad16(words_to_bytes(compress_words(seq, int8)))
    else:
        body = dense_bytes(seq, int8)
    return bias_bytes(bias) + body


def layer_blob(bias, weights, np_, int8=False, wcomp=False, pads=None):
    """Whole-layer blob, pass after pass.

    bias: [NOUT]; weights: [NOUT, Nin, kh, kw]; np_: maps per pass (NP). pads: optional
    list of per-pass pad arrays (dense_sequence). Returns (blob bytes, list of pass
    offsets, list of pass byte counts)."""
    nout = len(bias)
    blob = bytearray()
    offs, sizes = [], []
    for p in range(ceil_div(nout, np_)):
        lo, hi = p * np_, min(nout, (p + 1) * np_)
        part = pass_part(bias[lo:hi], weights[lo:hi], int8, wcomp,
                         None if pads is None else pads[p])
        offs.append(len(blob))
        sizes.append(len(part))
        blob += part
    return bytes(blob), offs, sizes


def dense_pass_bytes(npp, nin, kh, kw, int8=False):
    """Bytes of a dense pass (descriptor page, KBYTES(p); INT8 rows of 16 bytes)."""
    rw = row_weights(npp, int8)
    return ceil_div(npp, 4) * 16 + nin * kh * kw * rw * (1 if int8 else 2)


# ---------------------------------------------------------------- decoder
class FormatError(Exception):
    """A compressed part that breaks the format; offset: byte offset of the word."""

    def __init__(self, kind, offset, msg):
        super().__init__("%s at byte %d: %s" % (kind, offset, msg))
        self.kind = kind
        self.offset = offset


def expand(data, start, n, int8):
    """Decode the compressed weight sequence of n weights at byte `start` of data.

    Returns (seq, end): the n signed weights and the byte offset just past the last word
    of the part (before its 16-byte padding). Raises FormatError with kind
      "PAD_BIT"  a map bit set past the n-th weight (the last segment of an INT16 pass
                 with an odd number of 8-weight groups),
      "PAD_BYTE" a non-zero high byte in the last value word of an INT8 segment with an
                 odd count,
      "END"      the part runs past the end of data.
    The offset of the error is the byte offset of the offending word in data."""
    seq = []
    pos = start

    def word():
        nonlocal pos
        if pos + 2 > len(data):
            raise FormatError("END", pos, "compressed weights run past the blob")
        v = data[pos] | data[pos + 1] << 8
        pos += 2
        return v

    while len(seq) < n:
        mpos = pos
        m = word()
        left = n - len(seq)
        if left < 16 and m >> left:
            raise FormatError("PAD_BIT", mpos, "map bit set past the last weight")
        cnt = bin(m).count("1")
        vals = []
        if int8:
            for k in range(ceil_div(cnt, 2)):
                vpos = pos
                v = word()
                vals.append(v & 0xFF)
                if 2 * k + 1 < cnt:
                    vals.append(v >> 8)
                elif v >> 8:
                    raise FormatError("PAD_BYTE", vpos, "non-zero pad byte")
            vals = [x - 256 if x >= 128 else x for x in vals]
        else:
            vals = [word() for _ in range(cnt)]
            vals = [x - 65536 if x >= 32768 else x for x in vals]
        it = iter(vals)
        for b in range(min(16, left)):
            seq.append(next(it) if m >> b & 1 else 0)
    return np.array(seq, dtype=np.int64), pos


def split_pass(data, start, npp, nin, kh, kw, int8=False, wcomp=False):
    """Decode one pass at byte `start`: (bias [Np'], w [Np', Nin, kh, kw], end offset of
    the pass part, 16-byte aligned). Raises FormatError for a bad compressed part."""
    nbb = ceil_div(npp, 4) * 16
    bias = np.frombuffer(bytes(data[start:start + 4 * npp]), dtype="<i4").astype(np.int64)
    rw = row_weights(npp, int8)
    n = nin * kh * kw * rw
    if wcomp:
        seq, end = expand(data, start + nbb, n, int8)
        end = start + nbb + ceil_div(end - start - nbb, 16) * 16
    else:
        esz = 1 if int8 else 2
        raw = bytes(data[start + nbb:start + nbb + n * esz])
        seq = np.frombuffer(raw, dtype="<i1" if int8 else "<i2").astype(np.int64)
        end = start + nbb + n * esz
    w = seq.reshape(nin, kh, kw, rw)[..., :npp]
    return bias, np.transpose(w, (3, 0, 1, 2)), end


def segment_count(npp, nin, kh, kw, int8=False):
    """Segments of the compressed weight part of a pass."""
    return ceil_div(nin * kh * kw * row_weights(npp, int8), 16)


def sparse_weights(rng, shape, density, int8=False, lo=None, hi=None):
    """Random weights with a given fraction of non-zero entries (exactly
    round(density * size) of them, at random places)."""
    size = int(np.prod(shape))
    if lo is None:
        lo, hi = (-128, 128) if int8 else (-32768, 32768)
    vals = rng.integers(lo, hi, size=size)
    vals[vals == 0] = 1
    nnz = int(round(density * size))
    keep = np.zeros(size, dtype=bool)
    keep[rng.permutation(size)[:nnz]] = True
    return np.where(keep, vals, 0).reshape(shape).astype(np.int64)


if __name__ == "__main__":
    # self-check: round trip of random passes in every format
    r = np.random.default_rng(7)
    for int8 in (False, True):
        for wc in (False, True):
            for _ in range(50):
                npp, nin, kh, kw = (int(r.integers(1, 40)), int(r.integers(1, 6)),
                                    int(r.integers(1, 4)), int(r.integers(1, 4)))
                w = sparse_weights(r, (npp, nin, kh, kw), float(r.random()), int8)
                b = r.integers(-2**31, 2**31, npp)
                part = pass_part(b, w, int8, wc)
                assert len(part) % 16 == 0
                if not wc:
                    assert len(part) == dense_pass_bytes(npp, nin, kh, kw, int8)
                bb, ww, end = split_pass(part, 0, npp, nin, kh, kw, int8, wc)
                assert end == len(part), (end, len(part))
                assert (bb == b).all() and (ww == w).all()
                if wc:
                    dense = dense_bytes(dense_sequence(w, int8), int8)
                    assert bias_bytes(b) + compress_weights(dense, int8) == part
    print("lsn_wcomp self-check passed")
