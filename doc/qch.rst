Q-channel device interface (lsn_qch)
====================================

``lsn_qch`` is the device side of the AMBA Q-channel quiesce handshake (AMBA
Low Power Interface Specification, Q-Channel). The SoC's clock controller
lowers QREQn to ask the block to become quiescent, so that it can stop the
block's core clock (section Clock stopping, power and reset); the block
accepts (QACCEPTn low) when it is idle, or denies (QDENY high) while it is
busy, or, with CTRL.QCH_ACCEPT_AFTER_CHAIN set, accepts once the running
chain has completed without starting a new one. Every accept waits until the
levels of ``irq``, ``fault_ce`` and ``fault_ue`` are final (section Pin
levels at the accept); a pending request that has spent 16 cycles, since its
chain ended, waiting for them alone is denied.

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
  input         pin_pend           // an event or a level change on its way
                                   // to irq, fault_ce or fault_ue: no accept
                                   // while high (lsn_host_bus: irq_pend of
                                   // lsn_regs OR ev_pend)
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

* ``work_idle = !seq_busy && units_idle && !apb_active``: no chain running
  or queued, no unit busy, no APB transfer
* ``chain_done = !seq_chain_active && units_idle && !apb_active``: the same
  without the queued chain heads (the running chain has ended)
* ``idle = work_idle && !pin_pend``
* ``chain_idle = chain_done && !pin_pend``
* ``pin_wait = (state == ST_PEND) && chain_done && pin_pend``: a pending
  request waits for ``pin_pend`` alone. A counter ``wait_q`` is cleared
  outside ST_PEND, in a cycle with ``seq_chain_active`` high and at the deny
  (``wait_tmo``); in the other cycles of ST_PEND it counts up with
  ``pin_wait`` and holds its value without it.
  ``wait_tmo = pin_wait && (wait_q == PEND_WAIT - 1)`` is the
  ``PEND_WAIT``-th cycle with ``pin_wait`` since the request's chain ended,
  or since the request if no chain was running (``PEND_WAIT`` = 16, a
  localparam)

Transitions (everything else stays):

=============  =====================================================  ==========
from           condition                                              to
=============  =====================================================  ==========
ST_STOPPED     ``qreq_n``                                              ST_RUN
ST_RUN         ``!qreq_n && idle``                                     ST_STOPPED
ST_RUN         ``!qreq_n && !idle &&                                   ST_PEND
               (qch_accept_after_chain || work_idle) &&
               !seq_drain_tmo``
ST_RUN         ``!qreq_n && !idle`` otherwise                          ST_DENIED
ST_PEND        ``seq_drain_tmo || wait_tmo``                           ST_DENIED
ST_PEND        ``!seq_drain_tmo && chain_idle``                        ST_STOPPED
ST_DENIED      ``qreq_n``                                              ST_RUN
=============  =====================================================  ==========

So the first response to a request (an accept, a deny or the pending
state) comes one cycle after ``qreq_n`` falls (plus the synchronizer), and the
exit handshake is one cycle: ``qreq_n`` high in ST_STOPPED raises
``qaccept_n`` in the next cycle (Q_EXIT to Q_RUN); ``qreq_n`` high in
ST_DENIED lowers ``qdeny`` in the next cycle (Q_CONTINUE to Q_RUN). A request
that finds the work idle with ``pin_pend`` high is held pending (ST_PEND,
``qch_hold`` high, QCH_STATE 1), whatever CTRL.QCH_ACCEPT_AFTER_CHAIN says,
and accepted once ``pin_pend`` is low: QACCEPTn falls at the end of the first
cycle of ST_PEND with ``chain_idle``. For one event on its way to the pins,
that is at most 5 cycles after the pending state if no APB transfer starts
in between (section Pin levels at the accept). In ST_PEND the decision is
taken: QACCEPTn falls when the running chain and every outstanding
transaction have ended and ``pin_pend`` is low, even with further chain heads
queued; they start after the exit, when ``qch_hold`` falls.
``qch_hold`` is high in ST_PEND and ST_STOPPED, so no chain starts while an
accept is pending or the block is stopped. CTRL.QCH_ACCEPT_AFTER_CHAIN is
read when ``qreq_n`` falls; a later change does not affect that request.

