MAC array
=========

Unit 9 (``rtl/mac``): ``lsn_mac`` is one MAC block: a two-stage signed
16 x 16 multiplier, two sets of 2*kw 32-bit accumulators addressed by
(output row, slot), and the column-shift hand-off to PRE. In INT16 mode the
block computes one output map (set 0); in INT8 mode (architecture decision:
INT8 with two products per multiplier) it multiplies the broadcast pixel by
the two weights of one kernel-bank word with the same multiplier, whose two
16 x 8 partial-product halves become the two products, and computes two
output maps (sets 0 and 1). A zero bank word keeps the multiplier's
operands still (operand isolation, architecture decision: compressed
sparse weights). 128 blocks (front-camera) or 32 (driver-monitor) sit in
the slices, 16 per slice, each with its kernel bank (kmem page), all fed by
the slice's registered broadcast (ctrl page).
Reference: NullHop paper, section III-C (MAC blocks with 2 x kw accumulators;
completed leftmost accumulator entries shifted into the PRE buffer when the
pixel column advances).

Ports
-----

::

  input          clk, rst_n, flush
  input          in_int8          // layer mode: INT8 (stable through the layer)
  input          in_mac           // a product this cycle
  input  [15:0]  in_value         // pixel, signed (INT8: the sign-extended 8-bit pixel)
  input  [15:0]  in_weight        // bank word: INT16 one signed weight; INT8
                                  // {weight of map 2j+1 [15:8], weight of map 2j [7:0]}
  input          in_wnz           // the bank word's codeword is not all-zero
                                  // (low only for a zero word; the bank's rd_nz)
  input          in_orow          // output row 0 or 1 of the pair
  input  [2:0]   in_slot          // accumulator slot 0..6 (0..kw-1)
  input          in_hand          // hand off slots (0,in_hand_slot), (1,in_hand_slot)
  input  [2:0]   in_hand_slot
  output         hand_valid       // from a flop
  output [127:0] hand_data        // LSN_HAND_W: {set 1 row 1, set 1 row 0,
                                  //  set 0 row 1, set 0 row 0}, int32 each, from flops

The block holds two accumulator sets of ``2*LSN_MAX_K`` = 14 accumulators
each; the controller uses slots 0..kw-1 of each row. Set 0 carries the only
output map of the block in INT16 mode and map 2j in INT8 mode; set 1
carries map 2j+1 in INT8 mode and is unused in INT16 mode. All ``in_*`` are
sampled every cycle (no handshake, no back-pressure); the slice aligns
``in_weight`` and ``in_wnz`` with the other inputs. ``in_int8`` comes from
the MAC group's registered copy of the layer bus bit ``LC_INT8`` and changes only between
layers: while the pipeline holds no product and no hand-off and every slot
of both sets is empty (every output column of a layer is handed off, or a
``flush`` came).

Pipeline
--------

* Operand isolation (in front of M1): ``go = in_mac & in_wnz``. The
  multiplier's operands are ``op_a = go ? in_value : op_a_q`` and ``op_b =
  go ? in_weight : op_b_q``; the hold registers ``op_a_q``, ``op_b_q``
  (datapath, no reset) load ``op_a``, ``op_b`` in every cycle with ``go``.
  So the partial-product inputs change only in a cycle with a product whose
  bank word has a non-zero codeword; with a zero word read without error
  (INT16: a zero weight; INT8: both weights zero) or no product they hold
  their value. ``in_wnz`` is the kernel bank's ``rd_nz`` and ``in_weight``
  its ``rd_data``, both from flops (kmem page, lsn_kbank; the bank decodes
  the codeword in its SRAM access stage): the zero test is made on the
  codeword in that stage, so no 16-bit OR stands between the weight's flop
  and the select of the 32 operand multiplexers, and only one multiplexer
  is in front of the multiplier (see Operand isolation and ECC).
