Register block (lsn_regs)
=========================

``lsn_regs`` decodes the APB register map (registers page), holds the control
registers of the host side, collects interrupt events and forwards the safety
range 0x080..0x1FF to ``lsn_safety``. It runs entirely in the core domain
(``clk``, ``rst_n``); the APB crossing ``lsn_apb_cdc`` delivers one transfer at
a time as a pulse and waits for a response pulse.

Ports
-----

::

  input         clk, rst_n
  // core side of lsn_apb_cdc: one transfer in flight at most
  input         req_ev             // pulse: req_* valid in this cycle
  input         req_write
  input  [11:0] req_addr
  input  [31:0] req_wdata
  input  [3:0]  req_strb
  output        rsp_ev             // pulse, from a flop, 3 cycles after req_ev
  output [31:0] rsp_rdata          // from a flop, held until the next rsp_ev
  output        rsp_slverr
  output        apb_busy           // a transfer is between req_ev and rsp_ev
  // lsn_seq register group
  output        job_push           // pulse: push job_head
  output [39:0] job_head           // {JOB_HEAD_HI, JOB_HEAD_LO[31:7], 7'b0}
  input         job_full
  input  [2:0]  job_count
  output        sw_abort           // pulse
  output [31:0] drain_limit
  input         seq_busy
  input         seq_drain_tmo
  input         irq_layer_ev, irq_chain_ev, irq_abort_ev, irq_error_ev
  input         last_ev
  input  [31:0] last_status
  input  [39:0] last_desc
  input  [31:0] last_out_bytes, last_out_crc, last_kernel_crc
  // block status
  input         units_idle         // every unit idle, nothing outstanding
  input  [1:0]  qch_state          // from lsn_qch
  input         mbist_en           // top-level MBIST port enable (raw)
  input         irq_fault_ev       // from lsn_safety
  // control fields to other units (register outputs)
  output        cg_disable
  output        qch_accept_after_chain
  output [31:0] watchdog_limit
  output [31:0] axi_timeout
  output        mbist_port_enable
  // register port of lsn_safety
  output        sreg_wr, sreg_rd   // one-cycle strobes
  output [11:0] sreg_addr
  output [31:0] sreg_wdata
  output [3:0]  sreg_strb
  input  [31:0] sreg_rdata         // valid the cycle after sreg_rd / sreg_wr
  input         sreg_slverr        // same cycle as sreg_rdata
  // interrupt
  output        irq                // level from a flop
  output        irq_pend           // to lsn_qch: an interrupt event or an
                                   // irq change in flight (no flop)

Pipeline
--------

An access takes three cycles; there is no backpressure because the crossing
never sends a second request before the response.

==========  ================================================================
cycle       action
==========  ================================================================
T           ``req_ev``: the request is registered (stage 1 flops)
T+1         decode from the stage 1 flops. Local write: the register is
            written at the end of T+1. Pulses ``job_push`` / ``sw_abort``
            are registered and are high in T+2. Local read data and the
            local error flag are registered (stage 2). A safety-range
            address drives ``sreg_wr`` or ``sreg_rd`` in T+1 from the stage 1
            flops; lsn_safety writes at the end of T+1
T+2         lsn_safety's registered ``sreg_rdata`` / ``sreg_slverr`` are
            valid; the response flops take either them or the local stage 2
            data
T+3         ``rsp_ev`` high for one cycle with ``rsp_rdata``, ``rsp_slverr``
==========  ================================================================

``apb_busy`` is high in T+1..T+3 (from flops). Reads sample status inputs in
T+1. Local decoding is a compare of the 12-bit address against constants and
a 22-way read multiplexer: one stage at 2.0 ns.

Registers and their sources
---------------------------

* ID and CONFIG0..2 are constants from ``lsn_defs.vh``.
* CTRL: ABORT writes make ``sw_abort``; QCH_ACCEPT_AFTER_CHAIN and CG_DISABLE
  are flops driving ``qch_accept_after_chain`` and ``cg_disable``.
* STATUS: BUSY = ``seq_busy``; IDLE = ``!seq_busy && units_idle``;
  DRAIN_TIMEOUT = ``seq_drain_tmo``; JOB_COUNT, JOB_FULL from seq; QCH_STATE
  from lsn_qch. All read live.