A pending request is denied on a drain time-out, and in its ``PEND_WAIT``-th
(16th) cycle of ``pin_wait`` since its chain ended: if ``pin_pend`` is still
high in that cycle, the next state is ST_DENIED and QDENY rises at the end
of that cycle. The cycles of ``pin_wait`` need not follow one another: a
cycle of ST_PEND with an APB transfer or a unit busy neither counts nor
clears the count, and only the running chain, the deny and leaving ST_PEND
clear it. ``wait_tmo`` and ``chain_idle`` never hold together (one needs
``pin_pend`` high, the other low). One event keeps ``pin_pend`` high for at
most 5 cycles, so this deny comes only when enabled CE or UE events keep
coming while the block is idle, for example a stuck controller-state parity
fault or AXI responses that no transaction awaits (read and write DMA pages,
errors); without it such a request would go unanswered. The APB transfers
of software that polls the registers delay the answer by their cycles but
cannot keep it from coming, as long as they leave cycles without APB
activity: the accept and this deny both need a cycle with ``chain_done``.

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
when the write reaches the register block; the chain starts after the exit.
Nothing else starts activity while the block is stopped: ``qch_hold`` keeps
lsn_seq from starting a chain, nothing is outstanding at an accept, and the
AXI manager starts every transaction itself. Chain heads still queued at an
accept after the chain keep ``qactive_q`` high.

Pin levels at the accept
------------------------

The levels of ``irq``, ``fault_ce`` and ``fault_ue`` are final when QACCEPTn
falls. The core-domain flops that drive them (lsn_regs' ``irq_q``, which the
synchronizer ``u_sync_irq`` brings to the ``irq`` pin on ``clk_bus``, and
lsn_safety's ``fault_ce_q`` and ``fault_ue_q``) have taken every interrupt
event and error report of the work that has ended, and no change of them is
on its way: in the decision cycle no interrupt event and no enabled CE or UE
event is on its way to them, no chain runs, nothing is outstanding and no APB
transfer is in progress, and ``qch_hold`` keeps a new chain from starting.
So a controller may stop ``clk_core`` at the edge that lowers QACCEPTn;
``irq`` reaches its pin through the synchronizer on ``clk_bus``, which keeps
running.

``idle`` and ``chain_idle`` include ``!pin_pend``, so every path into
ST_STOPPED waits for it. lsn_host_bus drives ``pin_pend`` with
``irq_pend || ev_pend``, and lsn_part_bus drives lsn_host_bus' ``ev_pend``
with the OR of the other two terms:

* ``irq_pend`` of lsn_regs (register block page, Registers and their
  sources): an interrupt event at its inputs (``irq_layer_ev``,
  ``irq_chain_ev``, ``irq_abort_ev``, ``irq_error_ev``, ``irq_fault_ev``), or
  ``irq_q`` not yet equal to ``|(IRQ_STATUS & IRQ_ENABLE)``.
* ``fault_pend`` of lsn_safety (safety page, Error pipeline): an enabled CE
  or UE error event at its inputs or from the watchdog (the select stage) or
  in the record stage, a ``fault_abort`` or ``irq_fault_ev`` pulse, or a
  fault level not yet equal to its class's OR of ERR_STATUS.
* ``ev_pend`` of the event collection (lsn_host_collect): an enabled CE or
  UE datapath event at the bus partition's ports (pixel memory, tracker,
  kernel banks, controller-state parity, bias-file parity, PRE's RAMs), not
  yet in the collection's register stage.

Only enabled CE and UE events count. The enables are ``pend_en``, a flop
copy of ERR_ENABLE's CE and UE bits in lsn_safety (written by every
ERR_ENABLE write with its byte lanes, reset to ERR_ENABLE's reset value of
those bits): lsn_safety takes them for the select-stage term of
``fault_pend`` and outputs them to lsn_host_collect for ``ev_pend``. They are
kept apart from the select stage's enables so that the OR from the event
ports to lsn_qch stays a tree of its own. A disabled source reaches neither
ERR_STATUS nor a fault output nor ``irq_fault_ev`` (safety page, Error
pipeline), so it never holds an accept back: disabling a source whose
events repeat while the block is idle lets a request be accepted again. An
ERR_ENABLE write changes ``pend_en`` and ERR_ENABLE at the end of the same
cycle, so a datapath event in the collection stage in that cycle meets the
old enable there and the new one in the select stage; that cycle has APB
activity, so no accept is decided in it. The layer errors (descriptor,
stream format, pixel-memory overflow, output bound, kernel format) drive no
fault output and no ``irq_fault_ev`` and never count: lsn_seq ends the layer
and reports them with its own interrupt events, which ``irq_pend`` covers.