* M1 (registers ``_s1``): two partial products of the one 16 x 16
  multiplier, ``pp_hi = op_a * op_b[15:8]`` (signed x signed, 24 bits) and
  ``pp_lo = op_a * op_b[7:0]``, with ``op_b[7:0]`` unsigned in INT16 mode and
  signed in INT8 mode (the sign bit of the 9-bit low operand is ``in_int8 &
  op_b[7]``); one multiplier stage each, in parallel. ``mac_s1 = go`` (a
  product with a zero word is dropped here, see Accumulate). The ``_s1``
  product registers load only with ``go``.
* M2 (``_s2``): INT16: ``prod0 = (pp_hi << 8) + pp_lo``, one 32-bit add
  (exact: the product lies in -2^30 .. 2^30). INT8: the halves are kept
  apart, ``prod0`` = ``pp_lo`` and ``prod1`` = ``pp_hi``, each sign-extended
  to 32 bits (each exact: an 8 x 8 product lies in -16,256 .. 16,384).
  ``prod1_s2`` loads only in INT8 mode.
* M3 (accumulators, zero flags, hand-off registers): set 0 takes
  ``prod0``, set 1 (INT8 only) takes ``prod1``, each into acc[set][orow][slot]
  = base + product, 32-bit modular, two 32-bit adds in parallel; hand-off
  read of both rows of hand_slot in both sets.

Control bits (mac, orow, slot, hand, hand_slot) travel with the data through
``_s1`` and ``_s2``. Latency: ``in_*`` in cycle n; the accumulator holds the
sum at the end of n+2; ``hand_valid`` and ``hand_data`` are high/valid in
cycle n+3 (one cycle). The latency is the same in both modes.

