Pixel allocator, controllers and slice
======================================

Unit 8 (``rtl/ctrl``): ``lsn_alloc`` routes the pixel bus of the IDP manager
into K lane FIFOs; each slice has one ``lsn_ctrl`` that iterates the valid
kernel taps of its lane's head entry and broadcasts one product per cycle to
its 16 MAC blocks. The slice itself, one controller with its 16 kernel banks
(kmem page) and MAC blocks (mac page), is ``lsn_part_slice`` (partitions
page): one slice-controller partition ``lsn_part_sctl`` (lsn_ctrl, the lane
receiver, the slice clock gate) and eight MAC-group partitions
``lsn_part_macgrp`` of two MAC blocks with their kernel banks. Reference:
NullHop paper, section III-C (controllers broadcasting a coordinate to the
kernel banks, boundary-aware skipping of taps, accumulator shift into the PRE
buffer when the pixel column advances, clustering).

Terms and mapping
-----------------

K = 2^L lanes, L = ``LC_CLOG2``, K <= C. Slice s is in lane j = s & (K-1) and
is the q-th slice of that lane, q = s >> L. MAC block i of slice s computes
pass-local output map m = 16q + i from the channels c with c & (K-1) = j.
In INT8 mode (layer bus ``LC_INT8``) MAC block i holds the two maps 2m and
2m+1 (m = 16q + i; mac page), so a slice of a lane holds 32 maps and the
blocks of a lane count ceil(Np'/2). Slice s is *assigned* in a pass when
16q <= ``PC_NP_M1`` (INT16) or 16q <= ``PC_NP_M1`` >> 1, i.e. 32q <=
``PC_NP_M1`` (INT8); Np' is at most 2*M/K in INT8 mode (8-bit
``PC_NP_M1``). The rule is
lsn_ctrl's alone; nothing outside the controller repeats it. An assigned
slice computes every entry of its lane. An unassigned slice *discards* them:
its ``sl_pop`` is high in every cycle its head is valid (one entry per cycle;
not in a ``flush`` cycle), and a discarded entry gives no broadcast, no MAC
activity, no product, no hand-off and no parity event. A discard changes no
register of the controller, so an unassigned slice stays clock-gated while it
discards (``slice_active`` has no discard term). The slice of lane j with
q = 0 (slice j) is the lane's *lead*; it is assigned in every pass (16*0 <=
``PC_NP_M1`` always). With lsn_alloc's shared head the lead's ``sl_pop``
pops the lane FIFO and the other slices' pops are ignored. All assigned
slices of a lane see the same head, the same ``kl_pass_done`` and the same
``credit_ret`` cycles (PRE returns the credit of a column to every active
slice in one cycle, pre page), so they run in lockstep. In the block each
slice has its own copy of the lane (partitions page, Lane links), and the
discard is what returns an unassigned slice's lane credits.

lsn_alloc
---------