* DOORBELL: in T+1, with ``job_full`` low, ``job_push`` is high in T+2 and
  ``job_head`` holds the head; with ``job_full`` high the transfer gets
  PSLVERR and nothing is pushed. Only lsn_regs pushes, so ``job_full`` cannot
  rise between T+1 and T+2.
* DRAIN_LIMIT, WATCHDOG_LIMIT, AXI_TIMEOUT: flops driving ``drain_limit``,
  ``watchdog_limit``, ``axi_timeout``.
* IRQ_STATUS: bit n is set in the cycle after its event pulse
  (``irq_layer_ev``, ``irq_chain_ev``, ``irq_abort_ev``, ``irq_error_ev``,
  ``irq_fault_ev`` for bits 0..4); next value
  ``(status & ~clear) | events``, so an event in the cycle of a clearing
  write wins. ``irq`` is a flop of ``|(IRQ_STATUS & IRQ_ENABLE)``: an event in
  cycle E raises ``irq`` in E+2; a clearing write in T+1 drops it in T+3.
* ``irq_pend = (|events) || (irq != |(IRQ_STATUS & IRQ_ENABLE))``,
  combinational from the event inputs and the flops: an interrupt event is at
  the inputs, or ``irq`` has not yet taken the OR. An event in cycle E keeps
  it high in E, and in E+1 when the event changes ``irq``; a write in T+1
  that changes the OR (a clearing write, or IRQ_ENABLE) keeps it high in
  T+2. It is low in a cycle only when ``irq`` already has the level that
  IRQ_STATUS and IRQ_ENABLE give and no event is on its way to them. It
  holds back the Q-channel's accept (Q-channel page, Pin levels at the
  accept).
* LAST_*: flops loaded from the ``last_*`` inputs in a cycle with
  ``last_ev``; reset to 0 (LAST_STATUS.CODE = LSN_ST_NONE before any layer).
* MBIST_CTRL: PORT_ENABLE drives ``mbist_port_enable``; ACTIVE reads
  ``mbist_port_enable && mbist_en``.

Reset values are those of the register table. Control flops are reset; the
LAST_* and JOB_HEAD flops are reset too because their reset value is visible.

Errors
------

Unmapped local addresses, addresses with bits 1:0 not zero and a DOORBELL
write while full give ``rsp_slverr`` and read data 0; the write has no
effect. In the safety range, lsn_safety decides ``sreg_slverr``.

Verification
------------

``dv/sva/lsn_regs_chk.sv`` (bound) checks: ``rsp_ev`` exactly three cycles
after ``req_ev`` and never otherwise, one-cycle ``job_push``, ``sw_abort``,
``sreg_wr``, ``sreg_rd`` and ``rsp_ev``; no push with ``job_full`` high; no
request while ``apb_busy``; ``irq`` equal to the previous cycle's
``|(IRQ_STATUS & IRQ_ENABLE)``; an IRQ_STATUS bit falls only after a
clearing write, and an event always sets its bit. On ``irq_pend``:
``a_irq_pend_event``, high in every cycle with an interrupt event at the
inputs; ``a_irq_pend_complete``, ``irq`` unchanged at the edge after a cycle
with ``irq_pend`` low. Unit tests (written from this page and the registers
page) drive the crossing side with random legal transfers and random PSTRB,
every register, unmapped addresses, DOORBELL with the queue full, interrupt
events against W1C writes, and reset in the middle of a transfer.

The bench's model (``regs_env.svh``) gives ``irq_pend`` from this page's
definition and compares it with the output in every cycle of every register
test. ``tb_regs_irq`` adds per source: an event with the source enabled and
``irq`` low, disabled, and enabled with ``irq`` already high (``irq_pend``
low in the cycle before, high in the event's cycle E, high in E+1 exactly
when ``irq`` changes in E+2, low in E+2 and E+3); IRQ_STATUS clears and
IRQ_ENABLE writes that change the OR (high in T+2 only, ``irq`` changing)
and an IRQ_ENABLE write and an IRQ_STATUS clear that do not (low
throughout). Its random part must see ``irq_pend`` high in at least 50
cycles with an event and 50 for a level change alone. ``irq_pend``'s use by
the Q-channel is checked at the top level (Q-channel page, Verification).
