Integration guide
=================

This page is for the SoC integrator: the ports of ``lsn_npu``, clocks and
resets, the clock-domain crossings, interrupt and fault semantics, the
Q-channel, test ports and timing-constraint notes. The build status of each
feature is in the README and the known-issues list.

Top-level parameters
--------------------

``lsn_npu`` has no parameters of its own. It holds the two reset
synchronizers and the layout partitions of the partitions page, and no other
logic: the host side (``lsn_part_host``, which connects its bus,
sequencer, read DMA and write DMA partitions: crossings, registers,
Q-channel, safety; sequencer; DMAs), the input side (``lsn_part_input``), one
``lsn_part_slice`` per slice and the PRE side (``lsn_part_preside``: the
kernel loader, a column partition per slice, PRE's reduction and its
encoder). Every signal between two partitions leaves a flip-flop;
the ports of ``lsn_npu`` are driven as this page says. The configuration is chosen by one
define on the tool command line: ``LSN_CFG_FRONT_CAMERA`` (default) or
``LSN_CFG_DRIVER_MONITOR``; the file lists ``rtl/lsn_fc.f`` and
``rtl/lsn_dm.f`` set it. ``DW`` below is 128 (front-camera) or 64
(driver-monitor).

Ports
-----

================  ====  ======  =====  ====================================================
port              dir   width   clock  meaning
================  ====  ======  =====  ====================================================
clk_bus           in    1       --     AXI and APB clock, 400 MHz
rst_bus_n         in    1       async  bus-domain reset, active low
clk_core          in    1       --     core clock, 500 MHz
rst_core_n        in    1       async  core-domain reset, active low
m_axi_arid        out   4       bus    read ID (one per outstanding burst)
m_axi_araddr      out   40      bus    byte address
m_axi_arlen       out   8       bus    beats - 1, at most 15
m_axi_arsize      out   3       bus    full beat (4 on front-camera, 3 on driver-monitor)
m_axi_arburst     out   2       bus    INCR (2'b01)
m_axi_arlock      out   1       bus    0
m_axi_arcache     out   4       bus    4'b0010 (normal non-cacheable, non-bufferable)
m_axi_arprot      out   3       bus    3'b000
m_axi_arqos       out   4       bus    0
m_axi_arvalid     out   1       bus
m_axi_arready     in    1       bus
m_axi_rid         in    4       bus
m_axi_rdata       in    DW      bus
m_axi_rresp       in    2       bus    SLVERR and DECERR are reported as faults
m_axi_rlast       in    1       bus
m_axi_rvalid      in    1       bus
m_axi_rready      out   1       bus
m_axi_awid        out   4       bus
m_axi_awaddr      out   40      bus
m_axi_awlen       out   8       bus
m_axi_awsize      out   3       bus
m_axi_awburst     out   2       bus    INCR
m_axi_awlock      out   1       bus    0
m_axi_awcache     out   4       bus    4'b0010
m_axi_awprot      out   3       bus    3'b000
m_axi_awqos       out   4       bus    0
m_axi_awvalid     out   1       bus
m_axi_awready     in    1       bus
m_axi_wdata       out   DW      bus
m_axi_wstrb       out   DW/8    bus    partial on a stream's last beat; zero after abort
m_axi_wlast       out   1       bus
m_axi_wvalid      out   1       bus
m_axi_wready      in    1       bus
m_axi_bid         in    4       bus
m_axi_bresp       in    2       bus
m_axi_bvalid      in    1       bus
m_axi_bready      out   1       bus
s_apb_psel        in    1       bus    APB4 target, 4 KB window
s_apb_penable     in    1       bus
s_apb_pwrite      in    1       bus
s_apb_paddr       in    12      bus
s_apb_pwdata      in    32      bus
s_apb_pstrb       in    4       bus    byte strobes, honoured on writes
s_apb_pprot       in    3       bus    not decoded
s_apb_prdata      out   32      bus
s_apb_pready      out   1       bus    low until the core domain answers
s_apb_pslverr     out   1       bus    unmapped address, doorbell on a full queue
irq               out   1       bus    level, from a bus-domain flop
fault_ce          out   1       core   correctable fault, level from a flop
fault_ue          out   1       core   uncorrectable fault, level from a flop
qreq_n            in    1       async  Q-channel request, synchronized into the core domain
qaccept_n         out   1       core
qdeny             out   1       core
qactive           out   1       both   OR of a core flop and a bus flop (Q-channel page)
scan_en           in    1       --     scan shift enable: RAM wrappers hold their contents
scan_mode         in    1       --     test mode: reset synchronizers bypassed, clock gates on
mbist_en          in    1       core   MBIST access (needs MBIST_CTRL.PORT_ENABLE)
mbist_id          in    8       core   RAM selected (registers page, MBIST identifiers)
mbist_addr        in    16      core
mbist_we          in    1       core
mbist_wdata       in    144     core   raw codeword, data in the low bits
mbist_rdata       out   144     core   raw codeword, LSN_MBIST_RD_LAT (4) cycles after the read
================  ====  ======  =====  ====================================================

Clocks and resets
-----------------

``clk_bus`` and ``clk_core`` are asynchronous to each other. Each reset is
asserted asynchronously and released synchronously by ``lsn_rst_sync`` in its
own domain; the two resets may be released in either order, and the block does
not start work before software rings the doorbell. ``scan_mode`` bypasses both
reset synchronizers and forces every clock gate on.

The two resets must be asserted together (one reset source, or both
asserted whenever either is): the AXI and APB crossings (common cells page,
asynchronous FIFO) keep their pointers in both domains, and a reset of one
domain alone leaves the other side's pointers and toggles behind. A bench
run that reset one domain alone showed the effects: with only the core
domain reset, the AXI crossing issued reads nobody requested (replays, and
reads from never-written FIFO entries with any length and address) and the
APB crossing replayed the last doorbell write; with only the bus domain
reset, reads were issued again and R beats nobody requested reached the
core. The block has no per-domain reset.

Bus attributes and what they imply
----------------------------------

* Every AXI access is issued with AxPROT 3'b000 (secure, unprivileged,
  data) and PPROT is not decoded: any APB requester that reaches the
  register window can point the DMAs at any address. In a system with
  secure and non-secure software, the interconnect must restrict the APB
  window to the software that owns the block, or override or filter
  AxPROT and the DMA's addresses.