Each term is combinational from flops and from the bus partition's ports,
and together they cover every stage from an event's arrival at the bus
partition to the flop of its pin, so the accept does not depend on the
latencies of the paths lining up. An interrupt event from the sequencer in
cycle E keeps ``pin_pend`` high in E, and in E+1 when it changes ``irq``
(``irq_q`` takes it at the end of E+1). An enabled CE or UE datapath event
at the bus partition's ports in cycle P keeps it high through P+3 (its fault
level is taken at the end of P+3), and through P+4 when its
``irq_fault_ev`` changes ``irq``: at most 5 cycles for one event. A
host-side CE or UE event, which enters lsn_safety with no collection stage,
takes one cycle less. A disabled CE or UE event and a layer-class event
leave it low.

``pin_pend`` sees an event only once it is at the bus partition's ports. The
accept relies on this timing across partitions (partitions page, Host side):
every unit's CE or UE event of the work that has ended leaves its partition
no later than the idle level that says that work ended, and ``units_idle``
reaches lsn_qch one register later (lsn_part_seq's ``units_idle_q``), so the
event is in ``ev_pend`` or ``fault_pend`` no later than the cycle in which
lsn_qch sees the work idle, and ``pin_pend`` stays high from there until the
pins have taken it. This holds also for a read that a flush cancelled: the
input tracker's ``rd_busy`` (tracker page, Errors and injection) keeps the
input side's idle level low while a tracker RAM read is in flight, so its
ECC event leaves lsn_part_idp no later than that level. lsn_seq raises its
``irq_*_ev`` at the same edge at which ``seq_chain_active`` falls, and both
reach the bus partition from flops with no further stage.

QACTIVE is a level
------------------

``qactive`` is a level, and the controller must treat it as one: QACTIVE high
is a stimulus to leave Q_STOPPED (AMBA Low Power Interface Specification,
Q-Channel). Besides an APB transfer that starts while stopped (above), it is
high in Q_STOPPED in these cases:

* At the accept. The decision sees APB activity only through the two-flop
  synchronizer into the core (``apb_active``), so a transfer whose PSEL rises
  within about one bus cycle plus two core cycles before the decision is
  accepted over: ``qactive`` is already high (``apb_active_bus``) when
  ``qaccept_n`` falls. The transfer waits for the core clock (PREADY low) and
  completes after the clock runs again.
* After the clock has stopped. ``qactive_q`` keeps its value without
  ``clk``, so ``qactive`` stays high while stopped when the core flop last
  saw work or synchronized APB activity (as after the transfer above).
* After reset. ``units_idle`` comes from a flop of the sequencer partition
  that resets to 0 (``lsn_part_seq``), so ``qactive_q`` is high for a few
  core cycles after the core reset is released; the block leaves reset in
  ST_STOPPED.

A controller that treats QACTIVE as a level, as the specification's
controller does, restarts the clock and raises QREQn in each case; the block
leaves ST_STOPPED and ``qactive`` falls once the block is idle. A controller
that reacts only to a rising edge of QACTIVE is not supported: in the first
two cases ``qactive`` rose before the accept or the stop and no edge follows,
so a transfer that waits for the clock never completes.

Clock stopping, power and reset
-------------------------------

The Q-channel quiesces the block so that its core clock can be stopped. The
SoC must not remove power from the block or reset it while it may be addressed
on APB: a transfer to an unpowered block cannot complete. ``clk_bus`` must run
while the block may be addressed (the APB crossing's bus side and
``apb_active_bus`` run on it). MBIST accesses are neither in the accept
condition nor in ``qactive``: MBIST is run in Q_RUN with the core clock
running (integration page, Test ports).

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

``dv/sva/lsn_qch_chk.sv`` (bound to lsn_qch) checks the rules above, the
state encoding (one of the four states), ``qch_hold`` high whenever
``qaccept_n`` is low, that a request in ST_RUN leaves ST_RUN in the next
cycle and ST_PEND never returns to it, the one-cycle exit and continue, and
``qactive``. On ``clk``, from one cycle after reset: ``a_qactive_work``,
``qactive`` high after a cycle with ``seq_busy``, ``!units_idle`` or
``apb_active``; ``a_qactive_idle``, ``qactive`` low after a cycle without
them unless ``apb_active_bus`` is high. Without a clock: ``a_qactive_bus``, a
deferred assertion (``assert final`` in an ``always_comb``, evaluated
whenever ``apb_active_bus`` or ``qactive`` changes, so also with ``clk``
stopped), ``qactive`` high at the end of every time step with
``apb_active_bus`` high out of reset.

Its rules on ``pin_pend`` and the wait, with ``work_idle``, ``chain_done``
and ``chain_idle`` formed from lsn_qch's inputs as in section States:
``a_accept_settled``, QACCEPTn falls only after a cycle with ``pin_pend``
low; ``a_pin_pend_holds_request``, a request in ST_RUN with the work idle,
``pin_pend`` high and no drain time-out goes to ST_PEND; ``a_pend_accept``,
ST_PEND with ``chain_idle`` and no drain time-out goes to ST_STOPPED;
``a_pend_pin_pend``, ST_PEND with ``pin_pend`` high and no drain time-out
stays, except in the last cycle of the wait. The checker counts the wait
itself (``wait_cnt``: the cycles of ST_PEND with ``chain_done`` and
``pin_pend`` high, zero outside ST_PEND and after a cycle with
``seq_chain_active``, held in the other cycles of ST_PEND):
``a_pend_wait_deny``, its ``PEND_WAIT``-th (16th) cycle, in a row or not,
gives ST_DENIED at the next edge; ``a_pend_wait_bound``, no pending request
sees a 17th cycle of it. These rules take ``pin_pend`` as an input: they
check how lsn_qch answers it, not that it covers every event on its way to a
pin (``lsn_part_bus_qch_chk`` below).

``dv/sva/lsn_npu_qch_chk.sv`` (bound to lsn_npu, on ``clk_bus``, from the pins
only, so that it holds with ``clk_core`` stopped): ``qactive`` high at every
``clk_bus`` edge from the cycle after an APB transfer's setup cycle through
its PREADY cycle, checked from the fourth bus edge after ``rst_bus_n`` rises;
``qactive`` never X or Z once a reset has been applied (Verilator is
two-state, so this part cannot fire in the project's simulations). At the end
it reports, for the transfers that began with ``qactive`` low, how many bus
cycles after the setup cycle it was first high.

``dv/sva/lsn_part_bus_qch_chk.sv`` (bound to lsn_part_bus, on ``clk``, from
one cycle after reset) states the rule of section Pin levels at the accept
from that section and the timing across partitions it relies on, not from
the RTL's terms. In the decision cycle of an accept (the cycle before
QACCEPTn falls): no interrupt event into the register block
(``a_acc_irq_ev``); no datapath error event at the partition's ports, of any
source, enabled or not (``a_acc_dp_port``); no enabled error event on the
sequencer, read DMA or write DMA link (``a_acc_sq_link``, ``a_acc_rd_link``,
``a_acc_wr_link``); no enabled collected event or watchdog fire in safety's
select stage (``a_acc_select``) and no event in its record stage
(``a_acc_record``); no ``fault_abort`` or ``irq_fault_ev`` pulse
(``a_acc_pulse``). In the accept cycle: lsn_regs' ``irq`` output (its flop
``irq_q``, before the bus synchronizer) equal to ``|(IRQ_STATUS & IRQ_ENABLE)``
(``a_acc_irq_final``) and each fault level equal to its class's OR of
ERR_STATUS (``a_acc_fault_final``). In every cycle with QACCEPTn low: no
error event at any event port of the partition, link or datapath
(``a_stop_link``, ``a_stop_dp_port``), no interrupt event from the sequencer
(``a_stop_irq_ev``), no ``fault_abort`` or ``irq_fault_ev`` pulse
(``a_stop_pulse``), and ``irq_q``, ``fault_ce`` and ``fault_ue`` unchanged
from the cycle before unless a register write was in lsn_regs' decode stage
two cycles before (``a_stop_pins``). With ``clk_core`` stopped the checker
sees no edge: the whole stop is one cycle to it, judged at the first edge
after the restart. At the end it prints the accepts and the cycles with
QACCEPTn low that it checked, and the pin changes after a register write
while stopped.

