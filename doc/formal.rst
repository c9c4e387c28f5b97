Formal proofs
=============

``make formal`` runs every task of every ``dv/formal/<block>/<block>.sby``
with SymbiYosys (Yosys with its built-in ``read_slang`` front end) and writes
the work folders to ``build/formal/<block>/``. The ``.sby`` files run side by
side, ``JOBS`` at a time (by default the machine's core count), and SymbiYosys
runs the tasks of one file in parallel; each file's status lines are printed
together when it ends. The target fails on a missing tool, an error, a
failed, undecided (UNKNOWN) or timed-out task, and on a task whose work
folder holds no PASS status. Each task has a time-out of 600 seconds (900 for
lsn_ctrl). ``make formal JOBS=3`` took 10.6 s of wall time (6.8 s of CPU)
for the eight tasks, on the shared 8-core machine under the load of other
jobs; it is one step of ``bash .ci/run``.

Method
------

* Each block has a property wrapper ``dv/formal/<block>/<block>_props.sv``
  that instantiates the RTL unchanged. Every input is free unless an
  ``assume`` below constrains it; reset is asserted in the first cycle only
  (lsn_sync_pulse: up to the first ``src_clk`` edge).
* Properties are immediate assertions in clocked or combinational
  ``always`` blocks, the subset that ``read_slang`` proves. Past values and
  counters are ghost registers in the wrapper. Names: ``a_*`` are the
  properties of the block's specification, ``l_*`` are lemmas (invariants on
  internal registers, read by hierarchical name) that make the properties
  inductive, ``m_*`` are assumptions.
* Engine: ``smtbmc yices``, mode ``prove`` (k-induction: base case and
  induction step of the stated depth). Every task below ended PASS: the
  properties hold in every reachable state, not only up to the depth. The
  other installed engines (bitwuzla, boolector, ``abc pdr``) were not used.
* Data order is proved with a tracked word ("magic word"): a free input
  marks any one accepted word; the wrapper records its data and the number
  of words ahead of it. Because the solver may mark any word, the proof
  covers every word: the n-th word out is the n-th word in, so no word is
  lost, duplicated or reordered.
* Each formal property also exists as concurrent SVA. Where a bound checker
  of ``dv/sva`` already had it, it is not repeated; the others are in
  ``dv/sva/<block>_formal_chk.sv`` (bound checkers, registered in
  ``dv/unit/formal/tests.txt`` on the common-cell benches of
  ``dv/unit/common``) and, for lsn_ctrl, added to ``dv/sva/lsn_ctrl_chk.sv``
  (run by every ``dv/unit/ctrl`` test). The top-level tests bind every
  ``dv/sva/lsn_*_chk.sv``, so the formal checkers also watch each instance of
  these cells in the whole design. The simulation checkers mark tracked words
  with a private LFSR, so they leave the benches' random streams unchanged.

Blocks and results
------------------

================  ==============================================  ======  ========================================
block             tasks (parameters)                              depth   result
================  ==============================================  ======  ========================================
lsn_rr_arb        N = 4, N = 5                                    8       PASS (k-induction), both tasks
lsn_sync_fifo     WIDTH 8, DEPTH = 4, 3                           8       PASS (k-induction), both tasks
lsn_skid_buf      WIDTH 8                                         8       PASS (k-induction)
lsn_ctrl          front-camera slice 0, driver-monitor slice 1    8       PASS (k-induction), both tasks
lsn_sync_pulse    two free clocks                                 16      PASS (k-induction, ``multiclock on``)
================  ==============================================  ======  ========================================

lsn_rr_arb (common-cell page, section "lsn_rr_arb"):
``a_onehot0`` grant one-hot or zero; ``a_gnt_req`` grant only to a
requester; ``a_work`` a request gives a grant; ``a_idx`` ``gnt_idx`` names
the grant and is 0 without one; ``a_hold`` with ``take`` low and ``req``
unchanged the grant is held; ``a_wait_max`` and ``a_no_starve``: while a
requester is held high, at most N-1 takes go to other requesters, and after
N-1 such takes it has the grant, so it is granted within N takes. Lemmas:
the priority mask is a thermometer; the takes a requester has waited plus
its distance from the priority pointer are below N. SVA: the first five are
in ``lsn_rr_arb_chk`` (``gnt_idx`` = 0 without a grant, the starvation bound
and the lemmas in ``lsn_rr_arb_formal_chk``).

lsn_sync_fifo (section "lsn_sync_fifo"): ``a_count_max``, ``a_count_step``
(+1 push, -1 pop, 0 after ``clr``), ``a_flags``, ``a_no_overflow``,
``a_no_underflow``, ``a_rd_hold`` (head stable until popped),
``a_trk_inside`` and ``a_trk_order`` (tracked word). Lemmas: pointers below
DEPTH, write pointer = read pointer + count (wrapping at DEPTH), the tracked
word is stored at read pointer + words ahead. Writer and reader are free
(they need not hold their handshakes). SVA: count, flags and hold in
``lsn_sync_fifo_chk``; the rest in ``lsn_sync_fifo_formal_chk``.