* The write DMA may present W beats before their AW (AXI allows it): up to
  fourteen bursts' data before the first AW handshake on the bus, as an
  issued AW waits in the write DMA's AW skid buffer (2 entries), the bus
  partition's skid buffer (2), the AW crossing FIFO (8) and the crossing's
  output skid buffer (2) (write DMA page). An interconnect that cannot accept write data ahead of its
  address must be told so.
* After an abort, bursts already issued are completed with WSTRB all zero
  (write DMA page, Flush); otherwise only the last beat of an output
  stream has a partial strobe.
* An R beat whose ID has no outstanding burst, an RLAST on another beat than
  the burst's last (or missing on the last), and a B whose ID has no
  outstanding burst are outside the AXI protocol: the DMAs raise the AXI
  read-error or write-error source (ERR_FIRST_ADDR 0 for a response without
  an outstanding burst, the burst address for an RLAST mismatch; registers
  page, error sources). A beat or B without an outstanding burst is dropped
  and changes no client's data. A B or R that carries the ID of another
  outstanding burst cannot be told apart from that burst's own response and
  is not detected, except where it makes RLAST disagree with the burst
  length.
* With the AXI read-error source disabled in ERR_ENABLE, a SLVERR or
  DECERR on a kernel or input read is not reported and the returned data
  is used: leave that source enabled in a system that relies on it.

Clock-domain crossings
----------------------

==========================  ===============  ======================================
signal(s)                   direction        cell
==========================  ===============  ======================================
AXI AR channel              core to bus      lsn_async_fifo, depth 8
AXI R channel               bus to core      lsn_async_fifo, depth 16
AXI AW channel              core to bus      lsn_async_fifo, depth 8
AXI W channel               core to bus      lsn_async_fifo, depth 16
AXI B channel               bus to core      lsn_async_fifo, depth 8
APB request                 bus to core      toggle request through lsn_sync_2ff; payload held
                                             stable in bus-domain flops while it crosses
APB response                core to bus      toggle acknowledge through lsn_sync_2ff; payload
                                             held stable in core-domain flops
irq                         core to bus      lsn_sync_2ff
qreq_n                      async to core    lsn_sync_2ff
APB activity (qactive)      bus to core      lsn_sync_2ff into the core's qactive flop;
                                             the bus-domain flop also reaches the
                                             qactive pin directly, through its OR
                                             (Q-channel page)