These checkers are compiled into every top-level test (``dv/tests/run_top.py``
takes every ``dv/sva/lsn_*_chk.sv``), but not into the netlist smoke test:
``run_top.py --netlist`` compiles only the APB and AXI interface checkers of
``dv/sva``. So ``lsn_part_bus_qch_chk`` checks the timing across partitions
(every unit's CE or UE event at the bus partition's ports no later than the
idle level that reaches lsn_qch) by its consequence at the bus partition, in
the accepts that the top-level tests make: an event that comes after its
idle level fires it only when it reaches the ports in the decision cycle of
an accept or while QACCEPTn is low. That is a check in simulation, not a
proof. Of that timing, ``lsn_trk_chk``'s ``a_ev_busy`` also asserts, in the
tracker tests and every top-level test, that a tracker ECC event comes only
in a cycle after one with ``rd_busy`` high (tracker page, How it is
tested).

The unit test ``tb_qch_random`` (both configurations) drives a Q-channel
controller model with random request timing against random busy, chain, idle
and APB inputs and compares the state, ``qch_state`` and ``qactive`` with a
model of the table every cycle. The model has ``work_idle``, ``idle``,
``chain_done``, ``chain_idle`` and the ST_RUN to ST_PEND branch for
``work_idle``, and counts the wait by the rule of section States (counted in
``pin_wait`` cycles, held in the other cycles of ST_PEND, cleared outside
ST_PEND, while the chain runs and at the deny; the deny at its 16th cycle).
``apb_active_bus`` is a ``clk_bus`` flop (2.5 ns, its edges never at a ``clk``
edge) and ``apb_active`` includes its two-flop ``clk`` copy. In its
stopped-clock phases, after about a third of the accepts, the controller model
has ``clk`` stopped (held low, glitch free) 1 to 4 cycles after it sees the
accept, for 4 to 120 bus cycles or, in about half of the stops, until it sees
``qactive`` high if that comes first, and raises QREQn only once ``clk`` runs
again; ``apb_active_bus`` toggles at random while ``clk`` is stopped.
``qactive`` is compared with the model (the ``clk`` flop of the work OR
``apb_active_bus``) at every change, with or without ``clk``, and a change of
the state or of another output with ``clk`` stopped is an error.
``lsn_qch_chk`` is bound.

