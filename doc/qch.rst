Q-channel device interface (lsn_qch)
====================================

``lsn_qch`` is the device side of the AMBA Q-channel quiesce handshake (AMBA
Low Power Interface Specification, Q-Channel). The SoC's clock or power
controller lowers QREQn to ask the block to become quiescent; the block
accepts (QACCEPTn low) when it is idle, or denies (QDENY high) while it is
busy, or, with CTRL.QCH_ACCEPT_AFTER_CHAIN set, accepts once the running
chain has completed without starting a new one.

Clock domain
------------

The state machine runs in the core domain (``clk``, ``rst_n``). The top level
synchronizes the QREQn pin into the core domain with ``lsn_sync_2ff`` using
``RESET_VAL = 0`` (so the block stays stopped out of reset until QREQn is seen
high) and connects the result to ``qreq_n``. ``qaccept_n`` and ``qdeny`` are
core-domain flops that go straight to the pins: only one of QACCEPTn and QDENY
changes per transition, so the controller may synchronize them.

``qactive`` is the OR of two flops of different clocks: ``qactive_q``, a
core-domain flop of pending work or APB activity, and ``apb_active_bus``, the
APB crossing's bus-domain activity flop (common cells page, lsn_apb_cdc),
which ``lsn_qch`` never samples on ``clk``. The bus-domain source raises
``qactive`` on an APB request while ``clk`` is stopped. The OR of two flops
can only dip low for a moment, when one source falls as the other rises; it
never pulses high while both sources are low, so it gives no false wake-up.
The SoC's controller synchronizes QACTIVE, as it must for a signal
asynchronous to its clock.

Ports
-----

::

  input         clk, rst_n
  input         qreq_n             // synchronized QREQn
  output        qaccept_n          // flop
  output        qdeny              // flop
  output        qactive            // qactive_q OR apb_active_bus, no flop
  input         qch_accept_after_chain   // CTRL field from lsn_regs
  input         seq_busy           // a chain runs or a job is queued
  input         seq_chain_active   // a chain runs (head taken, not yet ended)
  input         seq_drain_tmo      // the block is stuck in drain time-out
  input         units_idle         // every unit idle, nothing outstanding
  input         apb_active         // lsn_regs apb_busy, OR apb_active_bus
                                   // synchronized into the core domain
  input         apb_active_bus     // APB activity in the bus domain
                                   // (lsn_apb_cdc, a clk_bus flop): reaches
                                   // qactive only, through the output OR
  output        qch_hold           // to lsn_seq: do not start a new chain
  output [1:0]  qch_state          // to lsn_regs STATUS.QCH_STATE

lsn_seq provides ``seq_chain_active`` with ``seq_busy == seq_chain_active ||
job_count != 0`` in every cycle, and takes no head from the job queue in a
cycle with ``qch_hold`` high.

States
------

The state register is ``{qch_hold, qdeny, qaccept_n}``, so these three
outputs are flops. The device states of the specification map as follows.

==========  =====  =====  =========  =========  ======================
state       hold   qdeny  qaccept_n  QCH_STATE  Q-channel device state
==========  =====  =====  =========  =========  ======================
ST_RUN      0      0      1          0 run      Q_RUN (Q_REQUEST for the
                                                decision cycle)
ST_PEND     1      0      1          1 pending  Q_REQUEST, accept pending
ST_STOPPED  1      0      0          2 stopped  Q_STOPPED (Q_EXIT while
                                                ``qreq_n`` is high)
ST_DENIED   0      1      1          3 denied   Q_DENIED (Q_CONTINUE while
                                                ``qreq_n`` is high)
==========  =====  =====  =========  =========  ======================

Reset state: ST_STOPPED (QACCEPTn and QDENY low in reset, as the
specification requires). Conditions, evaluated every cycle from the inputs:

* ``idle = !seq_busy && units_idle && !apb_active``
* ``chain_idle = !seq_chain_active && units_idle && !apb_active``

Transitions (everything else stays):

=============  =====================================================  ==========
from           condition                                              to
=============  =====================================================  ==========
ST_STOPPED     ``qreq_n``                                              ST_RUN
ST_RUN         ``!qreq_n && idle``                                     ST_STOPPED
ST_RUN         ``!qreq_n && !idle && qch_accept_after_chain &&
               !seq_drain_tmo``                                        ST_PEND