rst_bus_n, rst_core_n       async            lsn_rst_sync per domain
==========================  ===============  ======================================

Nothing else crosses. The AR, AW and W channels leave the crossing through a
skid buffer on ``clk_bus`` (common cells page, lsn_axi_cdc), so every
``m_axi_*`` and ``s_apb_*`` output other than the constant AXI attributes
comes from a bus-domain flop.

The SDC (syn/) sets no clock groups: ``syn/lsn_cdc.sdc``, which the block's,
the bus unit's and the bus partition's constraints read, bounds every path
from one clock to the other with ``set_max_delay -ignore_clock_latency 2000``
in both directions (the smaller period: at most one period of the launching
and of the capturing clock) and sets the hold checks between them false (they
compare edges with no fixed relation; the synchronizers resolve the sampling),
and the setup checks through ``qactive`` from each clock to the other
(section Timing constraints).
The bounded paths are the Gray pointers of the five FIFOs into their
synchronizers, the FIFO storage read across the domain (AR, AW, W storage into
the bus-side skid buffers; R, B storage into the core-side skid buffers of the
bus partition), the APB hold flops into the core's copy and the core's
response flops into the bus side, and the toggles and levels into their
synchronizers. The clock trees are left out of the bound
(``-ignore_clock_latency``): the two trees have no phase relation.

Interrupt and faults
--------------------

``irq`` is high while any bit of IRQ_STATUS is set with its IRQ_ENABLE bit;
software clears it by writing ones to IRQ_STATUS. ``fault_ce`` and
``fault_ue`` are levels driven from core-domain flops, asserted within 16 core
cycles of the detection of an enabled error of their class (for an AXI
response error, counted from its handshake at the pins) and held until
software clears the class's bits in ERR_STATUS. On an uncorrectable fault the
block aborts the running layer, drains every outstanding AXI transaction and
returns to idle; a response that never comes leaves it in a reported
drain-timeout state that only reset leaves.

At a Q-channel accept the three levels are final: ``qaccept_n`` falls only
once every interrupt event and error report of the work that has ended has
reached the core-domain flops that drive ``irq``, ``fault_ce`` and
``fault_ue`` (Q-channel page, Pin levels at the accept). While ``clk_core``
is stopped they keep those levels: ``irq`` as IRQ_STATUS and IRQ_ENABLE give
it (high, for example, with CHAIN_DONE of the ended chain set and enabled),
``fault_ce`` and ``fault_ue`` as ERR_STATUS gives them. ``irq`` reaches its
pin through its synchronizer on ``clk_bus``, which keeps running.

Q-channel
---------

With ``qreq_n`` low and the block idle (no job queued, nothing outstanding, no
APB transfer), the block answers ``qaccept_n`` low and starts no work until
``qreq_n`` rises. While busy it answers ``qdeny``, or, when CTRL selects
accept-after-chain, it finishes the running chain, starts no new one and then
accepts. The block decides one core cycle after the synchronized ``qreq_n``
falls: it accepts, denies, or holds the request pending (``qaccept_n`` high,
``qdeny`` low, STATUS.QCH_STATE 1) until it accepts, or denies on a drain
time-out. Every accept waits until ``irq``, ``fault_ce`` and ``fault_ue`` have
their final levels (section Interrupt and faults), so a request that finds the
block idle while an event is still on its way to them is held pending and
accepted a few core cycles later (at most 5 after the pending state for one
event). A pending request that has spent 16 core cycles, since its chain
ended, waiting for those levels alone is denied, so enabled error events that
keep coming while the block is idle (a stuck parity fault, AXI responses that
no transaction awaits) cannot leave it unanswered; core cycles with an APB
transfer between them delay the deny but do not restart its count, so register
polling that leaves the APB idle between its transfers cannot keep a request
unanswered either (an accept and this deny both need a cycle without APB
activity). Of the error events, only the CE and UE events of sources enabled
in ERR_ENABLE hold an accept back: disabling a source whose events repeat lets
a request be accepted again. The SoC's controller may stop ``clk_core`` at the
core edge that lowers ``qaccept_n``. ``qactive`` is high while work is pending
or an APB transfer is in progress. An APB transfer raises it from the bus
cycle after PSEL rises also while ``clk_core`` is stopped after an accept, and
the transfer completes once ``clk_core`` runs (PREADY stays low until then);
nothing else is needed on PSEL.