The bench drives ``pin_pend`` itself, in bursts with at least one low cycle
between two, decided from flops so that it is steady within a cycle, and low
while QACCEPTn is low (nothing arrives while stopped). A burst starts with a
chance of one half in the cycle in which the work goes idle, 3 in 10 in a
request's decision cycle (6 in 10 with the work idle, so that the request
waits for the pins alone), 1 in 8 per cycle while a request is pending and
1 in 50 in any cycle. Most bursts last 1 to 6 cycles, one in 20 lasts 10 to
40. A burst that starts where the wait for the pins begins is long in 4 of
5: exactly 15, 16 or 17 cycles of the wait, 10 to 40 cycles, or a wait of
15, 16 or 17 to 20 cycles split after 4 to 15 of them by 1 to 4 cycles with
an APB transfer or a busy unit (one kind per split, ``pin_pend`` high or low
at random in each), so that the wait is held, not restarted. One activity
phase in 16 is register polling (150 to 250 cycles, accept after the chain
set, the work idle, ``pin_pend`` high throughout, an APB transfer in 4 of
every 12 cycles): every request of such a phase must go pending and be
denied within 40 cycles of its decision cycle (16 cycles of the wait
stretched by the polling duty, plus 16).

The run ends when every target is met (within 200,000 cycles; a target
missed then fails the test): at least 20 stops, 5 restarts on ``qactive``,
20 rises and 20 falls of ``apb_active_bus`` with ``clk`` stopped and the
flop low, and 5 of its edges with the flop high; 20 requests accepted, 10
held pending and 20 denied from ST_RUN, 5 pending requests accepted (one
with chain heads queued), 2 denied by drain time-out, 20 exits from each of
ST_STOPPED and ST_DENIED; 50 requests held pending by ``pin_pend`` alone with
CTRL.QCH_ACCEPT_AFTER_CHAIN 0 and 50 accepts in ST_PEND delayed by
``pin_pend``; 20 each of: denies by the wait with the setting 0 and with 1
(outside polling), accepts after 15 cycles of the wait, interrupted waits
denied at their 16th cycle by an APB transfer, by a busy unit and with
``pin_pend`` low in an interruption, interrupted waits accepted, and of them
accepted after 15 cycles of the wait; 10 polling requests denied. The bench
checks lsn_qch's answer to ``pin_pend``; what drives ``pin_pend`` in the
block is not in it.