Stage budget (2.0 ns): M1 the 2:1 operand mux (data and select from the
bank's flops in the MAC group), then one 16 x 8 multiplier stage; M2 one 32-bit add (INT16) or a sign
extension (INT8), then a 2:1 mux; M3 one 14:1 read mux and one 32-bit add
per set, the two sets side by side.

Accumulate and hand-off (M3)
----------------------------

Each accumulator of both sets has a *zero flag* (control state, reset to
1): the slot holds nothing. The data registers have no reset. The rules
below hold for set 0 in both modes and for set 1 in INT8 mode.

* ``hand`` in M3 with slot h: ``hand_data`` = the four values
  ``acc[set][row][h]`` (0 where the zero flag is set), the values before
  this cycle's product; the zero flags of slot h of both rows and both sets
  are set.
* ``mac`` in M3 at (r, s): ``acc[set][r][s] = (zf[set][r][s] | (hand & h ==
  s) ? 0 : acc[set][r][s]) + product`` and ``zf[set][r][s]`` is cleared
  (this wins over the hand-off set). So a product in the same broadcast
  cycle as the hand-off of its slot starts the next column from the product
  alone, and a product for another slot accumulates as usual.
* A product with ``in_wnz`` low (a zero bank word) is skipped (``mac_s1``
  low): it writes no accumulator and clears no zero flag. The result is the
  same as adding zero: a slot's value (0 while its zero flag is set) does
  not change, and a hand-off of the slot in the same M3 cycle empties it
  either way. A product with ``in_wnz`` high and a zero ``in_weight`` (a
  zero word read with a bit error) is multiplied and accumulated: it adds
  zero and clears the zero flag of a slot that then holds 0, which hands
  off as 0 like an empty slot.
* No forwarding is needed: M3 reads and writes the accumulators in the same
  stage, so a product of cycle n-1 is in the sum read by a hand-off of
  cycle n.
* ``flush`` (and reset) set all zero flags of both sets and clear the valid
  bits of ``_s1``, ``_s2`` and ``hand_valid``: no stale sum survives an
  abort and nothing relies on the accumulators' initial value.

INT16 mode and set 1: the set-1 accumulators, their zero flags (written only
on ``flush`` or in INT8 mode) and ``prod1_s2`` are not written (enables
low), so their flops hold still. The set-1 hand-off registers load zero on
each hand-off, so set 1 of ``hand_data`` is zero whenever ``hand_valid`` is
high in INT16 mode (they change at most once, on the first hand-off after
an INT8 layer).

Register names (for probes): accumulators ``acc0_q``, ``acc1_q`` (set 0,
rows 0 and 1), ``acc2_q``, ``acc3_q`` (set 1, rows 0 and 1), arrays of 7 x
32 bits indexed by slot; zero flags ``zf0_q`` .. ``zf3_q`` (7 bits each, the
same order); product registers ``prod0_s2``, ``prod1_s2``; hand-off
registers ``hand_s0r0_q``, ``hand_s0r1_q``, ``hand_s1r0_q``, ``hand_s1r1_q``;
operand hold registers ``op_a_q``, ``op_b_q`` and the multiplier operands
``op_a``, ``op_b`` (wires); ``mul_go`` (wire).

Arithmetic: int16 x int16 and int8 x int8 are exact; each sum is int32
modulo 2^32 (the model and PRE use the same modular sum, so the order of
products does not matter).

Hazards
-------

* Hand-off versus same-slot product: handled in M3 as above. A product for
  a slot never arrives after the hand-off of the same column (the controller
  orders them; see the ctrl page).
* Row 1 products exist only in row-pair mode; row 1 of a hand-off in
  single-row mode is zero (both sets).
* ``in_int8`` must not change while a product or a hand-off is in M1..M3
  (the checker asserts it); the MAC group loads its copy only at
  ``layer_start`` and ``pass_start``, when the group's pipeline is empty.
* In INT8 mode the last block of a pass with an odd Np' carries map Np' in
  set 1, which PRE ignores (its weights are the blob's padding bytes).

Operand isolation and ECC
-------------------------

The kernel bank stores each word as a SEC-DED codeword of 22 bits
(``lsn_secded_enc``: extended Hamming code, minimum distance 4). The MAC
block drops a product when the codeword read is all-zero, instead of when
the corrected word is zero. Both give the same sums in every case:

* The all-zero codeword is the codeword of the zero word: each check bit is
  an XOR of data bits and the parity bit an XOR of data and check bits, so
  zero data encodes to zero. A read without error thus has ``in_wnz`` low
  exactly when its word is zero, as the zero test on the corrected word
  would.
* A non-zero word's codeword has at least four set bits (its distance from
  the zero codeword). A single-bit error leaves at least three, two errors
  at least two: a non-zero word never reads as the all-zero codeword, so no
  product of a non-zero weight is ever dropped.
* A zero word read with one flipped bit has a codeword with one set bit:
  ``in_wnz`` is high, the decoder corrects the word to zero, and the block
  multiplies by zero and adds zero (Accumulate): the sums are unchanged,
  and only the isolation of that one product is lost. The bank reports the
  error (``ce_ev``).
* A word read with two flipped bits is uncorrectable: the bank reports
  ``ue_ev`` and the layer is aborted (``flush``), whatever the MAC block
  computes with it, as before.

So the flag changes which cycles hold the multiplier's operands only in a
cycle with an ECC error; the hand-off values are those of the zero test on
the corrected word. The select then comes from a flop of the bank instead
of a 16-bit OR of the weight, a change of timing only: no cycle of latency
is added. ``lsn_mac`` alone relies on its input rule: ``in_wnz``
low only with ``in_weight`` zero (the checker asserts it).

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
Python or SystemVerilog model of this page. INT8: random sign-extended
8-bit pixels and word pairs with both sets checked, the extremes (-128 x
-128 in both halves, -128 x 127), words with one zero weight and all-zero
words (isolation), and an INT16 layer after an INT8 one (set 1 of the
hand-off zero). The unit bench drives ``in_wnz`` as ``in_weight != 0``
(the bank's flag for a read without error); a zero ``in_weight`` with
``in_wnz`` high (a zero word read with a bit error) is not in the unit
tests; at the top level it arises only where a kernel-bank ECC injection
falls on a zero weight, which no test is known to aim at. The bound checker ``lsn_mac_chk`` checks slot ranges, the
fixed hand-off latency, the zero flags after a flush, the multiplier
operands held in every cycle without ``go``, ``in_wnz`` low only with a
zero ``in_weight``, a product with ``in_wnz`` low dropped and one with
``in_wnz`` high passed to the multiplier, ``in_int8`` stable while the
pipeline holds work, and in INT16 mode set 1 of ``hand_data`` zero with
``hand_valid`` and the set-1 accumulators and zero flags unchanged.
