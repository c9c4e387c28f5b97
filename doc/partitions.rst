Partitions and registered boundaries
====================================

The block is laid out in partitions (architecture section 12): the host
side, the input side, per slice one slice-controller partition and
``LSN_MG_NUM`` = 8 MAC-group partitions, and the PRE side: the kernel loader, one
column partition per slice, PRE's reduction and its encoder. This page fixes the
partition wrappers, what crosses between them, the boundary cells that carry
it, the latency each boundary adds and the timing budgets of the layout. It
is the contract for ``rtl/top``; the unit pages and the interfaces page are
unchanged inside a partition.

Rule
----

Every output port of a partition wrapper that goes to another partition is
the output of a flip-flop, with no logic between the flop and the port. An
input port may feed logic; the partition's own paths from its inputs are
timed with an input delay in its layout. The top level ``lsn_npu`` holds the
two reset synchronizers and wires; it has no other logic. Output ports that
are top-level ports of ``lsn_npu`` (AXI, APB, ``irq``, ``fault_*``, the
Q-channel) follow the integration page, not this rule. One partition
output is not a flop's: the MAC group's ``mbist_rdata`` is its kernel banks'
raw MBIST read data (macro outputs through the read-select gates), which the
slice controller registers (section Slice: controller and MAC groups); a
flop in the group would add a cycle to the MBIST read latency. The
``mbist_rdata`` outputs of ``lsn_part_pcol`` and ``lsn_part_kload`` are
exempt for the same reason: their RAMs' raw read data, which
``lsn_part_pact`` ORs and registers (section PRE side), and the
``hbr_mbist_rdata`` output of ``lsn_part_rdma_stg``: the head-buffer RAM's
raw read data, which ``lsn_part_rdma_rsp`` ORs with the ROB's and registers
(section Read DMA: request side, response side and staging side), and the
``trk_mbist_rdata`` output of ``lsn_part_idp``: the tracker RAM's raw read
data, which ``lsn_part_pmem`` ORs with the pixel memory's and registers
(section Input side, IDP-control partition). ``make elab``
checks the rule on each wrapper in both configurations and fails on any
partition output driven by anything but a flop, apart from those exemptions.

The cell figures of the sections below are the estimates each cut was
designed with. The measured sizes are on the synthesis page (make synth-dm
on commit a0c070f, cells per partition): every partition is within the
40,000-cell limit except lsn_part_pmem (51,711) and lsn_part_pred
(42,267), which needed a further cut. Both cuts are built: the pixel-memory
partition's (section Input side, IDP-control partition: ``make synth-unit`` on
commit 8113096 puts lsn_part_pmem at 31,500 cells and lsn_part_idp at 19,931)
and PRE's (lsn_part_pred and lsn_part_pact, section PRE side, measured alone at
15,206 and 29,549 cells by make synth-unit on commit 34ae796).

Wrappers (rtl/top)
------------------

=================  ==========================================================
module             contents
=================  ==========================================================
lsn_part_host      no layout and no logic of its own: lsn_part_bus,
                   lsn_part_seq, lsn_part_rdma and lsn_part_wdma, connected
                   by wires (section Host side)
lsn_part_bus       the APB and AXI crossings (both clocks), the register
                   block, the Q-channel, the synchronizers, safety with its
                   error-event vector and injection routing, the collection of
                   the datapath events, one skid buffer at the core end of
                   each AXI channel
lsn_part_seq       the sequencer, the layer-error code, the control copies
                   for every datapath partition, the descriptor-slot
                   injection filter, the skid buffers of its descriptor and
                   write-back links
lsn_part_rdma      no layout and no logic of its own: lsn_part_rdma_req,
                   lsn_part_rdma_rsp and lsn_part_rdma_stg, connected by
                   wires; its ports are those of the read DMA partition
                   before the cut (section Read DMA: request side, response
                   side and staging side)
lsn_part_rdma_req  lsn_rdma_req (stream set-up, burst generators, client
                   clears, slot policy, allocation register, AR buffer), the
                   descriptor request's receiving skid buffer, the read DMA
                   partitions' idle flop
lsn_part_rdma_rsp  lsn_rdma_rsp (slot table, R write stage, timeout scan,
                   ROB, descriptor and kernel ports), the skid buffers of R,
                   the descriptor beats and the kernel stream, the ROB
                   injection filter, the event and MBIST read-data registers
lsn_part_rdma_stg  lsn_rdma_stg (head-buffer RAM, staging regions, group
                   output FIFOs and ports), the group-stream sender
lsn_part_wdma      the write DMA, the word-stream receiving skid buffer, the
                   write-buffer injection filter, the skid buffers of its AW,
                   W, B and write-back links, the MBIST bus copies of the
                   host side, the slices and the kernel loader and the MBIST
                   read-data combiner
lsn_part_input     no layout and no logic of its own: one lsn_part_unpack,
                   one lsn_part_pmem, one lsn_part_idp, ``LSN_NFSM`` = 8
                   lsn_part_rowfsm and one lsn_part_alloc, connected by
                   wires (section Input side)
lsn_part_unpack    the group-stream receiver, the unpacker's parser and line
                   assembly, the write-queue link register and credits, the
                   tracker-write register, the format and overflow events
lsn_part_pmem      the unpacker's write queue and writer position, pixmem,
                   the registered grants and read-return registers of the
                   pixel memory, its injection filter, the MBIST bus copies
                   of its banks, the pixel-memory event register, the
                   queue's busy flop and the input side's MBIST read-data
                   register (section Input side, IDP-control partition)
lsn_part_idp       the IDP control (stripes, lookups, writer position) with
                   its copy flops to the row FSMs, trk with its injection
                   filter and MBIST bus copy, the eight pixel FIFOs and
                   their pop flops, the IDP merge, and the input side's
                   status and tracker-event output register
lsn_part_rowfsm    one IDP row FSM (fetch lanes, read port, stage F, channel
                   pipeline) and its status output flops; one module for all
                   eight, no per-instance input
lsn_part_alloc     alloc and the lane senders (lsn_bnd_lane_tx), the
                   allocator's idle flop
lsn_part_slice     no layout and no logic of its own: one lsn_part_sctl and
                   eight lsn_part_macgrp of one slice, connected by wires;
                   one instance per slice, parameter SLICE_IDX
lsn_part_sctl      lsn_ctrl on its clock gate, the lane receiver, the
                   controller-parity injection filter, the hand-off credit
                   input, the combining of the slice's MAC groups; one module
                   for every slice: ``slice_idx`` is an input tied by
                   lsn_part_slice (and passed to lsn_ctrl)
lsn_part_macgrp    two MAC blocks with their kernel banks, the group's copy
                   registers of the broadcast and of the kernel-write bus, its
                   clock gate and kernel-bank injection filter; one module for
                   every group of every slice: ``slice_idx`` and ``grp_idx``
                   are inputs tied by lsn_part_slice
lsn_part_kload     lsn_kmem_loader (with lsn_kmem_wexp), PRE's bias file
                   (lsn_pre_biasrf) and its parity injection filter, the
                   kernel stream's receiving skid buffer, one kernel-write
                   bus copy per slice (section PRE side)
lsn_part_preside   no layout and no logic of its own: lsn_part_kload, one
                   lsn_part_pcol per slice, lsn_part_pred, lsn_part_pact and
                   lsn_part_penc, connected by wires; its ports are those of
                   the former PRE partition (section PRE side)
lsn_part_pcol      the column buffers of one slice (16 RAMs, their SEC-DED
                   encoders), their read and decode (stages s2, s3), the
                   MBIST bus copies of its RAMs; one
                   module for every slice: ``slice_idx`` is an input tied
                   by lsn_part_preside (section PRE side)
lsn_part_pred      PRE's scheduler, fill counts, chunk-slot counter and
                   ``credit_ret`` flops, the lane select, reduction tree and
                   bias add (its register is the unit link to
                   lsn_part_pact), the final SEC-DED event merge, the pass
                   done and the PRE side's status levels
lsn_part_pact      PRE's activation partition: the unit link's receiving
                   register, rounding, shift, saturation and ReLU, the pool
                   state, the chunk FIFO with its read pipeline, the chunk
                   link's sender, the chunk-slot return, the SEC-DED event
                   register of its RAMs and the injection filter, the MBIST
                   bus copies of its RAMs and the PRE-side MBIST read-data
                   register
lsn_part_penc      PRE's output path (aligner, encoder, pack) and the
                   word-stream skid buffer
=================  ==========================================================

Control from the host side
--------------------------