QACTIVE is a level, and the SoC's controller must treat it as one (AMBA Low
Power Interface Specification, Q-Channel: QACTIVE high is a stimulus to leave
Q_STOPPED): when it sees ``qactive`` high in Q_STOPPED (it synchronizes
QACTIVE), it restarts the core clock and raises ``qreq_n``. ``qactive`` may
already be high when ``qaccept_n`` falls: the accept decision sees APB
activity through the synchronizer into the core, so a transfer whose PSEL
rises within about one bus cycle plus two core cycles before the decision is
accepted over; it waits for the core clock (PREADY low) and completes after
the clock runs again. ``qactive`` may also stay high after the clock has
stopped, and it is high for a few core cycles after the core reset is
released (Q-channel page, QACTIVE is a level). A controller that reacts only
to a rising edge of QACTIVE is not supported.

The Q-channel quiesces the block for stopping ``clk_core``. The SoC must not
remove power from the block or reset it while it may be addressed on APB (a
transfer to an unpowered block cannot complete), and ``clk_bus`` must run
while the block may be addressed.

Test ports
----------

``scan_en`` and ``scan_mode`` go to every partition without a register.
The MBIST port is sampled on ``clk_core``: one raw access per cycle to the RAM
that ``mbist_id`` selects (registers page, MBIST identifiers), only
while MBIST_CTRL.PORT_ENABLE is set. The host side's write DMA partition
registers the request once for each host-side partition, each slice and the
kernel loader; the pixel-memory, column and PRE reduction partitions
register their own copies from the port, one per group of RAMs (partitions
page, MBIST bus copies). Each partition registers its read data on the way
back, so a read presented in cycle T returns its
codeword on ``mbist_rdata`` in cycle T+4 (``LSN_MBIST_RD_LAT`` of
``lsn_defs.vh``) and ``mbist_rdata`` is zero in every other cycle; a write
presented in cycle T is done at the end of T+1. Accesses may follow each
other in consecutive cycles. A read returns every write presented in an
earlier cycle. MBIST accesses are neither in the Q-channel's accept condition
nor in ``qactive``: run MBIST in Q_RUN with ``clk_core`` running.

Timing constraints
------------------

``syn/lsn_npu.sdc`` is the block's SDC: ``clk_core`` at 2.0 ns, ``clk_bus``
at 2.5 ns, the crossing bounds above (it reads ``syn/lsn_cdc.sdc`` from beside
itself, or from the path in the environment variable ``LSN_CDC_SDC`` where a
tool reads a copy of it elsewhere), and port delays relative to each port's
clock. The bus class is the AXI and APB ports and ``irq`` (``clk_bus``); the
core class is the Q-channel, the faults and the MBIST port (``clk_core``;
``qreq_n`` is asynchronous and enters a synchronizer, and takes the core
budgets so that its wire stays short). ``qactive`` is in both classes: it is
the OR of a core flop and a bus flop, and takes the core class's output
budgets on ``clk_core`` for its core source and the bus class's on
``clk_bus`` for its bus source (``set_output_delay -add_delay`` keeps both).
``syn/lsn_cdc.sdc`` sets false the two setup checks of a source against the
other clock's output delay (``set_false_path -setup -from clk_core -through
qactive -to clk_bus`` and the same from ``clk_bus`` to ``clk_core``), with
its reason: that view is no transfer between the clocks; no flop of the block
captures ``qactive`` and the SoC's controller synchronizes it, so the
crossing bound does not apply. Budgets, as fractions of the period:

=======  ======  ======  ==================================================
ports    max     min     what the SoC side must provide
=======  ======  ======  ==================================================
inputs   0.30    0.05    its flop and wire deliver within 0.30 of the edge;
                         the input changes no earlier than 0.05 after it
                         (the partition holding the port was laid out
                         against the same 0.05)
outputs  0.30    -0.05   its wire and flop setup take at most 0.30 (the
                         output settles within 0.70); its flop may need the
                         output held 0.05 after the edge (hold time and
                         clock skew)
=======  ======  ======  ==================================================

Every input, the test ports and resets included, is driven as by a ``BUFx4``;
every output drives 5 fF (a buffer input of 0.5 fF and about 25 um of wire at
the platform's 0.17 fF/um: a register slice beside the block). ``scan_en``,
``scan_mode`` and both resets are false paths: they change only in test mode
or reset, and the reset synchronizers release the resets synchronously. Every
timing exception carries its reason in the file.