lsn_skid_buf (section "lsn_skid_buf"): ``a_out_hold``, ``a_skid_full``,
``a_occupancy`` (words held follow the handshakes), ``a_trk_inside``,
``a_trk_order`` (no loss, no duplicate, order), ``a_trk_latency`` (the
tracked word leaves by its second cycle with ``out_ready`` high). Lemma: the
tracked word is in the output entry, or in the skid entry behind it. SVA:
the first three in ``lsn_skid_buf_chk``; the rest in
``lsn_skid_buf_formal_chk``.

lsn_ctrl, PRE credit counter (ctrl page, section "lsn_ctrl"). The counter
has no module of its own, so the whole controller is the design under proof;
the lane head, configuration, ``flush``, ``layer_start``, ``kl_pass_done``
and parity injection are free. A ghost counter holds the column buffers PRE
holds for the slice (+1 per ``bc_hand``, -1 per ``credit_ret``, 0 after
``flush`` and ``pass_start``). Assumptions: ``m_credit_ret`` PRE returns a
credit only for a buffer it holds; ``m_pass_start`` ``pass_start`` comes only
with ``ctrl_idle`` high and every credit returned (the pass has ended).
Properties: ``a_cred_range`` credits in 0..4; ``a_hand_credit`` no hand-off
without a credit; ``a_barrier`` with a hand-off pending and no credit neither
a product nor a hand-off is broadcast; ``a_held_range`` PRE never holds more
than four buffers; ``a_cred_sum`` credits + PRE's buffers + ``bc_hand`` = 4.
SVA: the credit range and PRE's 0..4 were in ``lsn_ctrl_chk``;
``a_hand_credit``, ``a_barrier`` and ``a_cred_sum`` were added there.

lsn_sync_pulse (section "lsn_sync_pulse"), both clocks free, one formal step
per tick of a global clock. Assumption ``m_spacing``: a source pulse is
sampled only once the previous toggle has reached the detection flop (the
page's rule of 3 dst periods plus 1 src period). Properties: ``a_count``
delivered pulses lag sampled pulses by 0 or 1 (none lost, none created);
``a_one_cycle`` ``dst_pulse`` one dst cycle wide; ``a_latency`` delivered
within 3 dst edges. Lemmas: at most one toggle change in transit; the lag
equals source toggle xor detection flop; the pending dst edges equal the
stage the toggle has reached. SVA: all of them, the spacing rule as an
assertion on the source, in ``lsn_sync_pulse_formal_chk``.

Checks of the proofs
--------------------

Each wrapper was also run, outside ``make formal``, against a copy of the
RTL with one fault (in ``build/formal/probe``); each run ended FAIL or, with
a base case too short to reach the fault, UNKNOWN: the arbiter pointer not
advancing on ``take`` (starvation lemma fails), the FIFO writing while full
(head overwritten), the skid buffer taking the input word before the skid
entry (order), the controller issuing without a credit (counter reaches 3,
found by the base case at depth 16), and ``dst_pulse`` as a level instead of
a pulse. With ``m_spacing`` removed, ``a_count`` fails (pulses merge). With
``m_pass_start`` removed, ``a_cred_sum`` fails: ``pass_start`` in the same
cycle as a hand-off resets the counter to 2 while ``bc_hand`` still leaves
in the next cycle, so PRE holds a buffer that the counter does not count.
The interfaces page orders ``pass_start`` after the pass has ended, which
excludes this; the proof relies on that ordering.

Not proved
----------

* Other parameter values: lsn_rr_arb only for N = 4 and 5 (the design allows
  2..64), lsn_sync_fifo for DEPTH 3 and 4, lsn_sync_fifo and lsn_skid_buf for
  WIDTH 8 only (the cells do not look at the data, so the width does not
  change the control proof, but no other width was run).
* lsn_ctrl: only the credit counter and the broadcast barrier. The tap
  iteration, kernel addresses, slots, the WCV hand-offs per stripe and the
  parity are covered by the unit tests and ``lsn_ctrl_chk`` only. The
  assumptions ``m_pass_start`` and ``m_credit_ret`` are properties of seq
  and PRE that are not proved here.
* lsn_sync_pulse: the synchronizer is ideal (no metastability, so the third
  dst edge of the page never occurs in the proof); resets are one signal
  released at the first source edge.
* lsn_async_fifo: not proved (its Gray-pointer checks are in
  ``lsn_async_fifo_chk`` only).
* Liveness is proved only in bounded form (within N takes, by the second
  ready cycle, within 3 dst edges); no unbounded liveness property was run.
