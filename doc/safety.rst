Safety and diagnostics unit (lsn_safety)
========================================

Unit 12 collects the error events of every unit, keeps sticky status with
per-source enables, captures the first error, drives the fault outputs and
the fault abort, routes error injection, runs the layer progress watchdog and
holds the performance counters. It runs entirely in the core domain (``clk``,
``rst_n``). Files: ``rtl/safety/lsn_safety.v`` (errors, faults, injection,
watchdog, register decode) and ``rtl/safety/lsn_perf_counters.v``.

Ports
-----

::

  input         clk, rst_n
  // error events (bit = LSN_ES_* source)
  input  [ES_NUM-1:0]    err_ev      // pulses
  input  [ES_NUM*40-1:0] err_addr    // source i in bits 40i+39:40i, valid with err_ev[i]
  input  [15:0]          layer_tag   // LAYER_TAG of layer_cfg (sequencer page, Events)
  // watchdog
  input         progress           // any unit moved data this cycle
  input         layer_active       // from seq
  input  [31:0] watchdog_limit     // from lsn_regs; 0 disables
  // performance inputs (one cycle = one event)
  input         busy
  input  [C_W:0] mac_slices        // slices with bc_mac this cycle, 0..C
  input         stall_input, stall_output, stall_kernel, stall_barrier
  input         zero_skip, rd_beat, wr_beat
  // fault outputs
  output        fault_ce           // level, from a flop
  output        fault_ue           // level, from a flop
  output        fault_abort        // pulse to seq
  output        irq_fault_ev       // pulse to lsn_regs (IRQ_STATUS.FAULT)
  output        fault_pend         // to lsn_qch: an enabled CE or UE event or
                                   // a level change in flight (no flop)
  output [ES_NUM-1:0] pend_en      // to lsn_host_collect: ERR_ENABLE's CE and
                                   // UE bits (flop copy), for its ev_pend
  // injection
  output [INJ_NUM*2-1:0] inj_ecc   // kind k: bit 2k single, bit 2k+1 double
  input  [INJ_NUM-1:0]   inj_done
  output [PINJ_NUM-1:0]  inj_par
  input  [PINJ_NUM-1:0]  inj_par_done
  output        inj_once           // ECC_INJECT.ONCE (flop), for the injection filters
  output        par_once           // PAR_INJECT.ONCE (flop)
  // register port from lsn_regs (0x080..0x1FF)
  input         sreg_wr, sreg_rd
  input  [11:0] sreg_addr
  input  [31:0] sreg_wdata
  input  [3:0]  sreg_strb
  output [31:0] sreg_rdata         // registered: valid the cycle after the strobe
  output        sreg_slverr        // registered, same cycle as sreg_rdata

``err_ev[LSN_ES_WATCHDOG]`` is ORed with the internal watchdog; the top level
ties it to 0.

Error pipeline
--------------

An event pulse in cycle E is handled in three stages:

==========  ================================================================
cycle       action
==========  ================================================================
E           ``ev = (err_ev | watchdog) & ERR_ENABLE``. A find-first-set over
            the 24 bits selects the lowest-numbered enabled source; an
            AND-OR multiplexer picks its address. Registered: ``ev_s1``
            (24 bits), the selected source, address and ``layer_tag``
E+1         ERR_STATUS ``<= (ERR_STATUS & ~clear) | ev_s1``; first-error
            capture; CE_COUNT update; ``fault_abort`` and ``irq_fault_ev``
            registered
E+2         ``fault_abort`` / ``irq_fault_ev`` high (one cycle); ERR_STATUS
            shows the bit; fault levels registered from ERR_STATUS
E+3         ``fault_ce`` / ``fault_ue`` high
==========  ================================================================

