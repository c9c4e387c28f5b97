MAC array
=========

Unit 9 (``rtl/mac``): ``lsn_mac`` is one MAC block: a two-stage signed
16 x 16 multiplier, 2*kw 32-bit accumulators addressed by (output row,
slot), and the column-shift hand-off to PRE. 128 blocks (front-camera) or 32
(driver-monitor) sit in the slices, 16 per slice, each with its kernel bank
(kmem page), all fed by the slice's registered broadcast (ctrl page).
Reference: NullHop paper, section III-C (MAC blocks with 2 x kw accumulators;
completed leftmost accumulator entries shifted into the PRE buffer when the
pixel column advances).

Ports
-----

::

  input         clk, rst_n, flush
  input         in_mac             // a product this cycle
  input  [15:0] in_value           // pixel, signed
  input  [15:0] in_weight          // kernel weight, signed
  input         in_orow            // output row 0 or 1 of the pair
  input  [2:0]  in_slot            // accumulator slot 0..6 (0..kw-1)
  input         in_hand            // hand off slots (0,in_hand_slot), (1,in_hand_slot)
  input  [2:0]  in_hand_slot
  output        hand_valid         // from a flop
  output [63:0] hand_data          // {row 1, row 0}, int32 each, from flops

The block holds ``2*LSN_MAX_K`` = 14 accumulators; the controller uses slots
0..kw-1 of each row. All ``in_*`` are sampled every cycle (no handshake, no
back-pressure); the slice aligns ``in_weight`` with the other inputs.

Pipeline
--------

* M1 (registers ``_s1``): two partial products, ``a * b[15:8]`` (signed x
  signed, 24 bits) and ``a * b[7:0]`` (signed x unsigned, 24 bits); one
  multiplier stage each, in parallel.
* M2 (``_s2``): product = (hi << 8) + lo, one 32-bit add (exact: the product
  lies in -2^30 .. 2^30).
* M3 (accumulators, zero flags, hand-off registers): acc[orow][slot] = base +
  product, 32-bit modular; hand-off read of both rows of hand_slot.

Control bits (mac, orow, slot, hand, hand_slot) travel with the data through
``_s1`` and ``_s2``. Latency: ``in_*`` in cycle n; the accumulator holds the
sum at the end of n+2; ``hand_valid`` and ``hand_data`` are high/valid in
cycle n+3 (one cycle).

Accumulate and hand-off (M3)
----------------------------

Each accumulator has a *zero flag* (control state, reset to 1): the slot
holds nothing. The data registers have no reset.

* ``hand`` in M3 with slot h: ``hand_data = {acc1[h] or 0, acc0[h] or 0}``
  (0 where the zero flag is set), the value before this cycle's product;
  both zero flags of slot h are set.
* ``mac`` in M3 at (r, s): ``acc[r][s] = (zf[r][s] | (hand & h == s) ? 0 :
  acc[r][s]) + product`` and ``zf[r][s]`` is cleared (this wins over the
  hand-off set). So a product in the same broadcast cycle as the hand-off of
  its slot starts the next column from the product alone, and a product for
  another slot accumulates as usual.
* No forwarding is needed: M3 reads and writes the accumulators in the same
  stage, so a product of cycle n-1 is in the sum read by a hand-off of
  cycle n.
* ``flush`` (and reset) set all zero flags and clear the valid bits of
  ``_s1``, ``_s2`` and ``hand_valid``: no stale sum survives an abort and
  nothing relies on the accumulators' initial value.

Arithmetic: int16 x int16 is exact; the sum is int32 modulo 2^32 (the model
and PRE use the same modular sum, so the order of products does not matter).

Hazards
-------

* Hand-off versus same-slot product: handled in M3 as above. A product for
  a slot never arrives after the hand-off of the same column (the controller
  orders them; see the ctrl page).
* Row 1 products exist only in row-pair mode; row 1 of a hand-off in
  single-row mode is zero.

Errors
------

The MAC holds no memory: a wrong weight (uncorrectable ECC in the bank) is
reported by the bank, and safety answers with ``flush``.

How it is tested
----------------

Unit test (``dv/unit/mac``, from this page, independently of the RTL): random
products with random orow/slot and random hand-offs, including a hand-off
and a product to the same slot in one cycle, flush mid-stream, extreme
values (-32768 x -32768, overflow wrap); expected hand-off values from a
Python or SystemVerilog model of this page. The bound checker
``lsn_mac_chk`` checks slot ranges, the fixed hand-off latency and known
outputs.

INT8 mode (next release)
------------------------

Specified for the next release from architecture decisions (INT8, two
products per multiplier); not built: ``lsn_mac`` has no INT8 port yet.

* A layer mode bit (from the layer configuration bus) selects INT8. The
  broadcast pixel ``a`` is the sign-extended 8-bit pixel; the bank word
  ``b`` holds two signed 8-bit weights, ``b[7:0]`` for output map 2j and
  ``b[15:8]`` for map 2j+1 of MAC block j.
* M1 keeps its two partial products: ``a * b[15:8]`` (signed x signed) and
  ``a * b[7:0]``, taken as signed x signed in INT8 mode (signed x unsigned
  in INT16 mode). Each is exact in 16 bits in INT8 mode.
* M2 in INT8 mode does not add the halves: it sign-extends each to 32 bits,
  product 0 from the low half and product 1 from the high half.
* M3 accumulates product 0 into accumulator set 0 and product 1 into a
  second set of ``2*LSN_MAX_K`` accumulators with their own zero flags; the
  hand-off carries both sets' slot h (four int32 values). In INT16 mode the
  second set's flops hold still (enable low) and the hand-off of set 1 is
  zero.
* The stage budget is unchanged: one multiplier stage in M1, one 32-bit add
  in M2 (INT16) or none (INT8), one 32-bit add in M3.