seq drives ``layer_start``, ``pass_start`` and ``flush`` from flops (each the
decode of its next state, registered) and ``layer_cfg`` / ``pass_cfg`` from
registers. Each pulse leaves seq as ``LSN_CP_NUM`` = 6 copies
(``layer_start_cp``, ``pass_start_cp``, ``flush_cp``), every copy a flop of
its own loaded with the same next-state decode (kept apart in synthesis), so
all copies are high in the same cycle and each drives one load group only:
``LSN_CP_RDMA`` (the read DMA), ``LSN_CP_WDMA`` (the write DMA),
``LSN_CP_BND`` (the host-side boundary cells: the group-stream sender and
the skid buffers' clear window), ``LSN_CP_INP``, ``LSN_CP_PRE`` and
``LSN_CP_SLC`` (the copy flops of the input side, of PRE and of the slices).
A copy a group does not use (layer_start of the read DMA, the boundary cells
and the input side; pass_start of the boundary cells) has no load and is
removed by synthesis. ``lsn_part_seq`` registers one copy of the three
pulses per receiving partition (input, PRE side, each slice) from its group's
copy, so every datapath unit sees them ``LSN_BND_CTL_LAT`` = 1 cycle after
the host-side units (rdma, wdma), as before the copies. The configuration buses leave seq's registers unregistered again:
they are stable from before ``layer_start`` / ``pass_start`` until the
layer / pass ends.

Status levels (``kl_pass_done``, ``idp_pass_done``, ``pre_pass_done``, the
idle levels, ``trk_resident``) come back through one output flop of their
partition. seq therefore samples the pass-done levels only from
``LSN_BND_DONE_LAT`` = 4 cycles after its ``pass_start``: pass_start (cycle
T, seq) -> datapath unit (T+1) -> the unit clears its done flop (T+2) ->
partition output flop (T+3) -> seq, with one cycle of margin. The drain
after flush already waits at least 32 cycles before it reads the idle
levels.

Clear windows
-------------

A boundary cell is cleared by a window, not by the flush pulse alone:
``LSN_BND_CLR_LEN`` = 3 cycles starting with the flush as its own partition
sees it (``lsn_bnd_clr`` stretches the pulse). The host side sees flush in
cycle T and the datapath partitions in T+1, so the host-side cells are
cleared in T..T+2 and the datapath cells in T+1..T+3. Anything in flight on
a link when the flush arrives is dropped by one end or the other, and every
credit counter ends at its full value with the receiving buffer empty. A
clear wins over a push, a pop and a credit in the same cycle.

On a valid/ready link from the host side to a datapath partition the
receiver's window has to be open in the cycle the sender is cleared: a
sender cleared in T withdraws its offered beat in T+1 without a handshake,
which the receiver may only see inside its window. The kernel stream is the
one such link (rdma -> host skid -> kernel-loader skid): the host side sends ``kd_clr``
(seq's ``LSN_CP_BND`` flush copy, the flop that opens the host-side window)
with the link, and the kernel-loader partition's receiving skid buffer is cleared by
the window of ``kd_clr`` (T..T+2) as well as by its own (T+1..T+3), so both
ends of the link open their windows in cycle T. This matters when the
loader has stopped taking beats at the flush (state ERR after a kernel
format error; any back-pressure): the host skid buffer is then full and
offering. The word stream runs the other way and needs nothing: its sender
(lsn_part_penc, T+1..T+3) withdraws at the earliest in T+2, inside the host-side
receiver's window T..T+2.

Group stream (rdma -> unpack)
-----------------------------

The unpacker selects the group it parses (``in_sel``) and takes beats of it
in the same cycle; that zero-latency selection stays inside the input side.
The link carries beats of any group, tagged, under per-group credits.

``lsn_bnd_grp_tx`` (host side), between rdma's group ports and the link:

* per group g a credit counter, reset and cleared to ``LSN_BND_GRP_DEPTH``;
* each cycle it picks one group g with a head beat (rdma ``in_avail[g]``), a
  credit, and no clear window open, preferring ``gx_rsv_grp`` (the group the
  unpacker parses) and otherwise round-robin; it drives rdma ``in_sel = g``
  and ``in_ready``; a taken beat goes to the output flops
  ``gx_valid``, ``gx_grp``, ``gx_data``, ``gx_end`` and uses one credit;
* a credit pulse ``gx_credit[g]`` adds one, used in the same cycle;
* ``gx_done[g]`` (the unpacker's ``in_grp_done``, through the input side's
  output flop) opens a clear window for group g: the counter is set full,
  g is not picked and its credits are ignored. ``gx_done`` is passed on to
  rdma's ``in_grp_done``, which drops the rest of the group as before, and
  ``gx_rsv_grp`` to rdma's ``rsv_grp`` (the slot kept for the parsed group);
* ``tx_idle``: every counter full and no beat in the output flops.

``lsn_bnd_grp_rx`` (input side), between the link and the unpacker:

* per group a FIFO of ``LSN_BND_GRP_DEPTH`` beats (flops) fed by the link;
* the unpacker's port is unchanged: ``in_valid``, ``in_data``, ``in_end``
  show the head of FIFO ``in_sel`` and ``in_ready`` pops it;
* a pop sends ``gx_credit[g]`` through a flop;
* the unpacker's ``in_grp_done[g]`` opens a clear window for g on this side:
  FIFO g is emptied, link beats of g are dropped and no credit of g is sent.
  In the cycle the window opens the unpacker has finished with g;
* ``rx_idle``: every FIFO empty.

rdma gains two ports: ``in_avail[NGRP-1:0]`` (group g has a head beat; the
``in_valid`` it would show with ``in_sel = g``) and ``rsv_grp[2:0]`` (slot
policy: the group kept a slot, formerly ``in_sel``). Credit loop: a credit
used in cycle n returns for use in cycle n+4 with an unpacker taking one
beat a cycle, so ``LSN_BND_GRP_DEPTH`` = 4 keeps one beat per cycle.

Lane links (alloc -> slices)
----------------------------

alloc's lane FIFOs stay in the input side; each slice gets its own copy of
its lane's entries, so the slices of one lane no longer share a head and a
pop.

``lsn_bnd_lane_tx`` (input side, one for all C slices):

* per slice s a credit counter, reset and cleared to ``LSN_BND_LANE_DEPTH``;
* lane j (0 <= j < K, K from ``layer_cfg`` CLUSTER_LOG2) pops alloc's lane
  head (``sl_valid[j]``, ``sl_entry[j]``, ``sl_pop[j]``) when every slice s
  with ``s mod K == j`` has a credit; the entry goes to the output flops
  ``lx_valid[s]``, ``lx_entry[s]`` of each of those slices (one flop copy per
  slice) and uses one credit of each. ``sl_pop[s]`` for s >= K is zero;
* ``lx_credit[s]`` adds one, used in the same cycle;
* ``tx_idle``: every counter full and no entry in the output flops.

``lsn_bnd_lane_rx`` (slice-controller partition):

* a FIFO of ``LSN_BND_LANE_DEPTH`` entries fed by ``lx_valid``/``lx_entry``;
* the controller's lane port is unchanged: ``sl_valid``, ``sl_entry`` show the FIFO
  head and ``sl_pop`` pops it; a pop sends ``lx_credit`` through a flop;
* ``rx_idle``: FIFO empty. The slice's ``slice_idle`` output is the
  controller's idle, ``rx_idle`` and the MAC groups' idle levels, registered
  in the slice-controller partition.
* A slice that holds no output map in the pass pops its entries too: its
  controller discards every entry in the cycle it reaches the FIFO head
  (controllers page, lsn_ctrl: an unassigned slice's ``sl_pop`` is
  ``sl_valid`` outside a flush cycle), so its credits come back and the lane
  keeps moving. The assignment rule is the controller's alone;
  ``lsn_part_slice`` connects ``sl_pop`` to the receiver unchanged. The
  links of such a slice still carry every entry of its lane. The bound
  checker ``lsn_part_slice_chk`` asserts that an entry at the head of an
  unassigned slice's receiver is popped in the same cycle (outside the clear
  window), so the slice returns each credit one cycle after the entry
  arrived, as a slice that pops every cycle.

Credit loop: four cycles with a slice that pops every cycle;
``LSN_BND_LANE_DEPTH`` = 4.

Kernel stream and word stream
-----------------------------

Both are valid/ready streams with one ``lsn_skid_buf`` at each end: the
sender's skid buffer drives valid and payload from flops, the receiver's
drives ready from a flop. Kernel stream: rdma -> skid (host) -> skid
(lsn_part_kload) -> loader; payload ``{kd_gen, kd_last, kd_data}``. Word stream: PRE ->
skid (lsn_part_penc) -> skid (host) -> wdma; payload ``{wd_last, wd_count,
wd_words}``. Each skid buffer is cleared by its partition's clear window;
the kernel stream's receiver in lsn_part_kload also by the window of
``kd_clr`` (section Clear windows).
The order between ``pre_pass_done`` and the words is kept: wdma reports its
pass done only after it has taken ``wd_last``.

Kernel-pass command and replies (sequencer page, Kernel passes): the host
side sends ``kp_start`` through one copy flop (``pre_kp_start``, in the same
stage as ``pre_pass_start``, so the loader sees both pulses in one cycle when
they come together) and ``kp_np_m1``, ``kp_half``, ``kp_last`` unregistered
from seq's command registers (stable from ``kp_start`` to the next one).
The loader's ``kl_kend`` and ``kd_stop`` leave lsn_part_kload from one
flop each, like ``kl_pass_done``, and go to seq and rdma with no further
flop; its format event ``kf_ev`` / ``kf_addr`` leaves from a flop and is
registered once more on the host side, like the other datapath events.

Kernel-write bus (loader -> slices)
-----------------------------------

``lsn_part_kload`` registers the kernel-write bus (``kw_valid``, ``kw_slice``,
``kw_be``, ``kw_addr``, ``kw_half`` as ``slc_kwr_half``, ``kw_data``) and
``kl_pass_done`` once per slice, in
the same stage, so a slice never sees the pass's kernels done before the
last write. Each slice's copy goes to its eight MAC groups (wires); a group
takes a beat for its slice with a byte enable of its blocks into its own
copy register (the slice's former kernel-write register, same stage) and
writes its banks from there. The column hand-off (``hand_valid``,
``hand_data``) already leaves the MAC blocks from flops; ``credit_ret`` leaves
PRE's credit flops in lsn_part_pred, one per slice (cleared by flush), and
goes to the port with no further stage (section PRE side), so a credit returns as fast as without the boundary
(an extra stage was measured to cost write-beat utilization: 96.16% against
99.63%, ``make perf``, front-camera).

Events, injection, performance and MBIST
----------------------------------------

* Error events and their addresses, ``inj_done`` pulses, the performance
  and progress levels leave their partition through flops; a fault reaches
  ``fault_ce`` / ``fault_ue`` two cycles later than with no boundary (the
  requirement's 16-cycle limit is still met; the safety page gives the
  figure). The combining of slice events (OR, lowest slice's address) and
  of the ``mac_active`` count moves to the host side. There the event
  collection (``lsn_host_collect``, in ``lsn_part_bus``) registers every
  datapath event once; its ``ev_pend``, the OR of the enabled CE and UE
  events at its inputs (the bus partition's ports, each gated with its
  source's bit of safety's ``pend_en``, a flop copy of ERR_ENABLE's CE and
  UE bits; not the format, overflow and kernel-format events, which reach
  no pin), holds back the Q-channel's accept while such an event is not yet
  in that register (Q-channel page, Pin levels at the accept). ``pend_en``
  runs from ``lsn_host_safety`` to ``lsn_host_collect`` inside
  ``lsn_part_bus`` and is not a partition port.
* ECC and parity injection requests are levels from safety held until
  ``inj_done``. With the boundary the unit would see the request for a few
  cycles after its ``inj_done`` and could inject again. ``lsn_bnd_inj``, in
  the receiving partition, takes the request, safety's ``inj_once`` level
  and the unit's ``inj_done``: with ``inj_once`` set, once an ``inj_done``
  has passed it masks the request until the request has been seen low.
  Without ``inj_once`` it passes the request through.
* The kernel banks (kind KM) are in every MAC group and the controllers
  (parity target CTRL) in every slice-controller partition, and each
  partition sees the request at the same time. With ONCE set only one copy
  may take it. Controller parity: every slice controller has a filter with
  ``ONCE_TAKE`` = 1, fed with the request held at zero while ``once`` is
  high unless its tied ``slice_idx`` is 0 (the same behaviour as
  ``ONCE_TAKE`` = 0 in slices 1 to C-1, with one module for every slice).
  Kernel banks: every MAC group has a filter with ``ONCE_TAKE`` = 1, fed with
  the request held at zero while ``once`` is high unless the group's tied
  slice index is 0 (likewise, one module for every group). Every group of a slice registers every kernel-write beat
  of its slice (and writes the banks whose byte enable is set), so the eight
  groups of slice 0 see each beat in the same cycle; a group's done is a
  registered beat of its slice with a request, also when none of its own
  banks is in the beat, so all eight filters mask from the same cycle. So a
  ONCE request is consumed by exactly one slice on one beat (every bank that
  beat writes, as with one slice partition), and once. Slice 0 holds map 0
  of every pass, so its kernel banks are written in every pass (the pass's
  first weight beat, c = 0, ky = kx = 0, chunk 0, is slice 0's) and a ONCE
  kernel-bank request is always consumed by the next kernel load. A group's
  ``inj_done`` leaves its filter's flop and the slice controller ORs the
  eight and registers them: the kernel-bank ``inj_done`` reaches safety one
  cycle later than with one slice partition; the filters mask the request
  from the cycle after the beat, so the later done adds no injection. The
  ONCE level and the requests leave safety's flops and reach every slice
  with no extra stage, so a write that sets ONCE and a request together is
  seen by every slice in one cycle. With ONCE clear every slice's filter
  passes the request through (continuous injection in every slice).
* MBIST: ``lsn_part_wdma`` registers the gated MBIST bus (``mbist_en`` with
  ``MBIST_CTRL.PORT_ENABLE``, ``mbist_id``, ``mbist_addr``, ``mbist_we``,
  ``mbist_wdata``) once per partition. Each partition registers its
  OR-combined ``mbist_rdata``; the host side ORs them with its own (delayed
  to match) and registers the result to the ``mbist_rdata`` port. The read
  latency at the ports is ``LSN_MBIST_RD_LAT`` cycles (integration page).
  In a slice the MAC groups take the slice's copy of the bus and send their
  banks' raw read data unregistered; the slice controller ORs the eight and
  registers them in the cycle of the former slice partition's read-data
  flop, so the latency is unchanged. The pixel-memory, column and PRE
  activation partitions register their own copies of the bus next to their
  RAMs instead (section MBIST bus copies).

MBIST bus copies
~~~~~~~~~~~~~~~~

Inside a partition the MBIST bus reaches every RAM wrapper: each wrapper
decodes its select from ``mbist_en`` and ``mbist_id``, and every macro tile
of the wrapper takes ``mbist_addr``, ``mbist_we`` and ``mbist_wdata`` at its
port multiplexer. One register driving a partition's bus therefore drives
every tile of the partition (synthesis page, Near-critical paths:
``mbist_en`` to 736 tracker-tile endpoints at +48.3 ps, and to the pixel
memory's tiles). Architecture section 12 has high-fanout controls registered
and replicated near their loads. Rule:

* In ``lsn_part_pmem``, ``lsn_part_pcol`` and ``lsn_part_pact`` the
  partition's one bus register is replaced by copies inside the partition,
  each driving one group of RAM wrappers and nothing else (table below).
  The copies of a partition are one ``lsn_bnd_mbcp`` cell (rtl/top,
  ``bnd.f``); each copy is a generate block of its own in it, its flops
  marked kept, so that synthesis keeps the copies apart (flops of one
  vector in one kept block can be merged: known-issues page; no synthesis
  has been run on the copies).
* A copy is loaded in the cycle the host-side copy would be: from the
  block's MBIST port (``mbist_en``, ``mbist_id``, ``mbist_addr``,
  ``mbist_we``, ``mbist_wdata`` of ``lsn_npu``, passed as one vector
  ``mb_port`` of ``LSN_HB_MB_W`` bits, fields in the order of the host-side
  copies {wdata, we, addr, id, en}, by ``lsn_npu``'s wires) and
  ``MBIST_CTRL.PORT_ENABLE`` (``mb_port_enable``, the register block's flop,
  through ``lsn_part_host``'s wires). Its enable flop (reset) loads
  ``mbist_en`` AND the port enable; its payload flops (no reset) load the
  port's fields in a cycle with that enable, as ``lsn_host_mbist`` does. A
  read presented at the port in cycle T reaches the RAMs in T+1, the
  partition's read-data flop in T+3 (``lsn_part_pmem``'s output register;
  ``lsn_part_pact``'s register, which also takes the column partitions' raw
  data) and ``mbist_rdata`` in T+4: ``LSN_MBIST_RD_LAT`` is unchanged and no
  stage is added; a write is done at the end of T+1, as before.
* A copy registers only the bits its groups use (one width for all copies
  of a cell): ``mbist_addr`` up to the widest address of the RAMs
  (including the bits that select a RAM of a group), ``mbist_wdata`` up to
  the widest raw word; the bus bits above are zero at the copy's output.
* The units that hold the groups take the copies as vectors: ``lsn_pixmem``,
  ``lsn_pre_colslice`` and ``lsn_pre_red`` have a parameter ``MB_NCP``
  (default 1: one bus for all their RAMs, as their unit benches drive it)
  and ports ``mbist_en[MB_NCP]``, ``mbist_id[8*MB_NCP]``,
  ``mbist_addr[16*MB_NCP]``, ``mbist_we[MB_NCP]``,
  ``mbist_wdata[144*MB_NCP]``; RAM group k takes copy k. With
  ``MB_NCP`` = 1 the ports are the ones of today. ``lsn_trk`` takes one
  copy (its wrapper has one MBIST bus; its eight port-register copies are
  those of the functional ports).
* The host side's copy for the input side (``inp_mbist_*``) then has no
  load; ``lsn_part_wdma`` keeps it (not changed here) and a whole-block
  synthesis removes it. The host side's PRE copy serves ``lsn_part_kload``
  alone. The read-data path is unchanged.

Copies (driver-monitor / front-camera):

================  =========  =================================================
partition         copies     group of each copy
================  =========  =================================================
lsn_part_pmem     4 / 8      one per pixel-memory bank (``LSN_PM_BANKS`` = 4 /
                             8 banks; a bank is one SEC-DED wrapper, about 20
                             macro tiles on driver-monitor); each registers
                             the wider of ``LSN_PM_BA_W`` and the tracker's
                             entry address and 137 data bits
lsn_part_idp      1          the tracker RAM (one wrapper of 32 tiles), the
                             same widths as the pixel memory's copies (the
                             tracker's codeword is ``LSN_PM_LA_W`` + 6 bits,
                             so its copy keeps about 120 flops it does not
                             use); in lsn_part_pmem until the IDP-control cut
lsn_part_pcol     4          four column-buffer RAMs each (copy c: RAMs 4c to
                             4c + 3, set ``c >> 1``, row ``c & 1``; 12 macro
                             tiles on driver-monitor), address 9 bits, 137
                             data bits
lsn_part_pact     2          the chunk FIFO's two RAMs and the pool state's
                             two RAMs; each registers 6 address bits (the RAM
                             half and the word) and 144 data bits
lsn_part_unpack,  0          no RAM and no MBIST bus
lsn_part_rowfsm,
lsn_part_alloc,
lsn_part_penc
================  =========  =================================================

The tracker's copy still drives all 32 tiles of its wrapper, the 736
endpoints of that synthesis: ``lsn_ram_1r1w`` takes one MBIST bus for all
its port copies, and an MBIST copy per port copy needs a change of the
common cells, which this tree does not change. If PRE's bias file moves into
``lsn_part_pred`` (kernel-loader partition's cut), its RAMs take a copy of
their own there. Size (estimate, two cells per flop bit, the method of this
page; not synthesized): on driver-monitor ``lsn_part_pmem`` gains 5 x 157
flops, about 1,600 cells (about 36,600 in all), each ``lsn_part_pcol`` 4 x
156 flops, about 1,250 cells, ``lsn_part_pact`` (formerly
``lsn_part_pred``) 2 x 160 flops, about 650 cells; ``lsn_part_wdma``'s unused input-side copy (170 flops) stays in its
own layout.

Host side
---------

The host side was one partition of about 132,000 cells on driver-monitor
(synthesis page, commit e1fe03a: ``axi_cdc`` 18,063, ``rdma`` 51,804,
``regs`` 2,161, ``safety`` 8,175, ``seq`` 27,715, ``wdma`` 20,138, and the
boundary cells and copies), three times the limit. It is cut into four
partitions; ``lsn_part_host`` keeps its ports toward ``lsn_npu`` and the
other partitions and only connects the four, like ``lsn_part_slice``.

Estimates (driver-monitor, cells after synthesis). They are estimates, not
synthesis figures: each is the sum of the e1fe03a figures of the units it
holds, plus the flops it adds at two cells per flop bit (the flop and its
input multiplexer or enable). The units have changed since e1fe03a (the
sequencer's descriptor buffer of 2,376 bits moved from flops into a RAM,
the sequencer gained the region rules and the kernel passes, the read DMA
its head-buffer RAM and leases); those changes are not in the figures.

==============  =====================================================  ========
partition       sum                                                    estimate
==============  =====================================================  ========
lsn_part_bus    axi_cdc 18,063, regs 2,161, safety 8,175, APB          31,000
                crossing, Q-channel and synchronizers about 500, the
                event collection about 1,200, five AXI skid buffers
                (246 bits, two entries) about 1,000
lsn_part_seq    seq 27,715, three skid buffers (descriptor request     28,700
                33 bits, descriptor beats 66, write-back 120) about
                900, control copies, event registers and the
                injection filter about 100
lsn_part_rdma   rdma 58,837 (measured alone, below), group-stream      61,100
                sender about 600, skid buffers of the kernel
                stream, R and the descriptor links (about 420
                bits) about 1,700
lsn_part_wdma   wdma 20,138, skid buffers of the word stream, W,       25,500
                B and write-back (about 630 bits) about 1,400, MBIST
                bus copies (seven of 169 bits) about 2,400 and the
                read-data combiner about 1,300
==============  =====================================================  ========

So ``lsn_part_bus``, ``lsn_part_seq`` and ``lsn_part_wdma`` are within the
40,000-cell limit with the margin the estimate needs (at most 32,000), and
the read DMA with its boundary cells is not: it is cut into three partitions
of its own, ``lsn_part_rdma`` only connecting them (section Read DMA:
request side, response side and staging side, with their estimates). The
row ``lsn_part_rdma`` above is the read DMA before that cut. The read DMA's figure is a synthesis
of the unit alone, not an e1fe03a sum: ``make synth-unit UNIT=lsn_rdma``
(driver-monitor) on commit 2f2af17, the read DMA of this tree, gave 58,837
cells (8,957 flops; WC setup before placement +95.4 ps): burst generators
13,175 (ten of about 1,320), slot policy 1,682, slot table with the
timeout scan 6,980, ROB with its read scheduler and the descriptor and
kernel output FIFOs 12,156, head-buffer RAM with the staging regions and
the group output FIFOs 13,481, and 11,363 in ``lsn_rdma`` itself (stream
set-up, client clears, the kernel output register, the client-port
multiplexers, the AR buffer, the status). The bus partition holds the two
clocks; the others run on the core clock only.

Rules of the host-side links (all on the core clock):

* A signal that leaves its unit from a flop (the sequencer's pulse copies,
  configuration buses and command registers; the register block's
  registers; safety's levels and pulses; the DMAs' status flops) goes to
  the port with no further flop, so its timing is unchanged. A signal that
  leaves its unit from logic is registered once at the partition output,
  and its latency grows by one cycle (listed below). Constant bits (the
  zero low bits of 128-byte aligned addresses, ``ar_len[7:4]``,
  ``aw_len[7:4]``, the zero bits of the write-back data) do not cross; the
  receiving partition ties them.
* Every valid/ready link has an ``lsn_skid_buf`` at each end: the sender's
  drives valid and payload from flops, the receiver's drives ready from a
  flop. Each end adds one cycle; the rate stays one transfer a cycle. AR
  and AW already leave their DMA from flops (the read DMA's AR buffer, an
  ``lsn_skid_buf``, and the write DMA's AW registers), so they have a
  receiving skid buffer only.
* Ports: the signals of one link travel as one vector (``rg_cmd``,
  ``sq_stat``, ``sq_last``, ``sq_err``, ``rd_err``, ``wr_err``, ``rd_ctl``,
  ``wr_ctl``, ``wd_stat``, ``inj_host``, the AXI payloads ``ar_pl`` to
  ``b_pl``, the descriptor beat ``dsc_pl``, the write-back ``wb_pl``, the
  MBIST bus copies ``*_mbist_cp``); the order of the fields and the widths
  are the host-side section of ``rtl/include/lsn_bnd_defs.vh``, and each
  partition checks the widths at elaboration. A field keeps its own flop:
  a vector is only the concatenation of the senders' flop outputs.
* The AXI channels between the bus partition and the DMAs (AR, R to
  ``lsn_part_rdma``; AW, W, B to ``lsn_part_wdma``) are never cleared: a
  transfer offered on an AXI channel completes (valid stability), and the
  DMAs' flush handling is unchanged (rdma drops the R beats of dropped slots
  as they arrive, wdma completes its issued bursts with WSTRB zero). An R
  beat in the skid buffers is one more beat in flight.
* The descriptor request and beats (seq <-> rdma) and the write-back
  (seq -> wdma) take the clear window of their own partition at each end.
  seq, rdma and wdma see flush in the same cycle T (each takes its own copy
  of seq's flush flop, ``LSN_CP_RDMA``, ``LSN_CP_WDMA``, the sequencer's
  own), so every window is T..T+2 and a sender cleared in T is seen
  withdrawn only inside the receiver's window. The fetch engine of seq and
  the descriptor client of rdma are cleared by the same flush, as before.
* The group-stream sender and the kernel-stream sending skid buffer move
  with the read DMA into ``lsn_part_rdma``; the word-stream receiving skid
  buffer with the write DMA into ``lsn_part_wdma``. Their flush is the
  partition's copy of seq's ``LSN_CP_BND`` flush flop, in cycle T as
  before, and ``kd_clr`` is that flop, so the kernel-stream rule (section
  Clear windows) is kept.
* Injection: the requests of the ROB (``lsn_part_rdma``), the write
  buffer (``lsn_part_wdma``) and the descriptor slots (``lsn_part_seq``)
  pass an ``lsn_bnd_inj`` in the unit's partition (``ONCE_TAKE`` = 1, one
  copy of each), like the datapath's; the done leaves from the filter's
  flop.
* MBIST: the copy of the gated bus for each of seq, rdma and wdma is a
  flop of its own (the former host-side copy 0 is now three), each of the
  three partitions registers the OR of its RAMs' read data (the cycle of
  the former host-side delay flop), and the combiner ORs every partition's
  flop into the ``mbist_rdata`` register. The read latency stays
  ``LSN_MBIST_RD_LAT``. The combiner sits in ``lsn_part_wdma``, the
  smallest of the four; the top-level MBIST port reaches it through
  ``lsn_part_host``'s wires.

* Copies for partitions of one kind: ``lsn_part_host`` (and
  ``lsn_part_seq``, ``lsn_part_wdma``) take ``N_INP`` and ``N_PRE``
  (default 1): the input side's pulse copies (``inp_pass_start``,
  ``inp_flush``) and PRE's (``pre_layer_start``, ``pre_pass_start``,
  ``pre_flush``, ``pre_kp_start``) and their MBIST bus copies become that
  many flops each, one per receiving partition, and as many registered
  read-data inputs (``inp_mbist_rdata`` of ``N_INP`` x 144 bits) enter the
  read-data OR, so the MBIST read latency stays ``LSN_MBIST_RD_LAT``. With
  1 a copy may fan out to several partitions of its kind.

What crosses, by link, and the latency it adds:

==================================  ==============  =========================
signals                             from -> to      boundary
==================================  ==============  =========================
AR; R                               rdma -> bus;    AR: the read DMA's AR
                                    bus -> rdma     buffer and a receiving
                                                    skid buffer, +1 cycle;
                                                    R: skid buffer at each
                                                    end, +2 cycles
AW, W; B                            wdma -> bus;    AW: the write DMA's AW
                                    bus -> wdma     flops and a receiving
                                                    skid buffer, +1 cycle;
                                                    W, B: skid buffer at
                                                    each end, +2 cycles
``dsc_req`` (address [39:7]);       seq -> rdma;    skid buffer at each end,
descriptor beats {err, last, data}  rdma -> seq     +2 cycles
write-back {addr [39:4], data}      seq -> wdma     skid buffer at each end;
                                                    ``wb_done`` from its flop
``job_push``, ``job_head``,         bus -> seq      flops; ``job_head``
``sw_abort``, ``qch_hold``,                         [39:7]
``drain_limit``
``job_full``, ``seq_busy``          seq -> bus      registered, +1 cycle
``job_count``, chain and drain      seq -> bus      flops
levels, interrupt events,
last-layer registers
``axi_timeout``, ``cg_disable``,    bus -> all      flops
``watchdog_limit``
``units_idle``                      seq -> bus      registered in seq, +1
``fault_abort``; ``layer_active``   bus -> seq;     flops
                                    seq -> bus
error events and addresses          seq, rdma,      flops; the ROB events and
                                    wdma -> bus     both timeouts registered,
                                                    +1 cycle
``rd_beat``, ``wr_beat``            DMAs -> bus     flops
injection requests, ONCE levels;    bus -> units;   the filter in the unit's
their done                          units -> bus    partition (above)
``rd_idle`` with the sender's and   rdma -> seq     registered, +1 cycle
the kernel skid buffer's state
``wd_idle`` with the word skid      wdma -> seq     registered, +1 cycle
buffer's state; ``wd_pass_done``,                   (``wd_pass_done`` and the
byte count, output CRC                              byte count are flops; the
                                                    CRC registered)
