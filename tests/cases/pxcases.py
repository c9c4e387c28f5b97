"""Directed layer cases that stress the input side's pixel-FIFO boundary (the row FSMs'
pixel FIFOs, the merge and the pixel bus to the allocator; partitions page, Input side).

Registered in gen_case.py's CASES (each case function takes (rng, cfg) and returns its
layers, or (layers, bench, rules)); expected values come from lsn_case (NumPy, scipy,
zlib) and the SystemVerilog model, as for every case.
"""
import lsn_case as L


def case_px_backpressure(rng, cfg):
    # Back-pressure at the allocator from slow slices: a dense 7x7 layer with K = 1, so
    # every slice takes every pixel and spends up to kw = 7 cycles on it in each of the
    # kh = 7 stripes that use its row, against up to 4 pixels per cycle on the pixel bus
    # (IDP page, Throughput): the lane FIFOs fill, the allocator holds px_ready low and
    # the row FSMs' pixel FIFOs run out of credits. 32 output maps in one pass with WREADY
    # in a quarter of the bus cycles: 16x16x32 output words (8,192 plus segments) are more
    # than the output path buffers (about 1,455 words on front-camera, tests/cases
    # gen_case.py, cnt_write), so the column hand-off also waits on PRE's credits.
    lay = L.Layer(rng, 16, 16, 8, 32, 7, 7, (3, 3, 3, 3), np_=32, clog2=0, shift=None,
                  density=1.0, tag=0xB9)
    return [lay], {"p_wready": 25}, None


def _zero_rows_at_switch(fmap, cpg):
    """All-zero rows and column runs of single groups, placed where the row FSMs switch
    from one group to the next (IDP page, Fetch lanes and group switches): a group whose
    column takes fewer cycles than the next lane's refetch."""
    h, w, n = fmap.shape
    groups = L.ceil_div(n, cpg)

    def grp(g):
        return slice(g * cpg, min(n, (g + 1) * cpg))
    fmap[2:5, :, grp(1)] = 0                       # group 1 empty in three rows
    for g in range(groups):                        # every group but 1 empty in row 6
        if g != 1:
            fmap[6, :, grp(g)] = 0
    fmap[8, :, :] = 0                              # a whole zero row
    fmap[9:, 0:w // 2, grp(groups - 1)] = 0        # last group: zero columns, left half
    fmap[h - 1, :, grp(0)] = 0                     # first group empty in the last row
    for x in range(1, w, 3):                       # every third column: one group left
        keep = x % groups
        for g in range(groups):
            if g != keep:
                fmap[5, x, grp(g)] = 0
    return fmap


def case_px_grp_zero(rng, cfg):
    # Zero rows at the group switch: 48 input maps in three groups of 16, 3x3 with same
    # padding, 50% density, with all-zero rows and column runs of single groups
    # (_zero_rows_at_switch); the switch then lands on groups with nothing to send.
    lay = L.Layer(rng, 12, 12, 48, 16, 3, 3, (1, 1, 1, 1), cpg=16, shift=None, density=0.5,
                  tag=0x6A)
    lay.fmap = _zero_rows_at_switch(lay.fmap, 16)
    r = L.redistribute(48, 16, 3, 3, L.CONFIGS[cfg])
    lay.clog2, lay.np = r
    return [lay]


def case_px_grp8_zero(rng, cfg):
    # Eight groups of two maps (the most groups a layer has), 3x3, row pairs with 2x2
    # floor pooling (kh + 1 = 4 row FSMs), 30% density and the zero rows and column runs
    # of _zero_rows_at_switch: most columns of most groups are empty, so group switches
    # follow each other every few cycles. 15 rows without top and bottom padding give 13
    # convolution rows: floor pooling uses 12, so input row 14 is written but never
    # decoded (the IDP control is done before the unpacker).
    lay = L.Layer(rng, 15, 10, 16, 8, 3, 3, (0, 0, 1, 1), cpg=2, shift=None, pool=True,
                  density=0.3, tag=0x6B)
    lay.fmap = _zero_rows_at_switch(lay.fmap, 2)
    r = L.redistribute(16, 8, 3, 3, L.CONFIGS[cfg])
    lay.clog2, lay.np = r
    return [lay]


CASES = {
    "px_backpressure": case_px_backpressure,
    "px_grp_zero": case_px_grp_zero,
    "px_grp8_zero": case_px_grp8_zero,
}