Ports (``#(FIFO_DEPTH = 32)``, a multiple of 4, >= 16): ``clk, rst_n, flush``,
``layer_cfg``; pixel bus ``px_valid, px_ready, px_pix[4], px_value[64],
px_chan[40], px_row[12], px_col[10], px_eoc, px_eos`` (interfaces page,
lsn_idp); ``sl_valid[C], sl_pop[C], sl_entry[C*PXE_W]``; ``alloc_idle``.

* Stage A1: ``lsn_skid_buf`` (132 bits) registers the bundle; ``px_ready`` is
  its ``in_ready`` (from a flop).
* Stage A2 (skid output): the bundle is written when every lane FIFO can take
  four entries. Each lane FIFO is four ``lsn_sync_fifo`` of FIFO_DEPTH/4
  entries (*banks*) with a 2-bit write pointer ``wp`` and a 2-bit read pointer
  ``rp``: entry n of a lane goes to bank (wp + n) & 3, the head is bank rp.
  The bundle fires when all 4*C banks have ``wr_ready``; one fire writes at
  most one entry per bank.
* Lane j (j < K) takes, in slot order, every pixel k with ``px_pix[k]`` and
  chan & (K-1) = j, as an entry ``is_pix = 1, eoc = eos = 0``, col, row,
  chan, value. If the bundle has ``px_eoc``: when lane j took at least one
  pixel its last one carries ``eoc`` (and ``eos`` = ``px_eos``); otherwise
  lane j gets one marker entry ``is_pix = 0, eoc = 1, eos = px_eos``, col,
  with row, chan and value zero. Lanes j >= K take nothing. So every lane
  sees every column end in order, and at most 4 entries per lane per bundle.
* Read side: lane j presents bank rp's head; ``sl_valid[s]`` and
  ``sl_entry[s]`` are those of lane s & (K-1); lane j pops (rp += 1) when
  ``sl_pop[j]`` (its lead) is high and the lane is valid.
* Latency: ``px`` handshake in cycle n, entry visible on ``sl_valid`` from
  n+2. Throughput: one bundle per cycle while no bank is full.
* ``flush`` clears the skid buffer and every bank (``clr``) and both
  pointers. ``alloc_idle`` = skid empty and every bank empty.
* K must not change while an entry is stored (seq changes ``layer_cfg`` only
  between layers, when every lane is empty).

lsn_ctrl
--------

Ports: ``clk, rst_n``; ``slice_idx[LSN_C_W]`` (the slice index, an input
tied to a constant at the instance, so that every slice controller is one
module); ``flush, layer_cfg, pass_cfg, layer_start, pass_start``; lane head
``sl_valid, sl_pop, sl_entry[PXE_W]``;
broadcast ``bc_mac, bc_kaddr[KB_AW], bc_value[16], bc_orow, bc_slot[3],
bc_hand, bc_hand_slot[3]`` (all from flops); ``credit_ret, kl_pass_done``;
``ctrl_idle, slice_active, stall_barrier``; ``par_ev, par_addr[40],
inj_par, inj_par_done``.

Layer fields used: ``KH_M1, KW_M1, PADL, WCV_M1, HCV_M1, POOL, CLOG2, KHKW``;
pass field ``NP_M1``; ``INT8`` for the assignment. q = ``slice_idx`` >>
CLOG2 is the slice's number within its lane; slice 0 (q = 0) is assigned in
every pass, as it holds map 0. ``pass_start`` registers *assigned* (16q <=
NP_M1, INT8: 16q <= NP_M1 >> 1),
sets the ring pointer to PAD_LEFT and the stripe counter to 0;
``layer_start`` and ``flush`` clear *assigned*. So from ``layer_start`` or
``flush`` until the next ``pass_start`` every controller discards what its
head shows (an entry of a flushed pass is also removed by the boundary clear
windows, partitions page); a pass's entries reach the head only after that
pass's ``pass_start``.

Pipeline (one entry per stage, valid bit per stage, stall from the iterator
back to the pop; no bubble while entries arrive):

======  ==================================================================
stage   work in 2.0 ns
======  ==================================================================
pop     assigned: ``sl_pop = sl_valid & S1-free & !flush``, the entry goes
        into S1. Unassigned: ``sl_pop = sl_valid & !flush`` (discard), S1
        is not loaded
S1      cq = chan >> L (4-way mux); cbase = cq * KHKW (10 x 6 multiply, one
        multiplier stage); xp = col + PAD_LEFT; kyw0 = r*kw, kyw1 = (r-1)*kw
        (3 x 3); row flags: v0 = !POOL | r <= kh-1, v1r = POOL & r >= 1
S2      rb0 = cbase + kyw0, rb1 = cbase + kyw1 (16-bit adds); kx_hi =
        min(kw-1, xp); d = xp - (WCV-1), kx_lo = max(0, d); slot_lo =
        (bs - kx_lo) mod kw from the ring pointer bs; hand_ok = eoc &
        kw-1 <= xp <= WCV-1 + kw-1; hand_slot = bs + 1 mod kw; v1 = v1r &
        2s+1 <= HCV-1 (s = stripe counter); taps = is_pix & (v0 | v1) &
        kx_lo <= kx_hi
IT      iterator, one tap per cycle; kaddr = rb[orow] + kx (one add); the
        broadcast registers take the tap
======  ==================================================================

S1-free, S2-free and IT-free are "stage empty or its entry moves on this
cycle", so the stall chain is combinational from the IT state back to
``sl_pop``. Latency with no stall: pop in cycle n, first broadcast of that
entry visible in n+4.

Ring pointer bs (the slot of output column x + PAD_LEFT, i.e. (x+PAD_LEFT)
mod kw, for the entry in S2) advances by one with wrap at kw-1 when an entry
with ``eoc`` leaves S2, and returns to PAD_LEFT when that entry has ``eos``.
The stripe counter s (kept as 2s+1) counts ``eos`` entries leaving S2.

Tap iteration (IT). An entry loads with orow = v0 ? 0 : 1, kx = kx_lo, slot
= slot_lo. ``can_go = kl_pass_done & (!hp | credits != 0)`` (hp = hand-off
pending). Each cycle with ``can_go`` and taps: the tap (kaddr, value, orow,
slot) is broadcast; then kx += 1 and slot -= 1 (wrap to kw-1), or at kx_hi
with orow 0 and v1: orow = 1, kx = kx_lo, slot = slot_lo. The last tap is
kx = kx_hi with orow 1 or !v1. An entry without taps (marker, or no valid
output row) takes one cycle with ``can_go`` and broadcasts no product.

Taps per entry: single-row mode ky = r, orow 0, kx over kx_lo..kx_hi (every
xo = x + PAD_LEFT - kx in 0..WCV-1). Row-pair mode: orow 0 with ky = r if
r <= kh-1, then orow 1 with ky = r-1 if r >= 1 and 2s+1 <= HCV-1, same kx
range. Kernel address (c >> L)*kh*kw + ky*kw + kx. Slot xo mod kw.

Column hand-off. When an entry with ``eoc`` and hand_ok completes, hp is set
with hand_slot (the slot of xo = x + PAD_LEFT - (kw-1)). In the next cycle
with ``can_go``, ``bc_hand``/``bc_hand_slot`` go out in the same broadcast
cycle as that cycle's product (the first tap of the next entry) or alone if
no tap is ready, and one credit is taken. Without a credit nothing is
broadcast (``stall_barrier`` high) until ``credit_ret``. Credits: 4 after
reset, ``flush`` and ``pass_start``, -1 per hand-off, +1 per ``credit_ret``
(a ``credit_ret`` in a cycle with 0 credits is usable from the next cycle).
Every stripe hands off exactly WCV columns, xo = 0..WCV-1 in order.

Worked 3x3 example (kw = 3, PAD_LEFT = 1, W = 4, PAD_RIGHT = 1, WCV = 4,
single row; one pixel per column with row r, channel c, lane 0, K = 1;
A = c*9 + 3r):

====  ===  ==========  ==========  =============  ======================
x     bs   kx range    kaddr       slots          hand-off after column
====  ===  ==========  ==========  =============  ======================
0     1    0..1        A, A+1      1, 0           none (xo = -1)
1     2    0..2        A..A+2      2, 1, 0        xo 0, slot 0
2     0    0..2        A..A+2      0, 2, 1        xo 1, slot 1
3     1    1..2        A+1, A+2    0, 2           xo 2, slot 2
4     2    marker      --          --             xo 3, slot 0
====  ===  ==========  ==========  =============  ======================

Hazards. (1) A hand-off and a product of the next column for the same slot
share a broadcast cycle: the MAC hands off the old sum and starts the slot
from the product (mac page); a later product cannot overtake a hand-off and
an earlier one cannot follow it, because the hand-off leaves before any tap
of the next entry and after every tap of its own column. (2) No product
before ``kl_pass_done``: the kernel banks are written only before it.
(3) Credits bound PRE's four column buffers per slice.

Parity. One parity bit is stored over the controller's control registers
(stage valid bits, IT control fields and iterator, ring pointer, stripe
counter, hp and its slot, credits, *assigned*, broadcast control outputs;
not the value and address datapath). Every clocked cycle the XOR of the
registers is compared with the stored bit; a mismatch gives ``par_ev`` (one
cycle, registered) with ``par_addr`` = ``slice_idx``. ``inj_par`` high flips the
stored bit once (``inj_par_done`` one cycle); the next injection needs
``inj_par`` low for one clocked cycle first. The controller does not stop on
a parity error: safety answers with ``flush``.

``ctrl_idle`` = no stage valid, no hand-off pending, no broadcast output
high. ``slice_active`` (gate enable, combinational from flops and inputs)
= ``flush | layer_start | pass_start | credit_ret | (assigned & sl_valid) |``
any stage valid ``| hp |`` broadcast high ``| par_ev | inj_par_done |
(inj_par != consumed flag)``. The controller is correct on a free clock and
on the gated slice clock alike: with ``slice_active`` low no register
changes. A discard needs no clock edge: the unassigned ``sl_pop`` is
combinational from *assigned* (a register) and ``sl_valid``, and pops the
lane FIFO (lsn_alloc's, or the slice's lane receiver in the block), which
runs on the free clock.

The slice (lsn_part_slice)
--------------------------

The ports, the partition cut and the boundary latencies are the partitions
page's (sections Slice: controller and MAC groups, Lane links,
Kernel-write bus). Seen from the controller:

Timing from the controller's broadcast registers (cycle t0): t1 each MAC
group's copy registers of the broadcast drive its two kernel-bank reads
(``rd_en`` = copy of ``bc_mac`` & block used); the weight is valid in t3;
value, orow, slot, hand and hand_slot go through two more registers and meet
it at the MAC input in t3; the product accumulates at the end of t5;
``hand_valid``/``hand_data`` are visible in t6 (``LSN_HAND_W`` = 128 bits
per block, set 0 in the low 64: {row 1, row 0}). Block i is *used* when
16q + i <= NP_M1 (in INT8 mode 16q + i <= NP_M1 >> 1; registered at
``pass_start``); an unused block neither reads its bank (never written in
the pass: its ECC would fault) nor accumulates, and hands off zeros.

Kernel writes: each MAC group registers the beats of its slice (t+1) and
writes the banks whose byte enable is set in t+1; the banks never read and
write in one cycle (``kl_pass_done`` precedes any read).

Clock gates: the controller's (``slice_active``, reset, ``cg_disable``) and
one per MAC group (partitions page); ``scan_mode`` forces them on.

Errors: each MAC group registers the OR of its banks' events with {block,
word} of its lowest reporting block; the slice controller ORs the groups
and registers ``km_ce_ev``/``km_ue_ev`` with ``km_err_addr`` = {block
index within the slice, word address} of the lowest reporting block; the
host side adds the slice index (and gives ``par_addr`` = the slice index).
``mbist_rdata`` is the slice controller's register of the OR of the 16
banks' raw read data; bank i has ``MB_ID = LSN_MB_ID_KB + 16*slice + i``.