seq's copies, ``layer_cfg``,        seq -> DMAs     flops
``pass_cfg``, kernel-pass command
MBIST bus copy; read data           wdma -> seq,    flops (above)
                                    rdma; back
==================================  ==============  =========================

Consequences, each checked against the rule it touches:

* Read round trip: 3 core cycles longer (AR and R skid buffers) against
  the 256 beats of the ROB and the 256-beat lease, which cover about 200
  cycles with a margin of 56 beats (read DMA page, Throughput).
* A fault from a ROB event or an AXI timeout reaches ``fault_ce`` /
  ``fault_ue`` 4 cycles after the event (3 before); the other host-side
  sources keep 3, the datapath's 5 (safety page). The limit is 16.
* ``job_full`` one cycle later: the register block pushes a job only on a
  doorbell write while ``job_full`` is low, and two doorbell writes are more
  than two core cycles apart (each APB write takes the request and response
  synchronizers of the APB crossing), so a push never meets a stale
  ``job_full``.
* ``seq_busy`` and ``units_idle`` one cycle later at the Q-channel: after a
  doorbell push ``seq_busy`` rises at most 2 cycles later, while the APB
  activity level that the Q-channel also reads stays high through the APB
  crossing's response synchronizer for longer; the datapath and the DMAs
  leave idle only after seq has started a layer. The status bits BUSY and
  IDLE follow one cycle later.
* The pass-done levels and the idle levels of the DMAs stay within
  ``LSN_BND_DONE_LAT`` and the drain's 32 cycles.

The Q-channel accepts only with ``pin_pend`` low (Q-channel page, Pin levels
at the accept), and ``pin_pend`` sees an event only once it is at the bus
partition's ports: the event collection's ``ev_pend`` and safety's
``fault_pend`` (enabled CE and UE events) and the register block's
``irq_pend`` (interrupt events) are all inside ``lsn_part_bus``. The accept
relies on this timing of the partitions: every unit's CE or UE event of the
work that has ended leaves its partition no later than the idle level that
says that work ended, and ``units_idle`` reaches the Q-channel one register
later (``units_idle_q`` of ``lsn_part_seq``), so the event is in ``ev_pend``
or ``fault_pend`` no later than the cycle in which the Q-channel sees the
work idle. The sequencer raises its interrupt events at the edge at which
``seq_chain_active`` falls, and both leave ``lsn_part_seq`` from flops with
no further stage, so the events are at the register block in the cycle in
which ``seq_chain_active`` falls there. How the ECC events of the RAM reads
of the input side and of the kernel banks are ordered against their idle
levels (each event and each idle level leaves its partition through one
output flop):

* Input tracker (``lsn_part_idp``): ``rd_busy`` of ``lsn_trk`` (tracker
  page, Errors and injection) is in the partition's idle level; a read
  accepted in cycle n, also one that a flush cancelled, has its event in
  ``trk_ce_ev`` / ``trk_ue_ev`` in n+5, and ``inp_idle`` is high in n+5 at
  the earliest.
* Pixel memory (``lsn_part_pmem``): a read granted in cycle g has its event
  at the partition's port in g+5; the row FSM counts the answer as due
  through g+4 (also after a flush), so ``inp_idle`` rises in g+7 at the
  earliest (the row FSM's idle flop, then ``lsn_part_idp``'s).
* Kernel banks (``lsn_part_macgrp``): a MAC broadcast at the group's port
  in cycle t reads the banks in t+1 and has its event at the port in t+4; the
  group's drain counter keeps ``grp_idle`` low through t+9. The slice
  controller registers the events and the idle levels once each.

This page does not trace the other event sources against their idle
levels. ``lsn_part_bus_qch_chk``, bound to ``lsn_part_bus`` in every
top-level test but the netlist smoke test (Q-channel page, Verification),
checks the consequence at the bus partition: no datapath error event and no
enabled link error event at its ports in the decision cycle of an accept,
and no error event at them while QACCEPTn is low. A unit's event that came
after its idle level fires it only when a test's accept meets it, so this is
a check in simulation, not a proof. No assertion relates a unit's event to its own
partition's idle level; of the tracker, ``lsn_trk_chk`` asserts that its
ECC event comes only in a cycle after one with ``rd_busy`` high, the level
that the input side's idle waits for.

Read DMA: request side, response side and staging side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read DMA alone is above the limit (58,837 cells, below). It is cut
along its pipeline (read DMA page) into three modules of ``rtl/rdma`` and
three partitions of the same content:

=====================  ==================  ===================================================
module (rtl/rdma)      partition wrapper   contents
=====================  ==================  ===================================================
lsn_rdma_req           lsn_part_rdma_req   stream set-up, the ten burst generators
                                           (lsn_rdma_stream), the client clears and the kernel
                                           generation, the slot policy (lsn_rdma_policy:
                                           counts, leases, reserved slot, arbiter and grant
                                           register), the allocation register, the AR buffer,
                                           ``rd_idle``; in the wrapper the receiving skid
                                           buffer of the descriptor request and the
                                           partition's idle flop ``rdma_idle``
lsn_rdma_rsp           lsn_part_rdma_rsp   the slot table with the R write stage and the
                                           timeout scan (lsn_rdma_slots), the ROB with its read
                                           scheduler and the descriptor and kernel output FIFOs
                                           (lsn_rdma_rob), the kernel output register, the
                                           descriptor and kernel ports, the merge of the two
                                           buffers' ECC events, injection done and MBIST read
                                           data, ``rd_beat``; in the wrapper the receiving skid
                                           buffer of R, the sending skid buffers of the
                                           descriptor beats and of the kernel stream, the ROB
                                           injection filter, the event output registers and
                                           the MBIST read-data flop
lsn_rdma_stg           lsn_part_rdma_stg   the head-buffer RAM with the staging regions, their
                                           read scheduler and the group output FIFOs
                                           (lsn_rdma_stage), the group ports (``in_avail``,
                                           the ``in_sel`` select); in the wrapper the
                                           group-stream sender (lsn_bnd_grp_tx)
=====================  ==================  ===================================================

``lsn_rdma`` is the three modules connected by wires, with its ports
unchanged (the read DMA page; the unit bench dv/unit/rdma tests it).
``lsn_part_rdma`` is the three wrappers connected by wires, with no logic of
its own and its ports unchanged (section Host side), so ``lsn_part_host``
is unchanged. Each wrapper instantiates its module directly (not
``lsn_rdma``). Every output of a module that goes to another of the three
is a flop of the sending module, with no logic between the flop and the
port, so the rule holds for the wrappers, which pass these signals through.

What crosses (``BL`` = ``log2(BB)``: 3 on driver-monitor, 4 on
front-camera; "as before" means the same flop drives the same load in the
same cycle as in the uncut read DMA):

==========================  ======  ===========  ===============================  ==============
signal                      width   from -> to   driving flop                     latency added
==========================  ======  ===========  ===============================  ==============
``al_valid``                1       req -> rsp   allocation register (new)        +1 cycle (slot
                                                                                  table, order
                                                                                  FIFO, time
                                                                                  stamp)
``al_id``, ``al_cli``,      4, 4,   req -> rsp   allocation register (new),       +1 cycle
``al_len``                  4                    loaded with the allocation
``al_addr``                 40-BL   req -> rsp   allocation register (new): the   +1 cycle
                                                 burst address [39:BL] (the low
                                                 bits are zero and do not cross)
``al_rlast``                1       req -> rsp   allocation register (new)        +1 cycle
``clr_cli``                 10      req -> rsp;  the client-clear register        none (as
                                    req -> stg   ``clr_q`` (bits 9:2 to stg)      before)
``kst_s1``                  1       req -> rsp   kernel start stage               none
                                                 ``kstart_s1``
``kgen``                    1       req -> rsp   kernel generation ``kgen_q``     none
``free_mask``               16      rsp -> req   slot table ``free_q``            none
``fr_valid``, ``fr_cli``    1, 4    rsp -> req   ROB scheduler's registered       none
                                                 read-out free
``de_valid``, ``de_cli``    1, 4    rsp -> req   drop engine's pick register      none
``rsp_idle``                1       rsp -> req   response side's idle flop        +1 cycle
                                                                                  (``rd_idle``)
``sw_valid``, ``sw_grp``,   1, 3,   rsp -> stg   ROB's staging register (H1)      none
``sw_data``                 DW+2
``sw_inj``                  2       rsp -> stg   injection register: the request  (new signal)
                                                 for the HBR write of this cycle
``lse_ret``                 8       stg -> req   staging read scheduler's lease   none
                                                 return ``ret_q``
``stg_idle``                1       stg -> req   staging side's idle flop         +1 cycle
                                                                                  (``rd_idle``)
``hbr_ce``, ``hbr_ue``,     1, 1,   stg -> rsp   HBR ECC event flops and the      none
``hbr_row``                 11                   row register (the address
                                                 ``0x800`` + row is formed in
                                                 the response side)
``hbr_mbist_rdata``         144     stg -> rsp   none: the HBR wrapper's raw      none (exempt,
                                                 read data                        below)
``rsp_cells_idle``          1       rsp -> req   wrapper: second idle flop of     +2 cycles
                                    (wrappers)   the skid buffers                 (``rdma_idle``)
``stg_cells_idle``          1       stg -> req   wrapper: second idle flop of     +2 cycles
                                    (wrappers)   the group-stream sender          (``rdma_idle``)
==========================  ======  ===========  ===============================  ==============

The free event toward the slot counters (``fe_*``) is formed in the request
side from the four free flops (``fr_*`` first, else ``de_*``: the same
2:1 select the slot table makes), so the counts and ``used`` change in the
same cycle as before. The ports of ``lsn_part_rdma`` go to the wrappers by
wires: ``rd_ctl`` to the request and response sides; ``bnd_flush`` to all
three (each opens its own clear window); ``layer_cfg``, ``pass_cfg``, AR,
the descriptor request, and ``gx_done`` / ``gx_rsv_grp`` (as
``in_grp_done`` / ``rsv_grp``, which ``lsn_bnd_grp_tx`` only passes on) to
the request side; ``axi_timeout``, R, the descriptor beats, the kernel
stream, ``rd_err`` and the injection ports to the response side;
``kd_stop`` to the request and response sides; the rest of the group link
to the staging side; the MBIST bus copy and ``scan_en`` to the response
and staging sides; ``mbist_rdata`` and ``rdma_idle`` leave from flops of the
response and request wrappers.

Hazards and how the RTL handles them:

* Allocation one cycle later at the slot table. A grant in cycle n makes
  the allocation in n+1 in the request side (counts, lease, AR buffer, as
  before); the allocation register shows it to the response side in n+2,
  whose slot table clears the slot's ``free`` bit at the end of n+2. The
  next grant is in n+3 at the earliest (no grant in a cycle that allocates
  or follows an allocation), and the free ID it picks comes from
  ``free_mask`` of n+3, which already holds the allocation: the mask needs
  no correction, with no cycle to spare. The bound checker of the response
  side asserts that every allocation it receives names a free slot.
* Allocation and clear of its client in the same cycle. The allocation of
  cycle n+1 is cancelled when its client is stopped or restarted in n+1
  (as before), and the cancel is taken before the allocation register; the
  clear that the response side sees in n+2 comes from a stop or start in
  n+1. So the response side never sees an allocation and the clear of the
  same client in one cycle; a clear in n+3 or later finds the slot
  allocated (``drop`` set) and its ID in the order FIFO (emptied), as
  before. The bound checker of the response side asserts this.