So a fault output rises exactly 3 cycles after an enabled event at this
unit's input (limit: 16 core cycles). At the top level an event of a
datapath unit (pixel memory, tracker, kernel banks, controllers, bias file,
PRE's column buffers and chunk FIFO) crosses two more flops on its way: its partition's output register
and the host side's combining register (partitions page), so ``fault_ce`` /
``fault_ue`` rise 5 cycles after the unit's event pulse. The host-side
units are in partitions of their own too (partitions page, Host side):
their events leave the unit from flops and cross to this unit with no
further stage, 3 cycles, except the read DMA's ROB events and both DMAs'
response timeouts, which leave their unit from logic and are registered at
their partition's output: 4 cycles. The kernel-bank event is itself registered once in the slice,
after the bank's ECC decode. The kernel loader's blob format event (source
KFORMAT, a layer error; its address is the blob byte of the kernel memory
page's check) crosses the same two flops from the PRE partition and ends
the layer with LSN_ST_KFORMAT_ERR through the sequencer's layer-error
path. A disabled source (ERR_ENABLE bit 0) is ignored entirely: no
status, no capture, no count, no fault, and it does not hold back a
Q-channel accept (``fault_pend`` below). A disabled layer-class source still
ends the layer with its status.

* **Sticky status.** An ERR_STATUS bit, once set, falls only by a W1C write
  of 1 to it (with its PSTRB lane). An event in the cycle of the clearing
  write keeps the bit set. Clearing a bit of ERR_ENABLE does not clear status.
* **Fault levels.** ``fault_ce = |(ERR_STATUS & LSN_ES_CE_MASK)`` and
  ``fault_ue = |(ERR_STATUS & LSN_ES_UE_MASK)``, each a flop one cycle behind
  ERR_STATUS. They are held until software clears every status bit of their
  class: a clearing write in cycle W (``sreg_wr``) drops the level in W+2.
  Layer-class sources (LSN_ES_LAYER_MASK) drive no fault output.
* **Fault abort.** ``fault_abort`` is a one-cycle pulse in E+2 for an enabled
  uncorrectable event in E whose previous cycle E-1 had none; events in
  consecutive cycles give one pulse. It comes whatever the state of
  ERR_STATUS, so a second fault in a later layer aborts that layer too.
  ``irq_fault_ev`` works the same over the CE and UE classes together.
* **Events in flight.** ``fault_pend`` is high while an enabled CE or UE
  event or a level change is on its way to the outputs, in any stage of the
  pipeline above: an enabled CE or UE event at the inputs or from the
  watchdog in stage E (``(err_ev | watchdog) & pend_en``, an OR of its own,
  apart from the find-first-set), a CE or UE event in ``ev_s1`` (stage E+1,
  which holds enabled events only), a ``fault_abort`` or ``irq_fault_ev``
  pulse (E+2), or a fault level not yet equal to its class's OR of
  ERR_STATUS (``fault_ce != |(ERR_STATUS & LSN_ES_CE_MASK)``, likewise for
  ``fault_ue``). It is combinational from the inputs and the flops. An
  enabled CE or UE event in cycle E keeps it high in E and E+1, and in E+2
  when the event pulses an output or changes a fault level; a clearing
  write in cycle W keeps it high in W+1 when it changes a level. A disabled
  source and the layer-class sources never raise it: a disabled event
  reaches no status and no output, and the layer-class sources drive no
  fault output and no ``irq_fault_ev`` (the sequencer ends the layer and
  reports it). It is low in a cycle only when both fault outputs already
  equal their class's OR of ERR_STATUS and no enabled CE or UE event is at
  the inputs or on its way to them; the FAULT interrupt of an
  ``irq_fault_ev`` pulse in E+2 is covered from there by lsn_regs'
  ``irq_pend`` (register block page). It holds back the Q-channel's accept
  (Q-channel page, Pin levels at the accept).
* **Pending enables.** ``pend_en`` is a flop copy of ERR_ENABLE's CE and UE
  bits (``ERR_ENABLE & (LSN_ES_CE_MASK | LSN_ES_UE_MASK)``): every
  ERR_ENABLE write loads it with its byte lanes in the same cycle as
  ERR_ENABLE, and it resets to ERR_ENABLE's reset value of those bits, so
  it always equals them. It gates the stage E term of ``fault_pend`` and is
  an output for the event collection (lsn_host_collect), whose ``ev_pend``
  counts a datapath CE or UE event only with its source's ``pend_en`` bit.
  It is kept apart from the enables of the select stage so that the OR from
  the event ports to the Q-channel stays a tree of its own.
* **First-error capture.** In E+1, if ERR_STATUS after this cycle's clear is
  zero and ``ev_s1`` is not, ERR_FIRST.SRC, TAG and ERR_FIRST_ADDR take the
  lowest enabled source of E, the layer tag in E and that source's address.
  ERR_FIRST.VALID reads ``|ERR_STATUS``: it falls when software clears the
  last status bit, and the next enabled event is captured. The fields keep
  their value until then. The watchdog's address is 0.
* **AXI read and write errors.** AXI_RERR (from the read DMA) covers
  SLVERR/DECERR on R and R responses outside the AXI protocol: an R beat
  whose ID has no outstanding burst, and RLAST high on a beat that is not
  its burst's last or low on the burst's last beat. AXI_BERR (from the
  write DMA) covers SLVERR/DECERR on B and a B whose ID has no outstanding
  burst. The address is the burst address (its ``ar_addr`` / ``aw_addr``)
  for SLVERR/DECERR and an RLAST mismatch, and 0 for an R beat or B without
  an outstanding burst (read and write DMA pages, errors). Both sources are
  uncorrectable.
* **Corrected-error count.** CE_COUNT adds, in E+1, the number of enabled CE
  sources in ``ev_s1`` and saturates at 0xFFFFFFFF. A write to CE_COUNT in
  cycle W sets it to the number of enabled CE events of that cycle's
  ``ev_s1`` (usually 0): no event is lost to the clear.

Watchdog
--------

``progress`` and ``layer_active`` are registered once (``_s1``). A stalled
cycle is one with ``layer_active`` high and ``progress`` low. The counter
counts consecutive stalled cycles; at the WATCHDOG_LIMIT-th it raises the
watchdog event once (into stage E above). If the input is stalled in cycles
t0 .. t0+N-1 (N = WATCHDOG_LIMIT, cycle t0-1 not stalled), the event is in
cycle t0+N, ERR_STATUS.WATCHDOG is visible in t0+N+2 and ``fault_ue`` rises in
t0+N+3. N-1 stalled cycles followed by a progress cycle raise nothing. After
the event the counter holds until a cycle that is not stalled; the next stall
counts from zero. WATCHDOG_LIMIT = 0 disables the watchdog. The counter is a
32-bit incrementer and a compare (count >= WATCHDOG_LIMIT - 1, the limit
minus one registered), so a change of the limit applies one cycle later and
a limit lowered below the running count raises the event at once.

Injection routing
-----------------

ECC_INJECT.SINGLE[k] drives ``inj_ecc[2k]`` and DOUBLE[k] drives
``inj_ecc[2k+1]`` for RAM kind k (LSN_INJ_*); PAR_INJECT.PAR[p] drives
``inj_par[p]`` (LSN_PINJ_*). The outputs are the register flops (levels).
The RAM's unit answers ``inj_done[k]`` (``inj_par_done[p]``) on the write that
used the injection. With ONCE set, ``inj_done[k]`` in cycle D clears
SINGLE[k] and DOUBLE[k] at the end of D (``inj_ecc`` low in D+1); without
ONCE, the bits stay and every write of that kind is injected. A register
write in the same cycle D overwrites the byte lanes it writes (PSTRB);
lanes it does not write get the clear. The routing of each kind to the units
is in the top level: PM to lsn_pixmem, KM to every kernel bank, TRK to lsn_trk,
ROB to lsn_rdma, WBUF to lsn_wdma, PRE to lsn_pre (its column buffers and
chunk FIFO: every codeword written in the cycle, PRE page, Error behaviour);
DESC to lsn_seq, CTRL to every lsn_ctrl, BIAS to lsn_pre. A kind with several RAMs ORs their ``inj_done``. A unit in
another partition than this one sees the request through an injection filter
(``lsn_bnd_inj``, partitions page) that takes ``inj_once`` (``par_once`` for
parity): with ONCE set it masks the request from the cycle after the unit's
``inj_done`` until it has seen the request low, because the unit's
``inj_done`` reaches this unit, and the cleared request the unit, only some
cycles later.

The kernel banks (KM) and the controllers (CTRL) have one copy per slice, in
C slice partitions. With ONCE set (ECC_INJECT.ONCE for KM, PAR_INJECT.ONCE
for CTRL) only slice 0 takes the request; the filters of the other slices
hold it back while ONCE is set (partitions page, Events, injection,
performance and MBIST). So one ONCE request gives exactly one injection in
the whole array:

* KM: the next kernel-write beat of slice 0. That beat writes one word
  address in the kernel banks its block enables select (at most 8 of the
  slice's 16); each of those words is stored with the flip, and the slice
  answers one ``inj_done``. No other slice's bank is corrupted. Slice 0 holds
  map 0 of every pass and the first weight beat of every pass is its own, so
  a pending request is consumed by the next kernel load at the latest.
  Reads of the word report KM_CE or KM_UE with the lowest written block of
  the beat (a global block index below 16) and the word address (for the
  pass's first weight beat: block 0, word 0).
* CTRL: one stored parity bit of controller 0 is flipped; one CTRL_PAR event
  with address 0 follows. The other controllers are not touched.

With ONCE clear every slice keeps getting the request: every kernel-write
beat of every slice is injected, and every controller flips its parity once
per rising edge of PAR[CTRL] (the controllers page). Software sets ONCE in
the same register write as the SINGLE, DOUBLE or PAR bit, or before it:
while ONCE is clear a set request reaches every slice.

Performance counters
--------------------

Nine 64-bit counters (PERF_* registers): BUSY, MAC_ACTIVE (adds
``16*mac_slices``), STALL_INPUT, STALL_OUTPUT, STALL_KERNEL, STALL_BARRIER,
ZERO_SKIP, RD_BEATS, WR_BEATS (add 1). Inputs are registered once. Each
counter is a 32-bit low half with its carry registered into a 32-bit high
half one cycle later, so each stage has one 32-bit add. The true count is
``(HI + carry)*2^32 + LO``; a snapshot loads the shadow with LO and
``HI + carry`` in one cycle, so every shadow is consistent and all counters
are taken at the same instant.

* An input in cycle t is in the counter from t+2 on. PERF_CTRL.ENABLE = 0
  freezes every counter (a pending carry still moves to HI).
* SNAPSHOT written in cycle W (``sreg_wr``, PSTRB lane 0) loads every shadow
  in W+1 with the inputs of all cycles up to W-1: for an access that arrived
  as ``req_ev`` in cycle T = W-1, the inputs up to and including T.
* CLEAR written in W sets every counter, at the end of W+1, to the increment
  of input cycle W (the counters restart with it); shadows keep their value.
  SNAPSHOT and CLEAR in one write give a snapshot of the inputs up to W-1 and
  counters that continue from W: no cycle is lost or counted twice.
* Counters wrap at 2^64. Reads return the shadow only.

Register decode
---------------

``sreg_wr`` / ``sreg_rd`` in cycle W: writes update at the end of W; read
data and ``sreg_slverr`` are registered and valid in W+1. Mapped offsets are
those of the register table from 0x080 to 0x154; any other address in the
range, or bits 1:0 not zero, gives ``sreg_slverr`` with read data 0 and no
effect. Reset values: register table.

Hazards
-------

* Several events in one cycle: all set their status bits and count; the
  capture takes the lowest source number.
* An event and a W1C write of its bit in one cycle: the bit stays set, and
  the capture treats the status as not empty only if other bits remain.
* Faults never depend on the register port: ERR_STATUS is written by events
  and W1C only.

Verification
------------

``dv/sva/lsn_safety_chk.sv`` (bound) checks: a fault output within 16 cycles
of every enabled event of its class unless a clearing write of that class
intervened; each fault level equal to the previous cycle's OR of its class
of ERR_STATUS; ``fault_abort`` and ``irq_fault_ev`` one cycle wide, and
``fault_abort`` two cycles after an enabled uncorrectable event; an
ERR_STATUS bit falls only after a clearing write of it (the unit's clear
vector, which takes the PSTRB lanes), and every recorded event sets its bit;
ONCE injection bits (ECC_INJECT SINGLE and DOUBLE, PAR_INJECT) fall only
after the unit's done pulse with ONCE set or a register write; ``sreg_rd``
and ``sreg_wr`` never together. On ``fault_pend`` and ``pend_en``, from the
stage timing of this page rather than the RTL's terms: ``a_fault_pend_event``, high in every
cycle with an enabled CE or UE event at the select stage;
``a_fault_pend_cause``, high only in a cycle with an enabled CE or UE event
in it or in one of the two cycles before, or with a fault level unequal to
its class's OR of ERR_STATUS (so a disabled or a layer-class event alone
leaves it low); ``a_fault_pend_levels``, ``fault_ce`` and ``fault_ue``
unchanged at the edge after a cycle with ``fault_pend`` low;
``a_fault_pend_pulses``, no ``fault_abort`` or ``irq_fault_ev`` pulse in the
cycle after one with ``fault_pend`` low; ``a_pend_en``, ``pend_en`` equal to
ERR_ENABLE's CE and UE bits at every edge out of reset.

Unit tests drive random events against a cycle model of this page
(``safety_env.svh``): enables, simultaneous sources, capture and re-capture
after clear, exact fault and watchdog latency, injection with and without
ONCE, counters with snapshot and clear against a model count, and every
unmapped address. The model's ``fault_pend`` (the stage E term through the
model's ``pend_en``) and ``pend_en`` are compared with the outputs in every
cycle of every safety test. ``tb_safety_errors`` adds per source, from E-1
to E+3: a CE or UE source enabled, ``fault_pend`` high in E, E+1 and E+2
(with the status empty and with its class's level already high); disabled,
never; a layer-class source, enabled or disabled, never; a clear of another
bit of the class leaves it low, the clear of the class's last bit raises it
in W+1 (for a CE or UE class only). Directed cases: layer-class events
enabled and disabled with both fault levels high; disabled CE and UE events
alone, together and with an enabled layer-class event; an ERR_ENABLE write in W that disables or enables
a CE or UE source, with its event in W (the old enable holds) or in W+1 (the
new one), by all lanes and by the source's lane alone or all other lanes;
ERR_ENABLE written by each lane alone, all lanes but one, none and all,
``pend_en`` checked against the value read back and events of the disabled
and the enabled sources. Its soak must see each of ``fault_pend``'s terms
(select stage, record stage, pulse, level) high alone at least 20 times and
at least 20 cycles with a disabled CE or UE event and ``fault_pend``
expected low. ``tb_safety_watchdog`` checks that a fire with the source
disabled leaves ``fault_pend`` low and that an enabled fire raises it in the
fire cycle and the two after it. ``fault_pend``'s use by the Q-channel is
checked at the top level (Q-channel page, Verification).
