"""Reference model of the Lesath-NPU IDP manager output (pure NumPy).

Written from the IDP manager page and the interfaces page
(section lsn_idp), not from the RTL. For a map [H][W][N] (int16), the
channel grouping, the kernel height, the pads and the mode, it gives what
the pixel bus must carry in one pass:

    ref = idp_ref(m, cpg=128, kh=3, pad_top=1, pad_bottom=1, pad_right=1,
                  pool=False)
    ref.pixels    # sorted list of (stripe, col, row_r, chan, value)
    ref.markers   # ordered list of (stripe, col, eos): one per column
    ref.nstr      # stripes of the pass
    ref.rows      # per stripe: list of (r, y or None for padding)

Rules: stripe s covers input rows s-PAD_TOP+r (r = 0..kh-1), or in row-pair
mode 2s-PAD_TOP+r (r = 0..kh); rows outside 0..H-1 give nothing. Every
non-zero pixel (y, x, c) of a covered row leaves once per stripe, in column
x, as stripe row r and layer channel c. Columns 0..W-1+PAD_RIGHT of every
stripe each have one marker (px_eoc) in increasing order; the last one has
eos. Pixels of column x leave before the marker of x and after the marker of
x-1; within a column the order is free, so the test compares the multiset
of pixels per (stripe, column).

INT8 layers (int8=True; IDP manager page, INT8 values): the map holds int8
values and each pixel's value is the byte sign-extended to 16 bits, so the
expected pixels are the same (stripe, col, row_r, chan, value) with value in
-128..127; a value outside that range is an error of the caller.
"""

import numpy as np


def conv_rows(h, kh, pad_top, pad_bottom):
    """Output rows of the convolution: H + PT + PB - kh + 1."""
    return h + pad_top + pad_bottom - kh + 1


def stripes(h, kh, pad_top, pad_bottom, pool, pool_ceil=False):
    """Stripes per pass: conv rows, or stored rows (halved) with pooling."""
    hcv = conv_rows(h, kh, pad_top, pad_bottom)
    if not pool:
        return hcv
    return (hcv + 1) // 2 if pool_ceil else hcv // 2


def stripe_rows(s, h, kh, pad_top, pool):
    """[(r, y)] of stripe s; y is None for a padding row."""
    nrows = kh + 1 if pool else kh
    first = (2 * s if pool else s) - pad_top
    out = []
    for r in range(nrows):
        y = first + r
        out.append((r, y if 0 <= y < h else None))
    return out


def keep_and_bottom(s, h, kh, pad_top, pool):
    """(keep_row, stripe_bot_row) while stripe s is decoded."""
    nrows = kh + 1 if pool else kh
    first = (2 * s if pool else s) - pad_top
    return max(first, 0), min(first + nrows - 1, h - 1)


class IdpRef:
    """Expected pixel-bus content of one pass."""

    def __init__(self, pixels, markers, nstr, rows):
        self.pixels = pixels
        self.markers = markers
        self.nstr = nstr
        self.rows = rows

    def pixels_by_column(self):
        """{(stripe, col): sorted list of (row_r, chan, value)}."""
        out = {}
        for s, x, r, c, v in self.pixels:
            out.setdefault((s, x), []).append((r, c, v))
        for key in out:
            out[key].sort()
        return out


def idp_ref(m, cpg, kh, pad_top, pad_bottom, pad_right, pool, pool_ceil=False,
            nstr=None, int8=False):
    """Pixels and column markers of one pass over map m [H][W][N].

    cpg is the channel count of every group but the last (the layer's
    channel c = g*cpg + local channel is the map's channel index, so the
    grouping does not change the expected values; it is checked here).
    """
    m = np.asarray(m)
    if m.ndim != 3:
        raise ValueError("map must be [H][W][N]")
    h, w, n = m.shape
    if not 1 <= cpg <= 128:
        raise ValueError("cpg must be 1..128")
    ngrp = -(-n // cpg)
    if ngrp > 8:
        raise ValueError("at most 8 groups")
    if not 1 <= kh <= 7 or not 0 <= pad_top < kh or not 0 <= pad_bottom < kh:
        raise ValueError("kernel height 1..7, pads below it")
    if nstr is None:
        nstr = stripes(h, kh, pad_top, pad_bottom, pool, pool_ceil)
    if int8:
        if m.min(initial=0) < -128 or m.max(initial=0) > 127:
            raise ValueError("an INT8 map holds values -128..127")
        m16 = m.astype(np.int8).astype(np.int16)  # sign extension of each byte
    else:
        m16 = m.astype(np.int16)
    pixels = []
    markers = []
    rows = []
    last_col = w - 1 + pad_right
    for s in range(nstr):
        srows = stripe_rows(s, h, kh, pad_top, pool)
        rows.append(srows)
        for r, y in srows:
            if y is None:
                continue
            ys, cs = np.nonzero(m16[y])
            for x, c in zip(ys.tolist(), cs.tolist()):
                pixels.append((s, int(x), r, int(c), int(m16[y, x, c])))
        for x in range(last_col + 1):
            markers.append((s, x, x == last_col))
    pixels.sort()
    return IdpRef(pixels, markers, nstr, rows)


def random_map(rng, h, w, n, density):
    """Random int16 map with the given fraction of non-zero pixels."""
    vals = rng.integers(-32768, 32768, size=(h, w, n), dtype=np.int64)
    vals[vals == 0] = 1
    keep = rng.random((h, w, n)) < density
    return np.where(keep, vals, 0).astype(np.int16)


def _self_check(seed=1):
    rng = np.random.default_rng(seed)
    m = random_map(rng, 5, 4, 3, 0.5)
    ref = idp_ref(m, cpg=2, kh=3, pad_top=1, pad_bottom=1, pad_right=1,
                  pool=False)
    assert ref.nstr == 5
    assert len(ref.markers) == 5 * 5
    assert sum(1 for mk in ref.markers if mk[2]) == 5
    # every non-zero pixel appears once per stripe that covers its row
    nz = int(np.count_nonzero(m))
    cover = {y: 0 for y in range(5)}
    for srows in ref.rows:
        for _, y in srows:
            if y is not None:
                cover[y] += 1
    want = sum(cover[y] * int(np.count_nonzero(m[y])) for y in range(5))
    assert len(ref.pixels) == want and nz > 0
    pair = idp_ref(m, cpg=3, kh=3, pad_top=1, pad_bottom=1, pad_right=0,
                   pool=True)
    assert pair.nstr == 2 and [r for r, _ in pair.rows[0]] == [0, 1, 2, 3]
    assert pair.rows[0][0][1] is None and pair.rows[0][1][1] == 0
    assert keep_and_bottom(0, 5, 3, 1, True) == (0, 2)
    empty = idp_ref(np.zeros((2, 3, 1), np.int16), 1, 1, 0, 0, 0, False)
    assert empty.pixels == [] and len(empty.markers) == 6
    m8 = np.array([[[-128], [0], [127]], [[-1], [5], [0]]], dtype=np.int8)
    r8 = idp_ref(m8, 1, 1, 0, 0, 0, False, int8=True)
    assert [p[4] for p in r8.pixels] == [-128, 127, -1, 5]
    return True


if __name__ == "__main__":
    _self_check()
    print("idp_ref self-check passed")