* Free mask, free events and lease returns: from flops of the sending side
  with no further flop, so the counts, ``used``, the leases and the
  eligibility see them in the same cycle as before; a slot freed in cycle
  m is in ``free_mask`` from m+1 as before.
* Staging push and group clears: the staging register's flops and the clear
  register reach the staging side with no further flop; the HBR write is
  dropped when the group's clear is in the same cycle, as before.
* ECC injection (one kind for both RAMs, one request cycle corrupts one
  word). The request is the ROB injection filter's output (``lsn_bnd_inj``
  in the response wrapper), logic of an input and a flop, so it cannot
  cross to the staging side; the response side registers it as
  ``sw_inj``, which the staging side gives its RAM wrapper as the injection
  input, so an HBR write in cycle c takes the request of cycle c-1. The
  register loads zero after a cycle with an R beat (whose ROB write is in
  the next cycle), with a ROB write or with an HBR injection, and the
  request otherwise. So the ROB and the HBR never take a request in the same
  cycle, and a ONCE request is taken once: after a ROB injection in c the
  register is zero in c+1 and the filter masks from c+1; after an HBR
  injection in c the register is zero in c+1 and the filter masks from c+1.
  The response side forms the HBR's injection done (``hbr_take``) from the
  flops and inputs that make the HBR's functional write (``sw_valid``, the
  group's clear, ``scan_en``, the MBIST select) and ``sw_inj``, and
  ``inj_done`` is its OR with the ROB's, in the cycle of the write as
  before. The ROB's RAM takes a request on its next functional write, as
  before; an HBR write takes one only after a cycle without an R beat, a
  ROB write or an HBR injection (before the cut: any HBR write in a cycle
  without a ROB write). The bound checker of the response side asserts that
  the two never take a request in one cycle.
* ECC events and MBIST read data of the HBR: its event flops and row
  register reach the response side, which ORs them with the ROB's as before
  (``rob_ce_ev``, ``rob_ue_ev``, the ROB row first in ``rob_err_addr``),
  in the same cycle. The HBR wrapper's MBIST read data are raw RAM read
  data: the staging wrapper's ``hbr_mbist_rdata`` is exempt from the rule
  (like the column buffers' ``mbist_rdata``) and the response wrapper ORs it
  with the ROB's into the partition's read-data flop, the cycle of that flop
  before the cut, so ``LSN_MBIST_RD_LAT`` is unchanged. Both ports take the
  default budgets of the layout (as the column buffers' ``mbist_rdata``): the
  macro's clock-to-output (about 0.22 ns) and the read select within the
  0.60 ns of an output, the OR into a flop after the input's 0.80 ns.
* HBR write stage W1 (read DMA page, Head-buffer RAM). The staging side
  registers the push before its RAM: a beat on ``sw_*`` in cycle c is
  taken by W1 in c (dropped there when its group's clear is in c, as the
  write was before), and written into the HBR in c+1 from four kept
  copies of the write port's flops, each driving a quarter of the 32 macro
  tiles; ``sw_inj`` of cycle c goes with it, so the injected write is in
  c+1, one cycle after the response side's ``hbr_take`` and ``inj_done``
  (which the two bullets above still describe in the response side's
  cycle: the ROB and the HBR take no request in the same cycle there, and
  one request cycle still corrupts one word). A W1 beat whose group is
  cleared in c+1 is written to a row past the reset pointers and never
  counted. The staging read scheduler's requests no longer include the
  group clear input (a read granted in the clear cycle is dropped by the
  generation check, with no lease return). Why: before, the partition
  input ``sw_grp`` selected the write pointer and drove the write address
  of all 32 tiles in one net, and ``clr_grp`` reached the read address
  through the scheduler: ``make synth-unit UNIT=lsn_part_rdma_stg``
  +50.6 ps, -155.4 ps with this page's layout budgets (synthesis page,
  Partitions alone before placement). No boundary signal changes its
  cycle; a group beat reaches the group port one cycle later (read DMA
  page, Throughput: one beat of the lease's margin), and ``stg_idle``
  covers W1.
* Idle. Each module registers its own idle level (``req_idle``,
  ``rsp_idle``, ``stg_idle``: its state and its outgoing flops, the
  allocation register among the request side's), and ``rd_idle`` is a flop
  of the request side loaded with the AND of the three flops. All three
  describe the same cycle, so a beat or an allocation on its way between
  two modules is seen by the sender's level and ``rd_idle`` never rises
  while anything is in flight; ``rd_idle`` describes the state two cycles
  back (one before the cut). The wrappers do the same for their boundary
  cells: each registers its cells' idle twice (the state of the same cycle
  as ``rd_idle``), and ``rdma_idle`` is a flop of ``lsn_part_rdma_req``
  loaded with ``rd_idle`` and the three cell levels, one cycle later than
  before. The sequencer reads the idle levels only in DRAIN after at least
  32 cycles (sequencer page), and the Q-channel's idle input is the same
  registered AND.

Timing. Each side's paths from its inputs start with the input budget of
the layout (section Layout budgets: 0.40 of the period). The longest are:
in the request side ``free_mask`` into the free-ID priority encoder and,
with the stops already there before the cut, into the AR arbiter and the
grant register; ``fr_*`` / ``de_*`` through the 2:1 free select into the
slot counters; ``lse_ret`` into the leases. In the response side
``al_*`` into the slot table's write enables and the order FIFOs, and
``clr_cli`` into the ROB read scheduler (the client's ``avail`` term, then
the arbiter over ten clients and the 10:1 select of the ROB read address)
and into the slot table's drop; in the staging side ``clr_grp`` into the
HBR read scheduler (the arbiter over eight groups and the read-pointer
select). Each is one arbiter or one encoder and a select, no addition
wider than 9 bits, after the input. None of these paths has been timed: no
synthesis of the cut ran.

Rate argument. The allocation register is on no loop that sets the read
rate. The grant loop is unchanged (grant n, allocation n+1, counts and
eligibility n+2, next grant n+3). The AR leaves the AR buffer in n+2 as
before, and R enters the response side through the same skid buffer, so the
round trip from grant to beat in staging (about 200 core cycles at 150 bus
cycles of memory latency) is unchanged. A slot is counted from n+1 to its
free event and the free events reach the counts in the same cycle as
before, so the slot caps (descriptor 1, kernel 15, each group 14, all
groups 14) and the reserved slot hold the same slots for the same cycles.
Lease returns reach the leases in the same cycle, so a group's 256-beat
lease covers the round trip with the same 56 beats to spare (read DMA page,
Throughput). The order-FIFO heads: a slot enters its client's order FIFO in
n+2 and its head register in n+3 at the earliest (one cycle later than
before), while its first R beat comes at the earliest one cycle after its AR
handshake (n+3), is written into the ROB in its R1 stage (n+4) and is
readable from n+5; a
client's next slot is in its order FIFO long before the previous slot's last
beat is read, so the head register still takes it in the cycle after that
read, and back-to-back slots of one client are read one beat per cycle as
before. Hence the read utilization and the group rates are those of the
uncut read DMA; the runs that measure them are listed on the read DMA page.

Estimates (driver-monitor, cells after synthesis; estimates, not synthesis
figures). Method: the figures of ``make synth-unit UNIT=lsn_rdma`` at commit
2f2af17 (below) by submodule; the 7,626 cells of the two RAM wrappers
(``lsn_rdma`` less its submodules and its own logic of 3,737 cells, synthesis
page) split evenly between the ROB and the HBR (equal data widths within
two bits); ``lsn_rdma``'s own logic split by what it holds (request: the
set-up adders, the AR buffer and the candidate selects, about 2,000;
response: the kernel output register and the descriptor port, about 1,000;
staging: the group-port select, about 700); each new flop at two cells per
bit; the boundary cells at the figures of the Host side table.

==================  ==================================================  ========
partition           sum                                                 estimate
==================  ==================================================  ========
lsn_part_rdma_req   burst generators 13,175, slot policy 1,682, own     17,300
                    logic about 2,000, allocation register (54 bits)
                    about 110, descriptor-request skid buffer about
                    250, idle flops
lsn_part_rdma_rsp   slot table with the timeout scan 6,980, ROB with    25,900
                    its read scheduler and output FIFOs 12,156, ROB
                    RAM wrapper about 3,800, own logic about 1,000,
                    skid buffers of R, descriptor beats and kernel
                    stream about 1,450, event and MBIST read-data
                    registers about 470, ``sw_inj`` and the filter
lsn_part_rdma_stg   staging regions and output FIFOs 13,481, HBR RAM    18,600
                    wrapper about 3,800, group-port select about 700,
                    group-stream sender about 600
==================  ==================================================  ========

All three are within the 40,000-cell limit with the margin an estimate
needs (at most 32,000). None has been synthesized.

What a test must see (the unit bench tests ``lsn_rdma``, whose ports and
client behaviour are those of the read DMA page):

* Every client's data, order, burst rule, caps, leases, reserved slot,
  errors and flush behave as before; the AR sequence of a run with the same
  stimulus is the one of the uncut read DMA cycle for cycle (the grant loop
  and the AR buffer are unchanged), and so are the client beats, as long as
  the stimulus does not wait on ``rd_idle`` (which rises one cycle later).
* ``rd_idle`` rises one cycle later than before and never while a slot is
  allocated, an AR is buffered or a beat is anywhere in the read DMA.
* ``tmo_ev``: the slot table takes the time stamp in the cycle in which
  ``ar_valid`` can first rise (one cycle later than before); the window of
  the read DMA page (``axi_timeout`` to ``axi_timeout + 19`` cycles after
  the cycle before ``ar_valid`` can rise) holds.
* ECC injection: one request cycle corrupts one word; with nothing in
  flight the next R beat's ROB write takes it; an HBR write takes the
  request of the cycle before it, when that cycle had no R beat, no ROB
  write and no HBR injection; ``inj_done`` comes in the cycle of the
  corrupting write.
* Clears of a client (flush, ``in_grp_done``, ``kd_stop``, a start) in any
  cycle from the grant to three cycles after it, then an immediate
  restart: no beat of the dropped region is delivered (the kernel's by its
  generation), the next region is exact, every slot is freed.
* Back-to-back grants every third cycle while slots are freed and taken
  again (short bursts, fast responses): no ID reused while outstanding.
* At the top level: the same tests as before pass (top-level list on the
  read DMA page).

Bound checkers (dv/sva), bound to the three modules so that they run in the
unit bench and at the top level alike: ``lsn_rdma_req_chk`` (AR stability,
length, 4 KB, alignment, no allocation in a flush cycle, at most 16 slots),
``lsn_rdma_rsp_chk`` (``r_ready``, IDs unique among allocated bursts,
allocation only of a free slot and never with its client's clear, stray
beats and RLAST mismatches reported with their address, descriptor and
kernel port stability and generation) and ``lsn_rdma_stg_chk`` (group port
stability, ``in_avail`` against ``in_valid`` and held until taken or
cleared). ``lsn_rdma_chk`` stays bound to ``lsn_rdma`` for the properties
that need both AR and R (``rd_idle`` only with nothing outstanding, IDs
unique at the AR); it runs in the unit bench.

Slice: controller and MAC groups
--------------------------------

The synthesis of the partitioned tree (synthesis page, driver-monitor) put a
slice at about 98,000 cells: 16 MAC blocks of about 5,330 cells each, the
controller about 1,800, the kernel banks' ECC, the copy registers and the
kernel-write register the rest. A slice is therefore cut into a
slice-controller partition (lsn_part_sctl) and ``LSN_MG_NUM`` MAC-group
partitions (lsn_part_macgrp) of ``LSN_MG_BLKS`` MAC blocks each, one per
broadcast copy register of the slice. With the INT16 MAC block four blocks
per group gave about 4 x 5,330 + 3,000 = 24,000 cells (22,799 measured, make
pnr). The MAC block with INT8 mode and operand isolation synthesizes to
9,769 cells alone (synthesis page, MAC block alone), so four blocks per
group would be about 40,600 cells, above the 40,000-cell limit. The group
is therefore ``LSN_MG_BLKS`` = 2 MAC blocks and a slice has ``LSN_MG_NUM``
= 8 groups: about 2 x 9,769 + 1,500 = 21,000 cells and 8 kernel-bank macros
(driver-monitor: two 256 x 32 macros per bank half) per group, an estimate
from the unit figures. Measured since: 21,031 cells with its 8 macros
(``make synth-unit UNIT=lsn_part_macgrp``, hierarchy kept) and 19,591 cells
flat in the synthesis step of ``make pnr``, both on commit 3cf02f0
(synthesis page).
``lsn_part_slice`` only connects them.

* Broadcast: the controller's broadcast registers (``bc_*``) drive the
  partition outputs; each group's copy register (stage t1 of the slice's
  broadcast pipeline) takes them from its input port. The broadcast keeps
  its latency: the copy register was already the first stage after the
  controller, now on the other side of the boundary.
* Hand-off: the MAC blocks' hand-off flops drive the group's
  ``hand_data``, ``LSN_HAND_W`` = 128 bits per block (mac page: {set 1 row
  1, set 1 row 0, set 0 row 1, set 0 row 0}); block j of group g is block
  2g + j of the slice, in bits ``LSN_HAND_W*(2g+j)`` up of the slice's
  ``hand_data`` (16 x 128 bits), and slice s is in bits
  ``16*LSN_HAND_W*s`` up of the bus to PRE. Group 0's block 0 drives the
  slice's ``hand_valid`` (every block hands off in the same cycle). ``credit_ret`` goes to the slice
  controller's port and the controller unchanged, so the credit loop is the
  one measured above.
* Layer mode and kernel half: a group keeps registered copies of the
  layer bus bit ``LC_INT8`` (loaded at ``layer_start`` and ``pass_start``)
  and of the pass bus bit ``PC_KHALF`` (loaded at ``pass_start``), like the
  broadcast copy; the INT8 copy drives ``in_int8`` of its MAC blocks, the
  KHALF copy ``rd_half`` of its banks. The kernel-write bus copy carries
  ``kwr_half`` (kmem page; from lsn_part_kload's per-slice kernel-write
  copy) into the group's kernel-write register, which drives the banks'
  ``wr_half``.
* Per-instance ties: a group takes ``slice_idx`` and ``grp_idx`` as inputs
  (lsn_part_slice ties them), for the kernel-write select (``kw_slice``),
  the used-block enables (block 2g + j of the slice is used when
  ``16q + 2g + j <= NP_M1``, in INT8 mode when ``16q + 2g + j <= NP_M1 >>
  1``: a block holds maps 2b and 2b+1 of its lane, b = 16q + 2g + j, so a
  lane uses ceil(Np'/2) blocks), its MBIST IDs (bank j answers to
  ``LSN_MB_ID_KB + 16 * slice + 2g + j``: the group passes the bus to its
  banks, which carry the IDs ``LSN_MB_ID_KB + j``, only when the upper ID
  bits name the group) and the ONCE select (slice 0). All groups of all slices are
  one module, laid out once. The slice controller takes ``slice_idx`` as a
  tied input too (lsn_ctrl's lead-slice assignment and parity address, the
  ONCE select of the parity filter): every slice controller is one module,
  laid out once.
* Events: a group registers its banks' ECC events once, with ``{block,
  word}`` of the lowest reporting block (the slice's former event
  register); the slice controller ORs the groups' events, adds the lowest
  reporting group's index to the address and registers them (the slice's
  former output flop). The event reaches safety in the same cycle as
  before.
* Idle: a group's ``grp_idle`` is registered from its drain counter, its
  kernel-write register and its broadcast and kernel-write inputs; the slice
  controller ANDs them with the controller's idle and ``rx_idle`` into the
  ``slice_idle`` flop.
* Clock gating: every partition gates its own clock. The slice controller:
  lsn_ctrl's ``slice_active``, reset, ``cg_disable``. A MAC group: a
  broadcast or hand-off at its input, its drain counter (8 cycles after
  the last one), a kernel write for it (input and register), flush,
  layer_start and pass_start (so the group's flops see them whatever the
  broadcast did), MBIST, a bank event (so that it falls), reset,
  ``cg_disable``; ``scan_mode`` forces every gate on.

Input side: pixel memory, row FSMs and allocator
------------------------------------------------

The synthesis of e1fe03a put the input side at about 174,000 cells on
driver-monitor (synthesis page): unpack 15,906, pixmem 21,224 (80 macros),
trk 1,995 (32 macros), idp 108,379 (each of the eight row FSMs about
12,700), alloc 18,722 and the group-stream receiver 11,314. The tree since
has INT8 in the row FSMs and the unpacker, two fetch lanes per row FSM with
a look-ahead each, and the next window. ``lsn_part_input`` becomes a wrapper
that only connects four partition kinds (like ``lsn_part_slice``); its
ports to the rest of the block are unchanged, so ``lsn_npu`` is unchanged.