Parameters and file lists
-------------------------

The configuration buses and the entry are ports of width ``LCW``, ``PCW``
and ``EW`` (defaults 374, 137, 42), checked at elaboration against
``LC_W``, ``PC_W`` and ``PXE_W`` of ``lsn_defs.vh`` (the localparams are
not visible in a port list). ``rtl/ctrl/ctrl.f`` lists the two modules;
the slice's wrappers are in ``rtl/top/top.f`` (with ``rtl/kmem/kmem.f``,
``rtl/mac/mac.f`` and the boundary cells of ``rtl/top/bnd.f``).

Reference model
---------------

``dv/model/ctrl_ref.py`` (numpy, written from this page, not from the RTL):
``idp_bundles`` (pixel bus of a stripe), ``alloc_lanes`` (lane entries;
``pack_entry`` gives the PXE word), ``ctrl_stream`` (product stream,
hand-off stream and the ideal stall-free broadcast cycles of one
controller), ``slice_psums`` (the 16 x {row 0, row 1} hand-off values per
output column) and ``direct_psums`` (the same by direct correlation).
Compare the product and hand-off streams in order; with stalls (credits,
FIFO empty, ``kl_pass_done``) only the cycle alignment changes: a hand-off
leaves with or before the first product of the next entry.
``python3 dv/model/ctrl_ref.py`` runs the model's self-check.

How it is tested
----------------

Unit tests (written from this page, independently of the RTL, ``dv/unit/ctrl``):
the slice-array bench ``tb_ctrl_array`` runs the block's own composition of
units 7, 8 and 9: ``lsn_kmem_loader``, ``lsn_alloc`` with the lane sender
``lsn_bnd_lane_tx`` and C ``lsn_part_slice`` (each with its lane receiver,
controller and eight MAC groups), with the boundary latencies of the
partitions page around them: the kernel-write bus and ``kl_pass_done``
through one copy register per slice (as ``lsn_part_kload``'s), ``credit_ret``
from the bench's PRE model with no stage (as ``lsn_part_pred``'s credit
flops), the slice index put in front of the kernel-bank event address and
used as the parity address (as the host side does). Random bundles, random
K, every kernel size, pads, pool on/off, random credit return and
``kl_pass_done`` delay; ``hand_data`` (set 0 of every block) compared with
the model's partial sums and the product counts with the model's;
parity and kernel-bank ECC injection; flush and reset under
traffic. Bound checkers ``lsn_alloc_chk`` (no bank overflow, column order,
a non-lead slice pops with its lead or, once it has popped alone, every
valid head), ``lsn_ctrl_chk`` (credits 0..4, no product before
``kl_pass_done``, WCV hand-offs per stripe, slot ranges; an unassigned
controller pops every valid head outside ``flush``, holds no entry and
broadcasts nothing) run in every test.