ST_RUN         ``!qreq_n && !idle`` otherwise                          ST_DENIED
ST_PEND        ``seq_drain_tmo``                                       ST_DENIED
ST_PEND        ``!seq_drain_tmo && chain_idle``                        ST_STOPPED
ST_DENIED      ``qreq_n``                                              ST_RUN
=============  =====================================================  ==========

So an accept or a deny comes one cycle after ``qreq_n`` falls (plus the
synchronizer), and the exit handshake is one cycle: ``qreq_n`` high in
ST_STOPPED raises ``qaccept_n`` in the next cycle (Q_EXIT to Q_RUN);
``qreq_n`` high in ST_DENIED lowers ``qdeny`` in the next cycle (Q_CONTINUE to
Q_RUN). In ST_PEND the decision is taken: QACCEPTn falls when the running
chain and every outstanding transaction have ended, even with further chain
heads queued; they start after the exit, when ``qch_hold`` falls.
``qch_hold`` is high in ST_PEND and ST_STOPPED, so no chain starts while an
accept is pending or the block is stopped. CTRL.QCH_ACCEPT_AFTER_CHAIN is
read when ``qreq_n`` falls; a later change does not affect that request.

``qactive = qactive_q | apb_active_bus``. ``qactive_q`` is a flop of
``seq_busy || !units_idle || apb_active``: high on pending work (a queued or
running chain, or a unit not idle) and on APB activity seen in the core
domain. ``apb_active_bus`` is high from the bus cycle after PSEL rises
through the bus cycle after the transfer's PREADY cycle, with or without the
core clock. So ``qactive`` rises in the bus cycle after PSEL rises, also with
``clk`` stopped, and stays high while the core sees work or the synchronized
APB activity: while the core clock runs, it falls a few core cycles after the
bus-domain flop (the synchronizer into the core and ``qactive_q``) once the
block is idle.

With ``clk`` stopped after an accept, an APB transfer raises ``qactive`` and
waits (PREADY low) until the core clock runs again, since its request crosses
into the core domain through the crossing's synchronizer. The controller
restarts the clock when it sees ``qactive`` high and raises QREQn; the
transfer completes once the clock runs, and the block leaves ST_STOPPED when
it sees ``qreq_n`` high. A doorbell written while stopped queues its job
when the write reaches the register block; the chain starts after the exit. Nothing else starts activity while the block is stopped:
``qch_hold`` keeps lsn_seq from starting a chain, nothing is outstanding at
an accept, and the AXI manager starts every transaction itself. Chain heads
still queued at an accept after the chain keep ``qactive_q`` high.

Protocol rules held by the design (and checked)
-----------------------------------------------

* ``qaccept_n`` low and ``qdeny`` high never together.
* ``qaccept_n`` falls only after a cycle with ``qreq_n`` low and ``qdeny``
  low; it rises only after a cycle with ``qreq_n`` high.
* ``qdeny`` rises only after a cycle with ``qreq_n`` low and ``qaccept_n``
  high; it falls only after a cycle with ``qreq_n`` high.
* The controller (environment) changes QREQn only in Q_RUN (falls) and in
  Q_STOPPED or Q_DENIED (rises); the checker reports a violation.

Verification
------------

``dv/sva/lsn_qch_chk.sv`` (bound) checks the rules above, the state encoding
(one of the four states), ``qch_hold`` high whenever ``qaccept_n`` is low, the
transition table and ``qactive``: ``apb_active_bus`` high implies ``qactive``
high, checked without a clock (so it holds with ``clk`` stopped), and on
``clk`` ``qactive`` is high in every cycle after a cycle with ``seq_busy``,
``!units_idle`` or ``apb_active``. The unit test ``tb_qch_random`` drives a
Q-channel controller model with random request timing against random busy,
chain and idle inputs and compares with a model of the table; its
stopped-clock phases stop ``clk`` after an accept and drive
``apb_active_bus``, and ``qactive`` must follow it with no clock edge. The
top-level test ``top_qch_stop`` runs a Q-channel controller model that stops
``clk_core`` a few cycles after QACCEPTn falls and restarts it only when it
sees ``qactive`` high, then raises QREQn: an APB read of ID, a write of
IRQ_ENABLE and a DOORBELL (JOB_HEAD written before the request) while the
clock is stopped, with the read data (0x4C534E01), the written register and
the chain (scoreboard) checked.