Estimates (driver-monitor, standard cells after synthesis; *estimates*, no
synthesis of these wrappers was run):

=================  =========  ================================================
partition          estimate   how
=================  =========  ================================================
lsn_part_rowfsm    20,000     ``make synth-unit UNIT=lsn_idp`` on 5aade38 (IDP
                              page): 128,548 cells for eight one-lane row
                              FSMs with the control and merge; less an
                              assumed 6,000 for control and merge, /8 = 15,300;
                              plus an assumed 4,500 for the second fetch lane
                              (line FIFO 384 flops, look-ahead, request
                              logic) and the next window (256 flops), less
                              the pixel FIFO that moves out (224 flops)
lsn_part_alloc     21,000     alloc 18,722 and the lane sender (two slices:
                              84 entry flops, two credit counters), about
                              1,500, and margin; the allocator has no INT8
                              path
lsn_part_unpack    29,000     receiver 11,314, unpack 15,906 plus an assumed
                              2,000 for INT8, less the write queue (4 x 155
                              flops, about 1,000 cells with the position
                              logic), plus the link and tracker-write
                              registers (about 170 flops)
lsn_part_pmem      35,000     pixmem 21,224, trk 1,995, the write queue
                              (6 x 155 flops) and position about 1,500, IDP
                              control and merge 6,000 (assumed), eight pixel
                              FIFOs of five 56-bit entries and the
                              read-return registers (8 x 131 flops) about
                              4,000
=================  =========  ================================================

``lsn_part_rowfsm``, ``lsn_part_alloc`` and ``lsn_part_unpack`` are inside
the 32,000-cell aim; ``lsn_part_pmem`` is estimated above it and below the
40,000-cell limit. Of the input side's arrays of 1,024 bits or more the
group-stream receiver's FIFOs stay flops (8 groups x 4 beats x 65 bits on
driver-monitor, 129 on front-camera): the unpacker selects its group and
takes the head beat in the same cycle, so all eight heads are read in
parallel; the three entries behind each head could be a RAM with a
prefetch into the head, which is not built (known-issues page).

Row FSM boundary (lsn_part_pmem <-> lsn_part_rowfsm). Since the IDP-control
cut (subsection below) the IDP control, the pixel FIFOs and the merge named
in this paragraph are in ``lsn_part_idp`` and the read-port registers stay
in ``lsn_part_pmem``; the boundary's flops and latencies are unchanged.
``lsn_idp`` is split
into its control ``lsn_idp_ctl`` (setup, stripes, trk lookups, writer
position, pass done), the eight row FSMs, their pixel FIFOs and the merge;
``lsn_idp`` composes them directly, as before, for the unit, and
``lsn_part_pmem`` / ``lsn_part_rowfsm`` compose them across the boundary.
``LSN_BND_FSM_LAT`` = 1 cycle is the boundary latency in each direction:

* Control to a row FSM: ``lsn_idp_ctl`` with ``FSM_LAT`` = 1 drives every
  input of the row FSMs from a flop: per FSM a copy of ``clr`` (flush or
  pass start), ``launch`` and the trk answer ``s_we``, and shared copies of
  ``s_grp``, ``s_line``, the registered writer position ``wpos``,
  ``cur_started``, ``wr_line`` and ``resident``; ``pad``, ``row_y``, the
  layer constants and the channel bases are already flops. Every input of
  a row FSM is therefore one cycle later than with ``FSM_LAT`` = 0, the
  writer position included (an older writer position only allows fewer
  lines: the hazard rule holds), and a row start reaches the FSM in the
  same relation to the writer position as before.
* Status from a row FSM: ``done``, ``idle``, ``zero_skip`` and
  ``stall_input`` leave through one flop each. After a launch the control
  would see the FSMs' ``done`` of the previous stripe for two cycles (launch
  copy, then done flop), so with ``FSM_LAT`` = 1 it ignores ``all_done`` in
  the first two cycles of a stripe's run state.
* Pixel FIFO: the FIFO of each row FSM moves into ``lsn_part_pmem`` beside
  the merge, which still sees all eight heads in the cycle (the merge is
  unchanged). The row FSM's stage S3 register (``lsn_idp_coord``, a flop)
  drives the FIFO's write port across the boundary. The row FSM keeps the
  FIFO's credits itself: an occupancy counter, up on every entry it sends
  and down on every pop returned to it, so ``credit`` is the same
  expression as before. The merge's pops return through one flop per FSM,
  so the counter sees a pop one cycle late and the FIFO is one entry
  deeper: ``LSN_BND_PX_DEPTH`` = 5 entries (4 in ``lsn_idp``), which keeps
  the rate. The FIFOs are cleared by a window of two cycles, the
  control's ``clr`` and the cycle after it, so that an entry sent by a row
  FSM in the cycle it sees its copy of ``clr`` is dropped.
* Pixel-memory reads: a row FSM's request register (``lsn_idp_rdport``)
  drives ``pm_rd_req`` / ``pm_rd_addr`` across the boundary; pixmem's
  arbiters use them as they arrive. ``lsn_part_pmem`` registers each
  reader's grant, and the answer (``rd_valid``, ``rd_data``, ``rd_ue``)
  after pixmem's decode, once: the row FSM sees its grant one cycle after
  the arbiter gave it and the answer ``LSN_PM_RD_LAT`` = 3 cycles after the
  grant it sees, so the read port and the fetch lanes are unchanged. In the
  cycle after a grant the reader's request register still shows the
  granted request (the reader has not seen the grant yet), so
  ``lsn_part_pmem`` masks each reader's request with its registered grant.
  A row FSM can thus have one request granted every two cycles (before:
  every cycle) and the fetch loop is one cycle longer; a row FSM takes at
  most one line in four cycles on non-zero data (2 words per cycle), so
  only zero rows (one line per cycle) are read slower: 1 line per 2 cycles
  against 3 per 5 before. ``make perf`` decides whether a target moves
  (section Input side: tests).
* ``lsn_part_rowfsm`` has no RAM (IDP page, Storage: every array of a row
  FSM is below 1,024 bits), no MBIST port and no clock gate.

Allocator boundary (lsn_part_pmem <-> lsn_part_alloc). The merge's skid
buffer drives the pixel bus from flops and ``lsn_alloc``'s own input skid
buffer drives ``px_ready`` from a flop, so the bus crosses with a skid
buffer at each end and no new cell; a bundle reaches the lane FIFOs in the
same cycle as before. ``lsn_part_alloc`` takes the input side's copies of
``flush`` and ``layer_cfg`` (one copy flop of the host side fans out to the
input side's partitions, within the budget of the control copies), holds
the lane sender and drives the lane links to the slices; its
``alloc_idle`` (the allocator's and the lane sender's idle) leaves through
a flop. The lane FIFOs stay flops: each lane is four ``lsn_sync_fifo``
banks of 8 x 42 bits written in one cycle each (up to four entries a cycle
into a lane), so no array reaches 1,024 bits.

Status collection. ``lsn_part_pmem`` (since the IDP-control cut
``lsn_part_idp``) collects the row FSMs' and the
allocator's status flops: ``inp_idle`` is the AND of its own units' idle
levels, the eight row FSMs' ``idle`` and ``alloc_idle``, registered once
more (two cycles after the row FSMs' state, inside the drain's 32-cycle
wait); ``zero_skip`` and ``stall_input`` are the OR of the row FSMs' flops
(and the control's lookup stall), through the existing output register. Events, injection filters and the MBIST read-data
register are unchanged (the row FSMs and the allocator have no RAM).

Unpacker boundary (lsn_part_unpack <-> lsn_part_pmem). ``lsn_unpack_pack``
keeps the line assembly and the ring pointer; its write queue and the
writer position move into ``lsn_unpack_wq`` (``lsn_unpack`` composes the
two directly for the unit), which ``lsn_part_pmem`` holds with the pixel
memory, so the writer position still moves at the pixel memory's grant of
a write and the hazard rules of the IDP are unchanged.

* Queue entries ``{last, row, grp, line address, data}`` (``LA_W`` + 142
  bits) leave ``lsn_part_unpack`` from a link register (``wq_valid``,
  ``wq_data``) and are pushed into the queue as they arrive. The line
  assembly pushes only with a credit: a counter reset and cleared to
  ``LSN_BND_WQ_DEPTH`` = 6 (the queue's depth in ``lsn_part_pmem``; 4 in
  ``lsn_unpack``), down on every push, up on every ``wq_credit``, the
  registered pulse of a queue line written. The credit loop (push, link
  register, queue head, grant, credit flop) is two cycles longer than the
  unit's queue-full flag, hence two entries more.
* Clear. Both partitions see the streamed pass start and flush in the same
  cycle (one copy flop of the host side): the queue, the link register and
  the credits are cleared together, and a line written in that cycle
  returns no credit. A format error clears the line assembly, the link
  register and the credits at once and the far queue one cycle later
  (``wq_err``, a flop); a credit that comes back in the cycle after a clear
  is ignored. In that one cycle the queue's head may still be written, one
  line more than in the unit; the layer is aborted after a format error
  anyway.
* Tracker writes leave through one register (``trk_wr_*``), one cycle later
  than in the unit, as do the queue entries, so a pair's tracker write still
  comes before its first line is written and the writer position moves to
  a pair only after its tracker entry (``lsn_unpack_wq`` counts the tracker
  writes as the tracker sees them). ``wr_wrap_ev`` leaves its own flop.
* Free space: ``tail_line``, ``tail_stable`` (tracker flops) and
  ``stripe_bot_row`` (a flop of the IDP control) go to the line assembly
  with no further stage, as in the unit. Since the input-port timing
  change (next bullet) they pass one register of ``lsn_part_unpack``
  first.
* Input-port registers of ``lsn_part_unpack``: ``layer_cfg`` (``cfg_q``),
  ``pass_cfg``'s RESID bit (``resid_q``, which gates the parser's start)
  and the three free-space inputs (``tail_q``, ``tail_stable_q``,
  ``bot_row_q``, together, so that they describe one cycle) are registered
  once before the parser and the line assembly. Why: with the layout's
  input budget (0.40 of the period, section Layout budgets) a configuration
  field reached the group FIFO counts of the receiver through the parser's
  group and segment decisions, and the tail through the ring-full stall:
  ``make synth-unit UNIT=lsn_part_unpack`` +258.9 ps, +50.9 ps with the
  layout budgets (synthesis page, Partitions alone before placement).
  Cycles: ``layer_cfg`` changes at least eight cycles before the pass's
  first ``pass_start`` and holds to the layer's end (sequencer page, Chain
  FSM), so its copy equals it whenever the unpacker uses it; RESID is final
  from the pass setup's RDY step, at least two cycles before seq's
  ``pass_start`` (FENCE, PSTART), so its copy equals it from the
  ``pass_start`` the unpacker sees on; the free space
  is seen one cycle later. The tail only moves forward (frees lines) except
  at a streamed ``pass_start``, which also restarts the ring pointer, so a
  tail one cycle old never lets the writer past the tracker's tail; an
  overflow is reported at most one cycle later; the ring-full stall ends at
  most one cycle later, against a ring of ``LSN_PM_LINES`` lines. No port
  changes its cycle.
* Status: the format and overflow events and their addresses leave
  ``lsn_part_unpack`` through one register each, as they left the input
  partition before; ``unp_idle`` (receiver, parser, line assembly, credits
  full, link register empty), ``stall_space`` and the beat-taken level for
  ``inp_progress`` through one flop each, and ``lsn_part_pmem`` adds the
  queue's own busy to the idle AND (since the IDP-control cut: ``lsn_part_idp``,
  through the ``wq_busy`` flop, subsection below).

IDP-control partition (lsn_part_idp)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured before the cut: ``make synth-unit UNIT=lsn_part_pmem`` (driver-monitor,
``SYNTH_HIERARCHICAL=1``) on commit ca6d732: 51,316 cells, 7,446 flops, 112
macros (80 ``fakeram7_256x32``, 32 ``fakeregfile_128x64``), core slack +626.7
ps before placement (WC, data pins). Per kept module (``synth_stat.txt``):

=====================================  =======  ===============================
module (instance path)                 cells    contents
=====================================  =======  ===============================
lsn_part_pmem itself                   18,600   the modules synthesis flattened
                                                into it: the eight pixel FIFOs,
                                                lsn_trk's own logic,
                                                lsn_unpack_wq's writer position,
                                                the MBIST copies, the injection
                                                filters; the pop, grant and
                                                read-return registers, the
                                                output register (4,775 flops)
u_pixmem (own logic)                   12,711   request decode, nine-way
                                                arbiters of four banks, bank
                                                registers, read-return select
                                                of eight readers, error search
u_pixmem banks (4 x tile, dec., enc.)  8,268    tile 1,086, SEC-DED decoder
                                                593, encoder 388, each bank
u_unpack_wq.u_wq (the queue FIFO)      4,781    6 x 155 bits: 5.1 cells per bit
u_idp_ctl                              2,604
u_merge                                2,211
u_trk.u_ram (wrapper and tile)         2,141    1,064 + 1,077
=====================================  =======  ===============================

The wrapper's 18,600 split by its flops (*estimate*: storage at the write
queue's measured 5.1 cells per bit, a register with an enable about 3 cells
per bit): the pixel FIFOs, 8 x 5 x 56 = 2,240 bits, about 11,500; the
read-return registers, 8 x 131 bits, about 3,100; the five MBIST copies, 5 x
157 bits, about 2,400; the tracker's own logic, the writer position, the
filters and the output register the rest, about 1,600. The readers'
request and grant logic is small in the wrapper (eight masked requests,
eight grant flops); the select of eight 128-bit answers from four banks is
part of pixmem's own 12,711.

The pixel FIFOs and the merge alone (about 13,900) would leave
``lsn_part_pmem`` at about 37,400, below the limit but above the 32,000 aim.
The IDP control and the tracker go with them: they talk to each other by a
same-cycle lookup handshake and to the row FSMs, the FIFOs and the merge,
and their one input from the pixel memory's side is the writer position,
which already leaves flops of ``lsn_unpack_wq``. So the cut crosses only
flops and levels and adds no cycle to any pixel, read, lookup or
writer-position path.

Contents:

* ``lsn_part_idp`` (new): ``lsn_idp_ctl`` (``FSM_LAT`` = 1, with its copy
  flops to the row FSMs), ``lsn_trk`` with its injection filter
  (``lsn_bnd_inj``) and its MBIST bus copy (``lsn_bnd_mbcp``, one copy), the
  eight pixel FIFOs and their pop flops, ``lsn_idp_merge``, and the input
  side's status collection: the pass-done, residency, idle, stall,
  zero-skip and progress flops and the tracker's event register.
* ``lsn_part_pmem`` (smaller): ``lsn_unpack_wq`` and its credit flop,
  ``lsn_pixmem``, the registered grants, masked requests and read-return
  registers of the eight readers, the pixel-memory injection filter, one
  MBIST bus copy per bank (4 / 8), the pixel-memory event register, the
  input side's MBIST read-data register, and one new flop, ``wq_busy``.
* ``lsn_part_input`` connects six partition kinds; its ports, and so
  ``lsn_npu``, are unchanged. ``lsn_part_rowfsm``, ``lsn_part_alloc`` and
  ``lsn_part_unpack`` are unchanged.

Crossings of the cut (widths driver-monitor / front-camera; ``LA_W`` = 12 /
15):

=====================  =======  =============  =========================  =====
signal                 width    from -> to     driving flop               added
=====================  =======  =============  =========================  =====
``wr_row``             10       pmem -> idp    ``lsn_unpack_wq`` wrow_q   0
``wr_grp``             3        pmem -> idp    ``lsn_unpack_wq`` wgrp_q   0
``wr_line``            LA_W     pmem -> idp    ``lsn_unpack_wq`` wl_q     0
``unp_pass_done``      1        pmem -> idp    ``lsn_unpack_wq`` done_q   0
``wq_busy``            1        pmem -> idp    new flop: queue not empty  see
                                               or an entry arriving       Idle
``trk_mbist_rdata``    144      idp -> pmem    none: the tracker RAM's    0
                                               raw read data (exempt)
=====================  =======  =============  =========================  =====