The top-level test ``top_qch_stop`` (both configurations; test plan, Features
and corner cases, Workloads and top-level corner cases) stops ``clk_core``
after an accept with a model of the SoC's clock controller that restarts it
only when it sees ``qactive`` high, then raises QREQn, and checks an APB read
of ID, a write of IRQ_ENABLE and a DOORBELL while the clock is stopped:
``qactive`` within 2 bus cycles of PSEL with no core clock edge, PREADY within
24 bus cycles of PSEL, no AXI request while stopped, the read data, the
written register and the chain.

The top-level test ``top_qch_irq`` (``lsn_test_qch_irq``, both
configurations) checks the pins while ``clk_core`` is stopped at the accept.
Its clock-controller model stops ``clk_core`` at the core edge that lowers
QACCEPTn (the gate enable falls in that edge's time step, and tb_top's gate
holds the clock low from the next falling edge of its source: no later
rising edge), keeps ``clk_bus`` running, restarts after 64 bus cycles (the
first run of A and of B, every other run of C) or a seed-drawn 8 to 160, or
one bus cycle after its two-flop copy of ``qactive`` is high, and then
raises QREQn. IRQ_ENABLE holds
CHAIN_DONE only; the layers are one-layer 3x3 chains of 5 to 8 rows and
columns, 8 to 24 input and 16 to 32 output maps. Cases:

* A (4 runs): CTRL.QCH_ACCEPT_AFTER_CHAIN 1, QREQn low after the chain's
  first AR (QCH_STATE pending), the B of one output data burst SLVERR or
  DECERR (fault abort): LAST_STATUS FAULT, ERR_STATUS exactly AXI_BERR.
* B (4 runs): the same request; the output's B responses withheld and
  SLVERR, CTRL.ABORT written at a W handshake with more W data to come, the
  B responses released once W is quiet: LAST_STATUS ABORTED, no write-back,
  no byte written outside the output region. A burst that the drain
  completes with WSTRB zero throughout is answered OKAY by the memory model;
  the test prints how many B responses after the abort were SLVERR.
* C: CTRL.QCH_ACCEPT_AFTER_CHAIN 0, then 1, one layer each, its output B
  responses withheld (the last one SLVERR) and released; QREQn falls at
  offsets from -16 to +8 core cycles from the completion interrupt (``irq``
  high, calibrated by a first run from the last B), repeated until every
  offset has had a response. With the setting 0 this sweeps the accept of
  ST_RUN (and the pending state for the pins) across the chain's end. No
  deny with the setting 1, no deny to a request made with ``irq`` high, no
  accept before the last B; after a deny the levels are checked with the
  clock running.

Checked at each accept: nothing outstanding on the bus, the accept after the
chain's last B. During each stop: no ``clk_core`` edge, QACCEPTn low, QDENY
low, ``irq`` constant from the third bus sample on (the first two are those
of its bus-domain synchronizer), ``fault_ce`` and ``fault_ue`` constant,
``qactive`` low. After the restart, before any clear: ``irq`` during the
stop equal to ``|(IRQ_STATUS & IRQ_ENABLE)`` with CHAIN_DONE set (and
ABORT_DONE and ERROR; FAULT in A and C); ``fault_ce`` and ``fault_ue``
during the stop equal to the CE and UE classes of ERR_STATUS and to
FAULT_STATUS; IRQ_STATUS.FAULT set exactly when ERR_STATUS holds a fault;
QCH_STATE run after the exit. Then IRQ_STATUS and ERR_STATUS are cleared
(``irq`` and the fault outputs low within 40 bus cycles) and, after every
run of A and B and after each sweep, a clean chain runs and is checked by
the scoreboard. Required: 3 stops in each of A and B and accepts at 4
distinct offsets of each sweep setting. The only fault in it is the UE
source AXI_BERR (``fault_ce`` must be low), no datapath ECC or parity
event comes near an accept, and no APB transfer runs while stopped (that is
``top_qch_stop``).
