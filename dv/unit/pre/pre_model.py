"""Expected values for the lsn_pre unit tests, written from the PRE page (rescale
arithmetic, pool state, encoder), the architecture page (sections 3 and 4) and
the stream-format page. Plain Python integers on NumPy arrays; it does not use
dv/model/pre_ref.py or tests/cases/lsn_case.py (those serve as second opinions
in gen_pre.py).

Shapes: partials[j, m, y, x] = lane j, pass-local map m, conv row y, conv
column x (int64 holding int32 values).

INT8 mode (the PRE page, section INT8 mode): saturation to [-128, 127], then
ReLU; G = ceil(Np'/16) unit groups per column row; INT8 segments (the value
with prefix p in byte p & 1 of word 1 + (p >> 1), a zero pad byte when the
count is odd).
"""
import numpy as np

MPS = 16
SEG = 16
I16_MIN = -32768
I16_MAX = 32767
I8_MIN = -128
I8_MAX = 127


def to_s32(v):
    """Signed value of the low 32 bits of an integer."""
    v = int(v) & 0xFFFFFFFF
    return v - (1 << 32) if v & 0x80000000 else v


def rescale_value(lanes, bias, shift, relu, int8=False):
    """One output value: modular cluster sum, modular bias add, exact rounding
    add, arithmetic shift, saturation (int16, or int8 in INT8 mode), ReLU
    (architecture page, section 4)."""
    a = 0
    for p in lanes:
        a = to_s32(a + int(p))
    a = to_s32(a + int(bias))
    t = a + (1 << (shift - 1)) if shift > 0 else a  # exact, 33 bits
    t >>= shift  # Python >> on int is floor (arithmetic)
    if int8:
        t = max(I8_MIN, min(I8_MAX, t))
    else:
        t = max(I16_MIN, min(I16_MAX, t))
    if relu:
        t = max(t, 0)
    return t


def conv_map(partials, bias, shift, relu, int8=False):
    """Rescaled conv map (Np, HCV, WCV) as int64."""
    k, n, h, w = partials.shape
    out = np.zeros((n, h, w), dtype=np.int64)
    for m in range(n):
        for y in range(h):
            for x in range(w):
                out[m, y, x] = rescale_value(partials[:, m, y, x], bias[m], shift, relu, int8)
    return out


def stored_dims(hcv, wcv, pool, ceil):
    if not pool:
        return hcv, wcv
    if ceil:
        return (hcv + 1) // 2, (wcv + 1) // 2
    return hcv // 2, wcv // 2


def stored_map(conv, pool, ceil):
    """Stored map (Np, HO, WO): with pool, the maximum over the window values
    that exist (rows 2y, 2y+1 and columns 2x, 2x+1 inside the conv map)."""
    n, h, w = conv.shape
    ho, wo = stored_dims(h, w, pool, ceil)
    if not pool:
        return conv.copy()
    out = np.zeros((n, ho, wo), dtype=np.int64)
    for m in range(n):
        for y in range(ho):
            for x in range(wo):
                vals = [conv[m, yy, xx] for yy in (2 * y, 2 * y + 1)
                        for xx in (2 * x, 2 * x + 1) if yy < h and xx < w]
                out[m, y, x] = max(vals)
    return out


def encode(stored, int8=False):
    """Stream words of a stored map: row by row, pixel i = x*Np + m, segments
    of 16 pixels, each mask followed by its non-zero values in bit order
    (INT8: the bytes two per word, low byte first, zero pad byte)."""
    n, ho, wo = stored.shape
    words = []
    for y in range(ho):
        pix = [int(stored[m, y, x]) for x in range(wo) for m in range(n)]
        nseg = (len(pix) + SEG - 1) // SEG
        pix += [0] * (nseg * SEG - len(pix))
        for s in range(nseg):
            seg = pix[SEG * s:SEG * s + SEG]
            mask = 0
            for b, v in enumerate(seg):
                if v != 0:
                    mask |= 1 << b
            words.append(mask)
            nz = [v for v in seg if v != 0]
            if int8:
                for p in range(0, len(nz), 2):
                    hi = nz[p + 1] & 0xFF if p + 1 < len(nz) else 0
                    words.append((nz[p] & 0xFF) | hi << 8)
            else:
                words.extend(v & 0xFFFF for v in nz)
    return words


def units(np_, hcv, wcv, ho, wo, nstr, pool):
    """Units PRE issues, in order: (stripe, column, group q, row r). Columns
    that feed no stored pixel (stripe > HO-1, the dropped odd right column)
    issue none. In INT8 mode q is the unit group g (G = ceil(Np'/16) as
    well), so the list is the same in both modes."""
    q_n = (np_ + MPS - 1) // MPS
    out = []
    for s in range(nstr):
        for x in range(wcv):
            if s > ho - 1 or (pool and x >= 2 * wo):
                continue
            rows = 2 if (pool and 2 * s + 1 < hcv) else 1
            for q in range(q_n):
                for r in range(rows):
                    out.append((s, x, q, r))
    return out


def parity_events(np_, hcv, wcv, ho, wo, nstr, pool, bad):
    """Expected par_addr sequence: one event per unit whose valid maps hold a
    bad entry, address = lowest bad entry of the unit (INT8: the unit of
    group g checks entries 16g .. 16g+15 below Np', as in INT16 mode)."""
    ev = []
    for (_, _, q, _) in units(np_, hcv, wcv, ho, wo, nstr, pool):
        hit = [m for m in range(MPS * q, min(MPS * q + MPS, np_)) if m in bad]
        if hit:
            ev.append(min(hit))
    return ev