The other links of the two partitions keep their driving flops and
latencies and only change their end: the tracker writes (``trk_wr_valid``,
``trk_wr_row``, ``trk_wr_grp``, ``trk_wr_line``), ``wr_wrap_ev`` and the
unpacker's status flops (``unp_idle``, ``unp_stall``, ``unp_progress``)
go from ``lsn_part_unpack`` to ``lsn_part_idp`` (``trk_wr_valid`` also
to ``lsn_part_pmem``, whose write queue counts it); ``tail_line``,
``tail_stable`` and ``stripe_bot_row`` come from ``lsn_part_idp``; every
row-FSM control input, ``ent_pop``, the pixel FIFOs' write port and the
row FSMs' status flops run between ``lsn_part_rowfsm`` and
``lsn_part_idp``; the read ports stay between ``lsn_part_rowfsm`` and
``lsn_part_pmem``; the pixel bus and ``alloc_idle`` run between
``lsn_part_idp`` and ``lsn_part_alloc``. Outputs of ``lsn_part_input``:
``idp_pass_done``, ``trk_resident``, ``inp_idle``, ``trk_ce_ev``,
``trk_ue_ev``, ``trk_err_addr``, ``inj_done_trk``, ``stall_input``,
``zero_skip`` and ``inp_progress`` leave ``lsn_part_idp``'s output register
(the stage of ``lsn_part_pmem``'s register before); ``pm_ce_ev``,
``pm_ue_ev``, ``pm_err_addr``, ``inj_done_pm`` and ``mbist_rdata`` leave
``lsn_part_pmem`` as before. Control copies (``layer_cfg``, ``pass_cfg``,
``pass_start``, ``flush``), ``inj_once``, ``mb_port``, ``mb_port_enable``
and ``scan_en`` reach both; ``inj_ecc_trk`` goes to ``lsn_part_idp``,
``inj_ecc_pm`` to ``lsn_part_pmem``.

Hazards and clear windows:

* Writer position: the IDP control reads ``wr_row``, ``wr_grp`` and
  ``wr_line`` in the same cycle as before (the queue's flops, wires to the
  IDP control's own registers and compares), so the IDP hazard rules (a row
  FSM never reads a line the writer has not completed; the writer stalls on
  the tracker's tail) hold unchanged. The paths from these ports have the
  input budget of the layout (section Layout budgets).
* Idle: ``inp_idle`` is the AND of ``unp_idle``, not ``wq_busy``,
  the IDP control's idle (which contains the row FSMs' idle flops and the
  merge's busy), ``alloc_idle`` and not the tracker's ``rd_busy``,
  registered in ``lsn_part_idp``. ``rd_busy`` (tracker page, Errors and
  injection) is high while a tracker RAM read is in flight, also one that a
  flush cancelled, whose answer the IDP control no longer waits for: so the
  read's ECC event is in ``trk_ce_ev`` / ``trk_ue_ev`` no later than
  ``inp_idle`` rises (section Host side).
  ``wq_busy`` in cycle t is the OR of the queue's not-empty level and its
  push (``wq_valid``) of cycle t-1, registered: a line in the queue in
  cycle t was there in t-1 or pushed in t-1, so ``wq_busy`` is high in
  every cycle in which the queue holds a line. ``inp_idle`` is never high in a cycle in which it was low
  before the cut; it rises at most one cycle later (after the queue's last
  write), inside the drain's 32-cycle wait.
* Pass done: ``idp_pass_done`` is the AND of the IDP control's pass-done
  flop and ``unp_pass_done``, registered in ``lsn_part_idp``; both are flops
  wired to it as before, so the level has the same cycle and
  ``LSN_BND_DONE_LAT`` keeps its margin.
* Clear: nothing is in flight between the two partitions (levels and the
  MBIST read data only). Both take the input side's copies of ``flush`` and
  ``pass_start`` in the same cycle, so the write queue, the writer
  position, the IDP control, the tracker, the pixel FIFOs and the merge
  clear in the same cycle as before. No boundary cell, credit or clear
  window is added; the pixel FIFOs' credits (row FSM) and the write queue's
  (``lsn_part_unpack``) keep their loops, since each FIFO moves with its
  pop flops and the queue stays with its credit flop.
* MBIST: the tracker's copy in ``lsn_part_idp`` is loaded from the block's
  MBIST port in the cycle of the others (T+1), with the same address and
  data widths as before (the wider of ``LSN_PM_BA_W`` and the tracker's
  entry address; 137 data bits), so an address above the tracker's reaches
  it as before. The tracker RAM's raw read data crosses to ``lsn_part_pmem``
  unregistered and is ORed with the banks' into the MBIST read-data flop in
  T+3, as before: ``LSN_MBIST_RD_LAT`` is unchanged. ``trk_mbist_rdata``
  is exempt from the registered-boundary rule (``syn/bnd_check.tcl``), like
  the PRE side's raw RAM ports; ``syn/lsn_part.sdc`` gives the MBIST
  raw-data budgets to the MAC group and the slice controller only, so this
  port and its input in ``lsn_part_pmem`` are timed with the default
  budgets (known-issues page).
* Injection: the tracker's filter moves with the tracker and the
  pixel memory's stays; each still sits in its RAM's partition, so the ONCE
  rule is unchanged.
* Events: ``trk_ce_ev`` / ``trk_ue_ev`` / ``trk_err_addr`` leave
  ``lsn_part_idp``'s output register and the pixel memory's events leave
  ``lsn_part_pmem``'s, each one flop after its unit as before.

Rate: no cycle is added between the row FSMs, the pixel memory, the
tracker, the pixel FIFOs, the merge and the allocator, nor on the writer
position; only the idle level can rise one cycle later. The layers' cycle
counts are therefore expected to equal those before the cut; ``make perf``
(``top_perf``, ``top_perf_groups``) measures them (section Input side:
tests).

Estimates (driver-monitor, *estimates* from the measurement above, before
the synthesis of the new wrappers):

=================  =========  ================================================
partition          estimate   how
=================  =========  ================================================
lsn_part_idp       20,600     pixel FIFOs about 11,500, merge 2,211, IDP
                              control 2,604, tracker RAM 2,141 and its own
                              logic about 1,500, its MBIST copy about 470,
                              output register, pop flops and idle about 200;
                              32 macros
lsn_part_pmem      30,700     pixmem with its banks 20,979, write queue 4,781
                              and its position, read-return registers about
                              3,100, four MBIST copies about 1,900, filter,
                              event and MBIST read-data registers; 80 macros
=================  =========  ================================================

Measured (synthesis page, Pixel-memory partition and its IDP-control cut:
``make synth-unit``, driver-monitor, commit 8113096): ``lsn_part_pmem``
31,500 cells, 3,732 flops, 80 macros, +622.6 ps; ``lsn_part_idp`` 19,931
cells, 3,715 flops, 32 macros, +757.4 ps (WC, before placement). Both are
within the 40,000-cell limit and the 32,000 aim.

Runs on commit 8113096 (the cut), in the build folder, with the checkers:

* ``verilator --lint-only -Wall`` of ``lsn_part_idp``, ``lsn_part_pmem``
  and ``lsn_part_input`` in both configurations: clean; ``make lint``
  (63 checks: Verilator on the 30 tops of ``lint/tops.txt`` in both
  configurations, slang, Verible's format check): every check ok.
* ``syn/elab.tcl`` of the same three tops in both configurations: ok;
  ``syn/bnd_check.tcl`` with ``LSN_BND_TOPS`` set to the six input-side
  wrappers: every one PASS in both configurations (driver-monitor output
  bits checked: lsn_part_input 367, lsn_part_unpack 286, lsn_part_pmem
  1,235, lsn_part_idp 465 with 144 exempt, lsn_part_rowfsm 74,
  lsn_part_alloc 88; front-camera 628, 292, 1,241, 474 with 144 exempt,
  77, 346). ``make elab`` (``JOBS=2``) on commit 1a86175 (the RTL of
  8113096): all 62 checks ok (the elaboration of the 30 tops of
  ``lint/tops.txt`` and the boundary check of every wrapper, in both
  configurations).
* Top level (``python3 dv/run_tests.py -k
  '^top_(3x3_directed|random_s[12]|i8_3x3|err_.*|abort_.*|resident|mbist)@dm$'``):
  29 of 29 passed; the same at front-camera: 29 of 29 passed.
* ``top_perf@fc`` and ``top_perf_groups@fc``: MAC-active 99.93% (99.96%
  with 256 input maps in two groups), density ratio 31.39% (94,394 against
  300,729 core cycles), read utilization 92.39% and 92.39 / 91.39 / 92.80 /
  91.65% for 1 / 2 / 4 / 8 groups (over the whole layer 91.55 / 90.56 /
  91.94 / 90.81%), write-beat utilization 95.56% (2,176 W beats in 2,277 bus
  cycles): every figure equal to the README's (commit d3669c2), every
  target met. The other ``make perf`` tests were not run on the cut.

What a test of the cut can see (for the tests of this cut, written from
this section): the same cycle counts as before at the top level; a layer
with the write queue busy while every other input-side unit is idle never
gives ``inp_idle``; tracker and pixel-bank MBIST reads and writes at
``LSN_MBIST_RD_LAT``; tracker and pixel-memory ECC injection (once and
continuous) with their events and addresses; pass done and residency after
an abort and an immediate restart.

Input side: tests
-----------------

Run on commit bd19f24 (the cut) in the build folder, with the checkers:

* Unit benches of the split units, as they are in the tree (``lsn_idp``
  with ``FSM_LAT`` = 0, ``lsn_unpack`` with the write queue connected
  directly): ``python3 dv/run_tests.py -k '^idp_'`` 94 of 94 passed and
  ``-k '^unpack_'`` 64 of 64 passed (both configurations).
* The same benches on a scratch copy of the tree (outside the repository)
  whose ``lsn_idp`` composes the row FSMs as the partitions do
  (``FSM_LAT`` = 1, five-entry pixel FIFOs, registered grants, answers,
  pops and status flops, the masked request) and whose ``lsn_unpack``
  feeds the queue as ``lsn_part_unpack`` does (link register, six credits,
  the tracker writes one cycle later): ``idp_*`` 94 of 94 passed,
  ``unpack_*`` 64 of 64 passed. Cycles against the tree's ``lsn_idp``:
  idp_rate@fc 11,268 against 11,203 (pass start to the last eos), idp_g2@dm
  1,174 against 1,092, idp_g8@dm 1,228 against 1,151 (the group switches
  wait on the longer fetch loop), idp_i8_rate@fc 11,233 against 11,199,
  idp_k1@fc (five stripes of one 1x1 row) 623 against 603, 4 cycles per
  stripe.
* Top level, driver-monitor, through ``lsn_npu`` (``python3 dv/run_tests.py
  -k '^top_(3x3_directed|random_s[12]|i8_.*|err_.*|kpath_pf|mbist|inj_.*|abort_.*|qch.*|resident)@dm$'``):
  39 of 39 passed (top_3x3_directed, top_random_s1 and s2, the seven
  top_i8 layers, every top_err test including the INT8 stream errors and
  the pixel-memory overflow, top_kpath_pf, top_mbist, top_inj_once_kbank
  and par, top_abort_restart, top_qch, top_resident).
* Top level, front-camera, the same set and ``top_i8_k8``: 40 of 40 passed.
* Performance, front-camera, through ``lsn_npu`` (``python3
  dv/run_tests.py -k '^top_perf(|_groups|_i8|_kernel|_dens32)@fc$'``, RTL
  of bd19f24), against the README's figures of the tree before the cut:
  top_perf MAC-active 99.92% (99.91%), with 256 input maps in two groups
  99.99% (99.98%), 25% against 100% density 31.34% (31.33%; 94,194 against
  300,567 core cycles), read utilization 93.89% (93.89%), write-beat
  utilization 95.61% (99.91%: 2,176 W beats in 2,276 bus cycles);
  top_perf_groups read utilization 93.89 / 92.00 / 90.44 / 91.56% for 1 /
  2 / 4 / 8 groups (unchanged); top_perf_i8 99.93%, 54.24% and 99.87%
  (unchanged); top_perf_kernel 99.94%, 30.46% and 42.75% (unchanged);
  top_perf_dens32 26.39% (26.38%; 310,559 against 1,176,599 core cycles).
  Every target is met. The write-beat layer (1x1, 3 in, K=8, 32 stripes of
  one row each) took about 98 bus cycles more, about 4 core cycles per
  stripe. The cause is inferred from the boundary, not traced: at each
  stripe change the control sees the row FSM's done one cycle late, the
  launch and the row starts reach the FSM one cycle late, and the first
  line's read takes one cycle more for the grant and one for the answer.
  A launch copy loaded from the control's next-state decode and a done
  flop loaded from the row FSM's next state (no done guard then) were
  tried in the boundary emulation of the unit benches only (94 of 94
  passed): idp_k1@fc 620 against 623 cycles, idp_rate@fc 11,259 against
  11,268, idp_g8@dm 1,241 against 1,228; they take back less than a cycle
  per stripe and are not built.
* ``make elab`` (``ELAB_JOBS=2``) on the tree of commit a0a92ff (the RTL of
  bd19f24): every elaboration check and every wrapper's boundary check
  passed in both configurations, the input side's with the counts below.
* ``syn/bnd_check.tcl`` with ``LSN_BND_TOPS`` set to the five input-side
  wrappers: every one PASS in both configurations (driver-monitor output
  bits checked: lsn_part_input 367, lsn_part_unpack 286, lsn_part_pmem
  1,673, lsn_part_rowfsm 74, lsn_part_alloc 88; front-camera 628, 292,
  1,685, 77, 346).

PRE side: kernel loader, column partitions, reduction, activation and encoder
-----------------------------------------------------------------------------

The former PRE partition (lsn_pre with the kernel loader, about 107,000
cells at commit e1fe03a in flops, about 87,000 estimated with its RAMs and
more with INT8 and the expander) is cut at registered points of PRE's
pipeline into five partition kinds. The first cut (four kinds, commit
cef1629) put the scheduler, the reduction, the rescale, the pool state and
the chunk FIFO into one reduction partition; make synth-dm on commit
a0c070f measured it at 42,267 cells (synthesis page), above the
requirements' 40,000-cell partition limit (rescale 14,866, pool 7,788, lane
select 5,539, chunk FIFO 4,916, reduction tree 4,506, the rest about
4,600). It is cut once more at the register of the bias add, into the
reduction partition and the activation partition. PRE's stages are the ones
of the PRE page (section Pipeline); the cuts add two stages between the
scheduler and the reduction tree and one after the bias add, none in a loop
that sets a rate.

* ``lsn_part_kload``: the loader and its expander, the bias file (written
  by the loader inside the partition; read by requests from
  ``lsn_part_pred``), the kernel stream's receiving skid buffer, the
  per-slice kernel-write copies and ``kl_pass_done`` copies (section
  Kernel-write bus), and the loader's status, CRC, ``kd_stop`` and format
  event flops. It serves the host side and the slices for everything of the
  kernel path, as the former PRE partition did. Not changed by the second
  cut.
* ``lsn_part_pcol``, one per slice: the slice's 16 column-buffer RAMs with
  their encoders and write pointer, and the read of the slice's 4 codewords
  of a unit: RAM access, the 4:1 select into decoder order (s2), the four
  SEC-DED decoders and the map-order select (s3), registered. Its logic is
  not changed by the second cut; its ``wr_cycle`` input now comes from
  ``lsn_part_pact`` and its raw MBIST read data goes there.
* ``lsn_part_pred`` (reduction partition): the scheduler with the fill
  count of every slice and the chunk-slot counter, the ``credit_ret``
  flops, the read command to the column partitions, the bias request to
  the kernel-loader partition, the lane select (s4), the reduction tree,
  the bias add (s5+LV) and its register, which is the unit link to
  ``lsn_part_pact``; the column-buffer SEC-DED event register and the final
  merge of PRE's SEC-DED events; ``pre_pass_done``; the collection of the
  PRE side's idle, progress and stall levels. It holds no RAM, no MBIST
  bus and no injection filter.
* ``lsn_part_pact`` (activation partition, new): the unit link's receiving
  register (s6+LV), the rounding add (s7+LV), shift, saturation and ReLU
  (s8+LV), the pool state with its RAMs and forwarding (read issued in
  s7+LV, decoded in s8+LV, pool stage s9+LV), the chunk FIFO with its read
  pipeline, the chunk link's sending skid buffer, the chunk-slot return
  flop, the event register of the chunk FIFO and pool state, the PRE
  SEC-DED injection filter (the one that drives ``inj_done_pre``), the
  ``wr_cycle`` flop, the MBIST bus copies of its RAMs and the PRE side's
  MBIST read-data register.
* ``lsn_part_penc``: lsn_pre_out (aligner, encoder, pack) behind the chunk
  link's receiving skid buffer, and the word stream's sending skid buffer.
  Not changed (its chunk link now comes from ``lsn_part_pact``).

``lsn_part_preside`` holds the five kinds (one lsn_part_pcol per slice, its
``slice_idx`` tied there) and only connects them; ``lsn_npu`` instantiates
it in place of the former PRE partition, with the same ports (unchanged by
the second cut). ``lsn_part_host`` keeps its ports: its PRE copies of
``flush``, ``pass_start``, ``layer_start``, ``kp_start`` and of the MBIST
bus (all from flops) fan out to the five kinds, so every PRE-side partition
sees a pulse in the same cycle (T+1 after seq). Each host-side input of the
former PRE partition comes from the one partition that makes it (table
below).

The unit blocks follow the cut (PRE page): ``lsn_pre_red`` holds what
``lsn_part_pred`` holds (with the new ``lsn_pre_biasadd``), the new
``lsn_pre_act`` what ``lsn_part_pact`` holds (``lsn_pre_rescale`` without
the bias add, ``lsn_pre_pool``, ``lsn_pre_ckfifo``, the slot-return flop,
the event register), and ``lsn_pre`` connects them as the partitions do,
with the boundary registers in place and without the boundary cells (skid
buffers, injection filters, MBIST copies).

Crossings and their latency (every output from a flop, apart from the two
MBIST read-data exemptions below). Widths: ``C_W`` = log2(C), ``GW`` = C_W
+ 1 (the unit-group index), ``EA_W`` = C_W + 9 (PRE's SEC-DED event
address); driver-monitor C = 2 (C_W 1, GW 2, EA_W 10), front-camera C = 8
(3, 4, 12).

=====================  ==============  =========  ==========================================
link                   from -> to      bits       driving flops, latency
=====================  ==============  =========  ==========================================
hand-off               slices -> pcol  C x 2,048  ``hand_data`` of slice s to pcol s,
                       and pred, pact  + C        ``hand_valid`` of every slice to every
                                                  pcol, to pred (fill counts) and to pact
                                                  (the injection term): wires from the MAC
                                                  groups' flops; as before
``credit_ret``         pred -> slices  C          pred's credit flops, no stage added: the
                                                  credit loop is unchanged
read command           pred -> pcol    GW + 5     ``rc_valid``, ``rc_g``, ``rc_row``,
                                                  ``rc_ptr`` (2), ``rc_consume``: the
                                                  scheduler's s0 decision registered (s1)
column data            pcol -> pred    512 + 8    16 x 32 decoded values in map order and
                                       per slice  4 + 4 ce/ue flags, from the s3 register
bias request           pred -> kload   GW + 7     ``br_valid``, ``br_grp``, ``br_cnt`` (5),
                                                  ``br_bank``: the s0 decision registered
                                                  (s1)
bias data              kload -> pred   512        the bias file's registered 16 words
                                                  (``rd_data``), LEAD = LV + 4 cycles after
                                                  the request, used by the bias add (s5+LV)
unit link (new)        pred -> pact    1 + 512    ``ux_valid``, ``ux_acc`` (16 x int32: the
                                       + GW + 9   cluster sum plus the bias, modular),
                                                  ``ux_tag`` {pass_end, row_end, cnt (5),
                                                  last, first, g (GW)}: the bias-add
                                                  register of s5+LV (``lsn_pre_biasadd``);
                                                  pact's receiving register takes them one
                                                  cycle later (s6+LV). A pipelined valid, no
                                                  back-pressure (chunk slots, below).
                                                  524 bits on driver-monitor, 526 on
                                                  front-camera
chunk-slot return      pact -> pred    1          ``ck_slot_ret``: pact's flop of "a chunk
(new)                                             left the chunk register" (taken by the
                                                  chunk link's sender); pred's slot counter
                                                  counts it one cycle later
activation events      pact -> pred    2 + 2      ``act_ce_ev``, ``act_ce_addr``,
(new)                                  x EA_W     ``act_ue_ev``, ``act_ue_addr``: pact's
                                                  event register (chunk FIFO before pool
                                                  state), the stage of the former merge
                                                  register; 22 bits on driver-monitor, 26 on
                                                  front-camera
pact idle (new)        pact -> pred    1          ``pact_idle``: pact's idle flop
``wr_cycle``           pact -> pcol    1          pact's flop, loaded in the cycle before a
                                                  chunk-FIFO or pool-state write of pact
                                                  (formerly pred's)
chunk link             pact -> penc    263 + 1,   valid/ready, ``lsn_skid_buf`` at each end
                                       ready 1    (the sender now in pact), payload the
                                                  263-bit chunk
penc status            penc -> pred    4          flops: ``last_acc`` (the bundle with
                                                  ``wd_last`` accepted), idle, output stall,
                                                  progress
kload status           kload -> pred   2          flops: idle, progress
MBIST read data        pcol, kload     C x 144    raw (exemption), ORed with pact's own RAMs'
                       -> pact         + 144      raw data and registered in pact
=====================  ==============  =========  ==========================================

Outputs of the PRE side to the host side, by partition (the ports of
``lsn_part_preside``): pred drives ``pre_pass_done``, ``pre_idle``,
``pre_ce_ev`` / ``pre_ce_addr``, ``pre_ue_ev`` / ``pre_ue_addr``,
``stall_output``, ``pre_progress`` and ``slc_credit_ret``; pact drives
``inj_done_pre`` and ``mbist_rdata``; penc the word stream; kload everything
of the kernel path, the bias parity event and ``inj_par_done_bias``, as
before.

Latency in PRE's pipeline (stage names of the PRE page, section Pipeline):
the scheduler decides in s0; its decision is registered as the read command
(s1), so the column partitions' RAMs take the address at the end of s1; the
RAM access and the select into decoder order (s2) and the decode (s3)
follow, the s3 register being the column partition's output; pred's lane
select register (s4) picks lane j's slice ``(q << CLUSTER_LOG2) + j`` for
j < K and zero otherwise; the tree (s5..s4+LV) and the bias add (s5+LV)
follow in pred. The bias request leaves pred registered in s1 and the bias
file in kload answers ``LEAD`` = LV + 4 cycles later, in step with the bias
add (unchanged by the second cut: lsn_part_kload keeps its ports and
timing). The bias-add register is the unit link; pact registers it again
without logic (s6+LV, the extra stage of the second cut: a 33-bit add
behind the 0.40-period input budget would leave no margin of the +300 ps
aim), then rounds (s7+LV, the pool-state read of the unit issued), shifts,
saturates and applies ReLU (s8+LV, the pool-state words decoded) and pools
(s9+LV, the chunk or the pool state written). A unit issued in cycle t
writes its chunk at the end of t+LV+9 (before the second cut t+LV+8); the
chunk link's two skid buffers follow as before. The extra stage only
lengthens the latency from hand-off to output words, by one cycle.

Credit loop: the hand-off reaches pred (``hand_valid``, its fill count) and
pcol (the RAM write) in the same cycle as before; pred decides in s0 as
before and its credit flop drives ``credit_ret`` in the next cycle, so the
loop stays 10 cycles (PRE page, Column buffers and credits); the second
cut's stage is behind the lane select and outside the loop. Reuse of a
buffer: the RAMs read a buffer one cycle after its credit left pred (the
credit flop and the read-command flop are loaded in the same cycle); the
slice's next hand-off into it reaches pcol at the earliest 8 cycles after
that, so a read still never meets a write of the same word. pcol keeps its
own write pointer and a guard count (+1 per hand-off of its slice, -1 per
``rc_consume`` of an active slice, one cycle after pred's): a hand-off while
the guard is at 4 is ignored, as pred's fill count ignores one without a
credit; the two differ only for a hand-off without a credit, which the
checker flags.

Chunk-slot loop: pred's scheduler issues a unit that ends a window only
while a chunk FIFO slot is free (PRE page, Pipeline); the slot comes back
when the chunk leaves pact's chunk register. A unit issued in t is written
at the end of t+LV+9, read from the FIFO in t+LV+10, in the codeword
register at the end of t+LV+11 and in the chunk register at the end of
t+LV+12; the sender takes it in t+LV+13 at the earliest, ``ck_slot_ret``
pulses in t+LV+14 and the slot can be used again in t+LV+15. The loop is
LV+15 cycles (16 on driver-monitor, 18 on front-camera; LV+13 before the
second cut), below the 32 slots (``CHUNK_DEPTH``), so the slots still do
not limit the rate of one unit per cycle: the extra stage and the return
flop lie in this loop, which does not set a rate with 32 slots. The
FIFO never overflows: a slot returns only after its entry was read.

Events (PRE page, Error behaviour; the timing and order are unchanged by the
second cut): pcol registers, per decoder, the ce/ue flags of the unit it
read (only a slice of the unit's cluster reads and reports; flush drops
them). pred takes the first failing slice and decoder in the PRE page's
order (lane ascending, then decoder), forms the address from the unit's
group, row and buffer (carried in pred's tag pipeline) and registers it in
its column-buffer event register (D+2 for a decode in cycle D). pact's
chunk FIFO and pool state register their decoder flags (D+1) and pact's
event register takes the first of them, chunk FIFO before pool state (D+2),
cleared by flush as before. pred's output flop takes the final merge of the
two D+2 registers, column buffers first: ``pre_ce_ev`` = the OR of both
registers' ce, ``pre_ce_addr`` = pred's address if its register holds one,
else pact's (likewise ue), at D+3 as before the second cut, so
``fault_ce`` / ``fault_ue`` still rise 7 cycles after the decode. Several
failing words decoded in one cycle still give one event per class with the
address of the first in the order column buffers, chunk FIFO, pool state.
In the unit ``lsn_pre`` the same merge of the two registers is PRE's event
output (D+2, as before). Bias parity: the bias file's ``par_ev`` is
registered once in kload, as in the former partition.

Injection with ONCE (PRE page, Injection; kind LSN_INJ_PRE): every
SEC-DED write of PRE in one cycle is corrupted, and with ONCE exactly one
write cycle, wherever its words are. The SEC-DED RAMs written by PRE are
the column buffers (pcol) and the chunk FIFO and pool state (pact); pred
writes none and holds no filter. The column partitions and pact each hold
an lsn_bnd_inj filter fed with the same request; each filter's
``done_unit`` is the same *write cycle* term, computed in every partition
from inputs of that cycle: ``|hand_valid`` (any slice hands off) or a
chunk-FIFO or pool-state write of pact (in pact its own pool-stage valid;
in pcol ``wr_cycle``, pact's flop loaded in the cycle before such a write),
AND a non-zero request, AND not ``scan_en``. All filters therefore mask
from the same cycle and a ONCE request corrupts the writes of one cycle
only. pact's filter alone drives ``inj_done_pre`` (formerly pred's). The
bias parity filter is in kload, beside the bias file.

Clear windows: all five kinds see flush in the same cycle T. The chunk
link's skid buffers are cleared by their partition's window (a sender
cleared in T withdraws in T+1, inside the receiver's window T..T+2). The
read command, the column partitions' s1/s2 valids, the bias request, the
unit link's valid (pred's bias-add register) and pact's receiving register
are cleared by flush itself, as the stages they replace: a unit in pred's
register in cycle T is dropped by pact's receiving register in T. The
``wr_cycle`` flop and the chunk-slot return flop are cleared by flush; pred
resets the slot counter to 32 in T, and no chunk leaves pact after T (the
chunk FIFO and its read pipeline are empty from T+1), so the counter ends
full. The event registers are cleared by flush; an event already registered
in T-1 reaches pred's output flop in T and is reported, as before the second
cut. The kernel stream's receiver (kload) keeps both windows (its own and
``kd_clr``'s, section Clear windows).

Status: ``pre_pass_done`` leaves pred: pred sets its pass-done flop when
``last_acc`` (from penc's flop) has been seen and every column is consumed,
and registers it once more to the port; seq's ``LSN_BND_DONE_LAT`` still
holds (every PRE-side partition clears its state at pass_start in T+1).
``pre_idle`` leaves pred's flop: pred's own idle (scheduler, fill counts,
read and tag pipelines, the lane select, tree and bias-add register) AND
the idle flops of pact, kload and penc. Each of those includes its link
inputs in flight, so no unit is between two idle flops unseen: pact's idle
is ``!ux_valid`` (a unit in pred's register) AND its own stages, chunk
FIFO, read pipeline and slot-return flop empty AND ``!cx_valid`` (its
sender; the pool state's forwarding registers hold data, not work, and are
not part of it); penc's includes the chunk link's valid, kload's ``kd_valid``.
``pre_progress`` and ``stall_output`` are pred's flops of
the OR of its own term and kload's / penc's flops, as before;
``stall_output`` keeps the alignment of its two terms (two flops each).
``stall_kernel``, ``kl_*``, ``kd_stop`` and the kernel format event leave
kload's flops as before. A pass ends only after penc accepted its last
bundle; by then every chunk of the pass has left pact and its slot has
returned.

MBIST: the PRE identifiers of the PRE page are unchanged. kload takes the
PRE copy of the bus, the column partitions and pact their own copies
(section MBIST bus copies: pact registers the two copies formerly in pred,
chunk FIFO and pool state); a column partition passes ``mbist_en`` to its
RAMs only when ``mbist_id`` is ``LSN_MB_ID_PRE + slice_idx`` (its RAMs
carry the constant identifier ``LSN_MB_ID_PRE``). The column partitions' and
kload's read data are the RAM wrappers' raw MBIST data (a RAM output ANDed
with the wrapper's read flop, ORed over the partition's RAMs),
unregistered; pact ORs them with its own RAMs' raw data and registers the
result in the cycle of the former PRE partition's read-data flop, so the
read latency stays ``LSN_MBIST_RD_LAT``. These two ports
(``lsn_part_pcol`` and ``lsn_part_kload`` ``mbist_rdata``) are exempt from
the registered-boundary rule for the reason of the MAC group's: a flop would
add a cycle to the read latency. They are timed with the default output
budget (the layout constraints are not changed): macro clock-to-output, one
AND and an OR of 16 (pcol) or 16 (kload) words must settle in 0.30 of the
period. pact's ``mbist_rdata`` output is its register; pred has no MBIST
port.

Clock gating: the former PRE partition had no clock gate of its own; the
five kinds keep none (PRE runs whenever a layer runs).

Size estimates (driver-monitor, C = 2). Measured (make synth-dm on commit
a0c070f, synthesis page): lsn_part_kload 31,898, lsn_part_pcol 24,488 each,
lsn_part_pred 42,267 before the second cut, lsn_part_penc 20,835. The two
new kinds are estimates from that measurement (no synthesis of them has been
run when this section was written): the rescale's 14,866 cells split by its
structure (three registered stages of 16 values: the bias add, 16 adders of
32 bits with 512 + tag flops; the rounding add, 16 adders of 33 bits with 528
flops; the shift by up to 31, the saturation and ReLU with 256 flops) at the
ratio of the measured total to a count of those adders, shifters and flops.

==============  ===========  ================================================
partition       cells        how
==============  ===========  ================================================
lsn_part_pred   about        lane select 5,539, reduction tree 4,506 (both
                17,500       measured), bias add with its register about
                             4,400 (of the rescale's 14,866), scheduler, fill
                             counts, tag pipeline, read command, bias request,
                             event registers and status about 3,000 (of the
                             4,600 rest, without the chunk link's sender, the
                             MBIST copies and the read-data OR and register);
                             no macro
lsn_part_pact   about        rounding, shift, saturation and ReLU about
                27,500       10,500 (the rest of the rescale), the receiving
                             register about 1,100 (526 flops with enables),
                             pool 7,788 and chunk FIFO 4,916 (measured), the
                             chunk link's sender about 1,000, the MBIST copies
                             about 650, the read-data OR of C + 2 words and
                             its register about 900, the slot-return flop,
                             event register, idle, ``wr_cycle`` and filter
                             about 300; 13 macros (chunk FIFO 7, pool state 6)
==============  ===========  ================================================

Both are within the requirements' 40,000-cell limit and the 32,000 cells
aimed at (lsn_part_pact with about 4,500 of margin). Measured alone
(``make synth-unit UNIT=lsn_part_pred`` and ``UNIT=lsn_part_pact`` on
commit 34ae796, driver-monitor; synthesis page, PRE reduction and
activation partitions alone): lsn_part_pred 15,206 cells (2,260 flops, no
macro, core slack +622.6 ps before placement), lsn_part_pact 29,549 cells
(3,472 flops, 13 macros, +650.3 ps): both within the limit and the 32,000
aimed at, lsn_part_pact 2,049 cells above its estimate (the rescale).

How the cut is to be tested (tests written from this section by someone
other than its designer; the existing PRE unit tests and the top-level
tests run the composed blocks): the PRE-side bench on ``lsn_part_preside``
with the unit link and the chunk-slot loop at one unit per cycle (a dense
16-map K = C case and a pooled G = 2 case: no unit may wait for a slot when
fewer than 32 chunks are in flight); flush in each cycle of a unit's way
from pred's bias-add register to pact's chunk register (no chunk after the
flush, the slot counter full, ``pre_idle`` high within the PRE page's
bound); ``pre_idle`` never high while a unit is on the unit link or a slot
return is in flight; SEC-DED events of a column buffer, a chunk and a pool
state word decoded in one cycle (one event per class, address order column
buffers, chunk FIFO, pool state; at D+3 at the partition output); ONCE
injection with a hand-off and a chunk write in one cycle and in adjacent
cycles (pact's ``inj_done_pre`` once, every filter masked from the same
cycle); MBIST of identifiers ``LSN_MB_ID_PRE + 8`` and ``+ 10`` through
pact's copies and read-data register at ``LSN_MBIST_RD_LAT``; the boundary
check of ``lsn_part_pred`` and ``lsn_part_pact`` (``make elab``).

Kernel-loader partition size. It was first estimated at about 16,000
cells from the loader of e1fe03a and an assumed 6,000 for the expander;
the expander of commit 2f2af17 measured alone 27,159 cells (synthesis page,
Kernel path area), which put lsn_part_kload at about 42,000, above the
40,000-cell limit. Three ways were weighed, aiming at 32,000 cells:

* The expander in a partition of its own. The loader decides in the cycle
  of the beat whether a beat lies inside the part (the expander's room,
  its starved step and its look-ahead ``MRX``): that is what keeps the CRC
  and ``kl_kend`` exact and no byte of the next pass read. Across a
  registered boundary that decision arrives at least two cycles late, so
  it becomes a credit loop (credits for beats surely inside the part, a
  larger word buffer for the round trip), the starved case waits the round
  trip for every beat, and the 256-bit chunk, the beat and the events gain
  boundary flops on both sides; the format-error timing of the kernel
  memory page changes. Not chosen.
* The bias file in another partition. lsn_part_kload would be about
  35,000, above 32,000 with no margin for the estimate; lsn_part_pred
  (about 34,000) would pass the limit, lsn_part_penc (about 21,000) would
  take a 142-bit write link, the request and data links and an MBIST
  exemption of its own. Not chosen.
* A smaller expander at the same cycles (chosen). The count of the
  expander's structure (kernel memory page, Area of the expander) shows
  that three quarters of it are select trees, every one sized for the
  worst step: 18 copied words each selected 32:1 from the buffer, and
  four separate gathers in X each selecting over all 18 copied words. One
  rotation of the buffer, the second INT8 segment aligned in H and one
  gather in which output i selects among inputs 0..i do the same work,
  and beat-slot writes give each buffer word one source: about 12,600
  cells by the same count (about 9,900 at the ratio of the 2f2af17
  measurement to its count), and lsn_part_kload about 27,600.

The expander keeps its ports, its steps and every cycle: no latency is
added anywhere, the load rates (kernel memory page, Rates; ``make perf``'s
compressed kernel load) are unchanged, and the ports of lsn_part_kload and
every crossing of the PRE side's table stay as they are. The kernel memory
page's timing of ``kf_ev``, ``kd_stop`` and the done levels holds
unchanged. The figure is an estimate until ``make synth-unit
UNIT=lsn_kmem_loader`` (or ``make pnr PART=lsn_part_kload``) measures it.
``make elab`` (``ELAB_JOBS=2``) on commit 3b38730: every elaboration check
and every wrapper's boundary check passed in both configurations
(lsn_part_kload: 1,203 output bits checked, 144 exempt, on driver-monitor;
2,953 and 144 on front-camera).

Front-camera (not a layout target): lsn_part_pcol is the same module per
slice; lsn_part_pred grows with C (the lane select and the tree: 8 lanes);
lsn_part_pact does not depend on C but for the event address width and the
MBIST read-data OR (C + 2 words).

Layout budgets
--------------

``make pnr`` lays out one partition alone with ``syn/lsn_part.sdc``: the
core clock ``clk`` at 2.0 ns, and on the host-side partition ``clk_bus`` at
2.5 ns, asynchronous to it. Every input and output port other than the
clocks has a delay, as a fraction of its clock's period (the AXI and APB
ports, ``irq`` and ``rst_bus_n`` on the bus clock, every other on the core
clock):

================================  =======  =======  ========================
ports                             max      min      reason
================================  =======  =======  ========================
inputs                            0.40     0.05     the sender's output
                                                    budget (0.30) and 0.10 of
                                                    wire between partitions
outputs                           0.70     -0.05    a flop and its port
                                                    drivers settle within
                                                    0.30 of the edge and hold
                                                    0.05 after it
lsn_part_macgrp ``mbist_rdata``   0.40     -0.05    macro clock-to-output
                                                    (about 0.22 ns) and the
                                                    read-select and OR gates
lsn_part_sctl                     0.70     0.05     only an OR of eight into
``grp_mbist_rdata``                                 a flop follows
================================  =======  =======  ========================

Inputs are driven as by a ``BUFx4`` cell. ``rst_n`` (the synchronized reset,
released from a flop) has the input budget like any input, so recovery and
removal are timed. There is no false path, multicycle path or other timing
exception in ``syn/lsn_part.sdc``.

The bus partition ``lsn_part_bus``, the only one with both clocks, is laid
out with ``syn/lsn_part_bus.sdc`` (its line of ``syn/pnr_parts.txt`` names it
as ``SDC_FILE``): ``syn/lsn_part.sdc`` with its asynchronous clock group
removed (``unset_clock_groups -asynchronous -name group1``, the name OpenSTA
gives the group; its ``-all`` form is not implemented) and the crossing
bounds of ``syn/lsn_cdc.sdc`` (integration page, Clock-domain crossings):
``set_max_delay -ignore_clock_latency 2000`` from each clock to the other and
no hold check between them. OpenSTA ignores an unknown group name without a
message, so the crossing reports check the removal: with the group in place
no path between flops of the two clocks is found, and ``syn/sta_synth.tcl``
and ``syn/pnr_cdc.tcl`` fail. A bounded path that ends at an output port
subtracts the port's output delay from the 2,000 ps (OpenSTA's ``output
external delay``); the AXI payload outputs therefore leave bus-domain flops
(common cells page, lsn_axi_cdc), since the FIFO storage through the read
select to a port would have only 250 ps under the 0.70 output budget.
``qactive``, the OR of a core flop and the APB crossing's bus-domain
activity flop (Q-channel page), has two output budgets: the core one of the
table on ``clk_core`` from ``syn/lsn_part.sdc``, and the same fractions of
the bus period on ``clk_bus`` (max 0.70, min -0.05), referred to the bus
reference flop, which ``syn/lsn_part_bus.sdc`` adds with ``-add_delay``. The
setup checks of each source against the other clock's budget are false paths
of ``syn/lsn_cdc.sdc``, with their reason (integration page, Timing
constraints). The flow reads a copy of ``SDC_FILE`` in its results folder,
so the two files it reads are passed as absolute paths (``LSN_PART_SDC``,
``LSN_CDC_SDC``, from the same line through ``syn/pnr_report.py
--settings``); each file a partition's line names is part of its source
hash.

The budgets count from the clock edge at the flops on either side of a
port, not at the partition's clock port. Every port delay is given with
``-reference_pin``: it is referred to the clock pin of one flop of the
partition on the port's clock, the *reference flop*, so the port's arrival
(input) or required time (output) is that pin's clock arrival plus or minus
the budget. While the clocks are ideal (before the clock tree) that arrival
is the ideal edge, as at every flop, so the budgets are the ones of the
table. Once the clocks are propagated it is the reference flop's clock-tree
delay at the corner being timed: the WC checks take the WC tree, the BC
checks the BC tree. In the assembled block the flop on the other side of
the boundary sits at the end of a tree of the same depth (the top-level
clock tree balances the partition roots), so the sender's and the
receiver's tree delays cancel at each corner, as they do here against the
reference flop. The reference flop is one that launches an output port of
the clock's class, on the clock net (the free clock or a gated clock) that
launches the most of those ports, so that it has the tree delay of most
port flops: the launching flop of the first such port by name (MAC group:
``g_blk[0].u_mac.hand_row0_q[0]``, the hand-off flop of ``hand_data[0]``,
on the group's gated clock); without an output port of the class, the first
flop of the clock by name. The SDC prints the flop it chose.

The semantics were checked outside the make target on the flow's ``gcd``
design (asap7, clock 310 ps, the budgets of the table, both corners; OpenROAD
26Q2 with its OpenSTA): before the clock tree the reference pin's arrival is
0 (ideal) at both corners; after the flow's clock tree the input's launch
and the output's capture move with the reference pin's propagated arrival
at each corner (81.4 ps late and 73.2 ps early at WC, 40.0 ps and 36.8 ps at
BC; in the MAC group's clock-tree database 459.4 and 426.6 ps at WC, 291.1
and 270.1 ps at BC), and the flow's ``write_sdc`` keeps ``-reference_pin``
in every stage's SDC. OpenSTA takes the reference pin's arrival of the same kind as the data
path: the late arrival in a setup check and the early one in a hold check,
for inputs and outputs alike. Taken alone an output check is then
optimistic by the reference pin's early-late spread and an input check
pessimistic by it (MAC group after the clock tree: 32.8 ps at WC, 21.0 ps
at BC); across a boundary the two cancel, since the sender's output check
and the receiver's input check use the same kind of reference arrival: the
sender's flop launches late and the receiver's flop captures early (setup),
or the other way round (hold), as in the assembled block's own check of the
whole path. The flop-to-flop checks inside the partition have the usual
early and late edges.

Earlier budgets: the first MAC-group layout, timed with the budgets counted
from the clock port, missed setup on its outputs by 58.7 ps after the clock
tree; the second, with virtual port clocks carrying a fixed 450 ps latency
(the WC insertion delay) at both corners, met setup and missed hold at BC
by 102.7 ps (synthesis page, Layout): a single latency cannot serve both
corners, since inputs' hold at WC wants a large one and outputs' hold at BC
a small one.

Constants (lsn_defs.vh)
-----------------------

=====================  =====  ===============================================
name                   value  meaning
=====================  =====  ===============================================
LSN_BND_CTL_LAT        1      control pulses: host side to datapath partitions
LSN_BND_DONE_LAT       4      seq samples pass-done levels from this cycle
                              after pass_start
LSN_BND_CLR_LEN        3      clear window of a boundary cell, in cycles
LSN_BND_GRP_DEPTH      4      group-stream receiver FIFO per group, credits
LSN_BND_LANE_DEPTH     4      lane receiver FIFO per slice, credits
LSN_CP_NUM             6      copies of seq's three pulses, one per host-side
                              load group (LSN_CP_RDMA .. LSN_CP_SLC)
LSN_MG_BLKS            2      MAC blocks (with kernel banks) per MAC group
LSN_MG_NUM             8      MAC groups per slice (LSN_MPS / LSN_MG_BLKS)
LSN_MG_W               3      MAC-group index width
=====================  =====  ===============================================

Input side (lsn_bnd_defs.vh):

=====================  =====  ===============================================
name                   value  meaning
=====================  =====  ===============================================
LSN_BND_FSM_LAT        1      IDP control <-> row FSM partitions, each way
LSN_BND_PX_DEPTH       5      pixel FIFO per row FSM in lsn_part_pmem
                              (credits in the row FSM)
LSN_BND_WQ_DEPTH       6      unpacker write queue in lsn_part_pmem (credits
                              in lsn_part_unpack)
=====================  =====  ===============================================

Boundary cell ports
-------------------

The boundary cells are in ``rtl/top`` (file list ``rtl/top/bnd.f``). Every
cell has ``clk`` and ``rst_n``; ``clr`` is the flush pulse as the cell's own
partition sees it, and the cell opens its clear window itself. All link
outputs come from flops. ``GW`` is ``$clog2(NGRP)`` (3). Points the sections
above leave open, as the cells do them:

* ``lsn_bnd_grp_rx`` holds the input side's output flops of the group link:
  ``gx_done`` is ``in_grp_done`` registered and ``gx_rsv_grp`` is ``in_sel``
  registered. ``lsn_bnd_grp_tx`` passes them on to rdma unregistered.
* ``in_sel``, ``in_ready``, ``sl_pop``, ``req_unit``, ``tx_idle`` and
  ``rx_idle`` are combinational and stay inside their partition; a wrapper
  registers an idle level before it leaves the partition.
* ``lsn_bnd_grp_rx`` shows the FIFO head on ``in_valid`` also in the first
  cycle of a window (``in_grp_done`` may depend on ``in_valid``); the FIFO is
  empty from the next cycle. A beat taken in that first cycle is delivered
  but returns no credit (the sender's counter is set full instead).
* With the cells connected directly, a credit used in cycle n is usable
  again in n+3 (link flop, FIFO head, credit flop); ``LSN_BND_GRP_DEPTH`` and
  ``LSN_BND_LANE_DEPTH`` = 4 leave one cycle of margin.
* ``lsn_bnd_lane_tx`` takes CLUSTER_LOG2 as the plain port ``cluster_log2``.
* ``lsn_bnd_inj``: a done wins over an all-zero request in the same cycle;
  the mask clears on an all-zero ``req_in`` in a later cycle, and only masks
  while ``once`` is high. With ``ONCE_TAKE`` = 0, ``req_unit`` is zero in
  every cycle with ``once`` high and ``req_in`` otherwise.

lsn_bnd_clr (used inside the other cells)::

  parameter W = 1, LEN = 3         // LEN: LSN_BND_CLR_LEN
  input  [W-1:0] clr_pulse         // one-cycle clear request per bit
  output [W-1:0] clr_win           // clr_pulse or one of its last LEN-1 values

lsn_bnd_grp_tx (host side)::

  parameter DW = LSN_AXI_DW, NGRP = 8, DEPTH = 4   // DEPTH: LSN_BND_GRP_DEPTH
  input            clr              // host-side flush
  // rdma group ports
  output [GW-1:0]   in_sel          // to rdma in_sel
  input  [NGRP-1:0] in_avail        // from rdma in_avail
  input             in_valid
  output            in_ready
  input  [DW-1:0]   in_data
  input             in_end
  output [NGRP-1:0] in_grp_done     // to rdma in_grp_done (= gx_done)
  output [GW-1:0]   rsv_grp         // to rdma rsv_grp (= gx_rsv_grp)
  // group link
  output            gx_valid        // flops
  output [GW-1:0]   gx_grp
  output [DW-1:0]   gx_data
  output            gx_end
  input  [NGRP-1:0] gx_credit
  input  [NGRP-1:0] gx_done
  input  [GW-1:0]   gx_rsv_grp
  output            tx_idle

lsn_bnd_grp_rx (input side)::

  parameter DW = LSN_AXI_DW, NGRP = 8, DEPTH = 4   // DEPTH: LSN_BND_GRP_DEPTH
  input            clr              // input-side flush
  // group link
  input             gx_valid
  input  [GW-1:0]   gx_grp
  input  [DW-1:0]   gx_data
  input             gx_end
  output [NGRP-1:0] gx_credit       // flops
  output [NGRP-1:0] gx_done         // flops: in_grp_done registered
  output [GW-1:0]   gx_rsv_grp      // flops: in_sel registered
  // unpacker group port (same as rdma's)
  input  [GW-1:0]   in_sel
  output            in_valid
  input             in_ready
  output [DW-1:0]   in_data
  output            in_end
  input  [NGRP-1:0] in_grp_done
  output            rx_idle         // every FIFO empty

lsn_bnd_lane_tx (input side, one for all slices)::

  parameter C = LSN_C, EW = 42, DEPTH = 4          // EW: PXE_W; DEPTH: LSN_BND_LANE_DEPTH
  input             clr             // input-side flush
  input  [1:0]      cluster_log2    // layer_cfg[LC_CLOG2 +: LC_CLOG2_W]
  // alloc lane heads
  input  [C-1:0]    sl_valid
  input  [C*EW-1:0] sl_entry
  output [C-1:0]    sl_pop          // zero for s >= K
  // lane links
  output [C-1:0]    lx_valid        // flops, one per slice
  output [C*EW-1:0] lx_entry        // flops, one copy per slice
  input  [C-1:0]    lx_credit
  output            tx_idle

lsn_bnd_lane_rx (slice partition)::

  parameter EW = 42, DEPTH = 4                     // EW: PXE_W; DEPTH: LSN_BND_LANE_DEPTH
  input             clr             // slice-partition flush
  input             lx_valid
  input  [EW-1:0]   lx_entry
  output            lx_credit       // flop
  // the controller's lane port
  output            sl_valid
  output [EW-1:0]   sl_entry
  input             sl_pop
  output            rx_idle         // FIFO empty

lsn_bnd_inj (in the partition of the unit)::

  parameter W = 1                  // 1: parity request, 2: inj_ecc pair
  parameter ONCE_TAKE = 1          // 0: the unit never takes a ONCE request
                                   //    (slices 1..C-1); 1: every other unit
  input  [W-1:0]    req_in          // from safety, through the boundary
  input             once            // safety's inj_once level
  output            done_out        // flop: done_unit registered
  output [W-1:0]    req_unit        // to the unit
  input             done_unit       // the unit's inj_done / inj_par_done
