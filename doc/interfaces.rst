Unit interfaces
===============

This page fixes the module name and the ports of every unit of Lesath-NPU,
and the handshake and latency rules on each connection. A unit's own
microarchitecture page describes its internals; where the two disagree, this
page is changed first. Widths name the localparams of ``lsn_defs.vh``.

Conventions
-----------

* All units run on ``clk`` (the core clock, 500 MHz) with ``rst_n`` (active
  low, asynchronous assert, released synchronously by the reset synchronizer
  in the top level). Only the bus halves of the crossings run on ``clk_bus``.
* Port names are ``<interface>_<signal>``; the interface prefix is the same on
  both ends of a connection. Inside a module, a register of pipeline stage N
  ends in ``_sN``; the next-state value of a register ``x_q`` is ``x_d``.
* ``valid``/``ready``: a transfer happens in a cycle with both high. Once
  ``valid`` is high, it and its payload stay stable until the transfer
  (asserted in the bound checkers). ``ready`` may depend on ``valid``;
  ``valid`` never depends on ``ready``.
* ``req``/``gnt`` (pixel memory): ``gnt`` is combinational from ``req`` in
  the same cycle; the requester holds ``req`` and its address until granted.
* Pulses (``_ev``, ``_start``, ``flush``) are one cycle wide.
* Every unit takes ``flush``: a one-cycle broadcast from seq on abort or an
  uncorrectable fault. On ``flush`` a unit drops its work, keeps or completes
  only what the AXI protocol requires (DMAs), and returns to idle. It reports
  ``<unit>_idle`` high when nothing is left.
* ``layer_cfg[LC_W-1:0]`` and ``pass_cfg[PC_W-1:0]`` (fields in
  ``lsn_defs.vh``) are stable from ``layer_start`` / ``pass_start`` until the
  layer / pass ends. ``pass_start`` follows ``layer_start`` by at least one
  cycle. Units extract the fields they use, for example
  ``layer_cfg[LC_KW_M1 +: LC_KW_M1_W]``.
* Error events: ``<name>_ev`` (pulse) with ``<name>_addr[39:0]`` valid in the
  same cycle. The address is a bus byte address for AXI and stream errors and
  a RAM word address (zero-extended) for ECC and parity errors.
* ECC injection: ``inj_ecc[1:0]`` per RAM kind (bit 0 flips one bit of the
  next codeword written, bit 1 flips two), level from safety; the unit
  answers ``inj_done`` (pulse) on the write that consumed it. Parity
  injection ``inj_par`` works the same way with ``inj_par_done``.
* MBIST bus (to every RAM wrapper, daisy-free: broadcast in, OR-combined out):
  ``mbist_en``, ``mbist_id[LSN_MB_ID_W-1:0]``, ``mbist_addr[LSN_MB_AW-1:0]``,
  ``mbist_we``, ``mbist_wdata[LSN_MB_DW-1:0]`` in and
  ``mbist_rdata[LSN_MB_DW-1:0]`` out (zero unless this RAM is selected;
  registered, one cycle after the read). A selected RAM is accessed raw: data
  and check bits, no ECC. ``scan_en`` goes to every RAM wrapper.

Common cells (rtl/common)
-------------------------

=====================  ======================================================
module                 function
=====================  ======================================================
lsn_sync_2ff           two-flop level synchronizer, parameter WIDTH
lsn_sync_pulse         toggle pulse synchronizer (src clk, dst clk)
lsn_rst_sync           reset synchronizer: async assert, sync release, scan bypass
lsn_async_fifo         Gray-pointer asynchronous FIFO, WIDTH, DEPTH (power of 2)
lsn_sync_fifo          synchronous FIFO, WIDTH, DEPTH, flop storage, fall-through off
lsn_skid_buf           two-entry skid buffer breaking valid and ready paths
lsn_rr_arb             round-robin arbiter, N requesters, one-hot grant, hold input
lsn_clk_gate           latch-based clock gate with enable and test enable
lsn_ram_1p             one-port synchronous RAM wrapper, scan_en, MBIST port
lsn_ram_1r1w           one-read one-write synchronous RAM wrapper, scan_en, MBIST port
lsn_secded_enc         SEC-DED encoder, parameter DATA_W
lsn_secded_dec         SEC-DED decoder: corrected data, ce, ue, syndrome
lsn_ram_1p_ecc         lsn_ram_1p + encoder + registered decoder + injection
lsn_ram_1r1w_ecc       lsn_ram_1r1w + encoder + registered decoder + injection
lsn_crc32              parallel CRC-32 (zlib), DATA_W of 32, 64 or 128, byte enables
lsn_axi_tmo            per-ID AXI response timeout scanner (both DMAs)
=====================  ======================================================

Read latency: ``lsn_ram_1p`` / ``lsn_ram_1r1w`` return data one cycle after
the read request; the ``_ecc`` variants two cycles (RAM, then registered
decode). The common-cell page gives every port.

lsn_seq: descriptor queue and layer sequencer
---------------------------------------------

::

  // register block
  input         job_push           // doorbell: push job_head
  input  [39:0] job_head           // chain-head descriptor address
  output        job_full           // 4 chain heads queued
  output [2:0]  job_count
  input         sw_abort           // pulse
  input         qch_hold           // take no new chain head while high (Q-channel)
  input  [31:0] drain_limit        // cycles allowed for the drain after flush
  output        seq_busy           // a chain is running or a job is queued
  output        seq_chain_active   // a chain taken from the queue has not yet ended and drained;
                                   // seq_busy == seq_chain_active | (job_count != 0)
  output        seq_drain_tmo      // a response never came: only reset leaves
  output        irq_layer_ev       // layer ended with IRQ_ON_DONE
  output        irq_chain_ev       // chain ended (LAST or error)
  output        irq_abort_ev       // abort or fault drain finished
  output        irq_error_ev       // layer ended with a status other than OK
  output        last_ev            // last_* below updated
  output [31:0] last_status        // STATUS word written back: code 7:0, tag 31:16
  output [39:0] last_desc
  output [31:0] last_out_bytes
  output [31:0] last_out_crc
  output [31:0] last_kernel_crc
  // descriptor fetch client of rdma
  output        dsc_req_valid
  input         dsc_req_ready
  output [39:0] dsc_req_addr       // 128-byte aligned, 128 bytes
  input         dsc_valid
  output        dsc_ready
  input  [AXI_DW-1:0] dsc_data
  input         dsc_last
  input         dsc_err            // the fetch got SLVERR/DECERR
  // broadcast to the datapath
  output [LC_W-1:0] layer_cfg
  output [PC_W-1:0] pass_cfg
  output        layer_start        // pulse
  output        pass_start         // pulse
  output        layer_active
  output        flush              // pulse
  output [NCP-1:0] layer_start_cp  // copies of the three pulses, one flop each per
  output [NCP-1:0] pass_start_cp   // load group (LSN_CP_*, partitions page)
  output [NCP-1:0] flush_cp
  // kernel-pass command (sequencer page, Kernel passes): one per kernel pass
  output        kp_start           // pulse (a flop; its copies below)
  output [NCP-1:0] kp_start_cp     // pulse copies, one flop each per load group
  output [31:0] kp_koff, kp_kbytes // region of the kernel pass in the blob (rdma)
  output [7:0]  kp_np_m1           // Np' - 1 of the kernel pass (loader)
  output        kp_half, kp_last   // half and bias bank written; last pass (loader)
  input  [31:0] kl_kend            // loader: blob offset after its last part
  // pass completion (levels, cleared by pass_start; seq counts them from
  // LSN_BND_DONE_LAT cycles after its pass_start)
  input         kl_pass_done       // kernels and biases of the running pass loaded
  input         idp_pass_done      // all stripes decoded
  input         pre_pass_done      // last output word accepted by wdma
  input         wd_pass_done       // all bursts of the pass answered
  input         trk_resident       // valid after pass 0: input stayed resident
  input         units_idle         // every unit idle and nothing outstanding
  // status write-back through wdma
  output        wb_valid
  input         wb_ready
  output [39:0] wb_addr            // descriptor + 0x70
  output [127:0] wb_data           // STATUS, OUT_BYTES, OUT_CRC, KERNEL_CRC
  input         wb_done            // B received for the write-back
  input         wd_idle            // no write outstanding (layer fence)
  input  [31:0] wd_out_bytes       // layer totals from wdma
  input  [31:0] wd_out_crc
  input  [31:0] kl_kernel_crc
  // errors
  input         fault_abort        // uncorrectable fault from safety (pulse)
  input         layer_err_ev       // format, overflow, kernel format or bound error (pulse)
  input  [7:0]  layer_err_code     // LSN_ST_*
  output        desc_err_ev        // validation failed
  output [39:0] desc_err_addr
  output        desc_par_ev        // descriptor-slot parity mismatch
  output [39:0] desc_par_addr      // {slot 6:5, word 4:0} of the first failing word
  input         inj_par
  output        inj_par_done
  // test: the descriptor slot RAM (MB_ID LSN_MB_ID_DESC)
  input         scan_en
  input         mbist_en, mbist_id, mbist_addr, mbist_we, mbist_wdata
  output        mbist_rdata

``layer_start``, ``pass_start``, ``flush``, ``layer_active`` and
``wb_valid`` are flop outputs (each loaded with the decode of seq's next
state), and every bit of ``layer_cfg`` and ``pass_cfg`` is a register
output with no logic after it. The pass-done levels reach seq through the
partition boundaries a few cycles late: with ``pass_start`` in cycle T, seq
ignores them until cycle T + ``LSN_BND_DONE_LAT`` (4) and ends the pass in
the first cycle from then on with all four high (partitions page, Control
from the host side). The level of a pass that has not finished must
therefore have fallen at seq's input by cycle T + ``LSN_BND_DONE_LAT``,
boundary flops included (the partitions page counts T+3, one cycle of
margin).

lsn_rdma: read DMA
------------------

::

  input         flush
  input  [LC_W-1:0] layer_cfg
  input  [PC_W-1:0] pass_cfg
  input         pass_start         // starts the input streams unless PC_RESID
  input         kp_start           // starts the kernel stream of one kernel pass
  input  [31:0] kp_koff, kp_kbytes // its region: KBASE + kp_koff, kp_kbytes bytes
  input  [31:0] axi_timeout        // cycles; 0 disables
  // AXI read channels (core side of the crossing)
  output        ar_valid
  input         ar_ready
  output [AXI_IDW-1:0] ar_id
  output [39:0] ar_addr
  output [7:0]  ar_len
  input         r_valid
  output        r_ready
  input  [AXI_IDW-1:0] r_id
  input  [AXI_DW-1:0] r_data
  input  [1:0]  r_resp
  input         r_last
  // descriptor client (see lsn_seq)
  input dsc_req_valid / output dsc_req_ready / input [39:0] dsc_req_addr
  output dsc_valid / input dsc_ready / output dsc_data, dsc_last, dsc_err
  // kernel stream: KBASE + kp_koff, kp_kbytes bytes, in order
  output        kd_valid
  input         kd_ready
  output [AXI_DW-1:0] kd_data
  output        kd_last
  output        kd_gen             // region generation (flips with each kp_start)
  input         kd_stop            // pulse: drop the rest of the kernel region
  // input group streams: group g from IN_BASE + g*IN_STRIDE, up to IN_STRIDE bytes
  input  [2:0]  in_sel             // group delivered on in_valid/in_data
  output [7:0]  in_avail           // group g has a head beat (in_valid with in_sel = g)
  input  [2:0]  rsv_grp            // slot policy: the group kept a slot (parsed group)
  output        in_valid           // head beat of group in_sel present
  input         in_ready
  output [AXI_DW-1:0] in_data
  output        in_end             // this beat is the last of the group's stride
  input  [7:0]  in_grp_done        // pulse: group parsed, drop the rest
  // status and errors
  output        rd_idle            // nothing outstanding, nothing buffered
  output        rd_beat            // R handshake (performance counter)
  output rerr_ev / [39:0] rerr_addr      // SLVERR or DECERR
  output tmo_ev / [39:0] tmo_addr        // response timeout
  output rob_ce_ev, rob_ue_ev / [39:0] rob_err_addr
  input  [1:0]  inj_ecc / output inj_done
  MBIST bus, scan_en

AxSIZE is the full beat, AxBURST INCR, LOCK 0, CACHE 4'b0010, PROT 3'b000, QOS
0, driven by lsn_axi_cdc. ``kp_start`` and ``pass_start`` drop any leftover
data of the kernel and group clients they restart; from the cycle after ``in_grp_done[g]``,
``in_valid`` is low while ``in_sel == g``; ``dsc_err`` is complete on the
``dsc_last`` beat. ``in_valid`` may fall without a transfer in the cycle
``in_sel`` changes (the head of the newly selected group is presented).
``in_avail[g]`` is one AND of two flops (head buffer not empty, client not
being cleared) and ``in_valid`` equals ``in_avail[in_sel]``; ``in_sel`` may
change every cycle.
In the block, ``in_sel``, ``in_ready`` and ``in_grp_done`` come from the
group-stream sender and ``rsv_grp`` is the unpacker's ``in_sel`` through the
boundary (partitions page, group stream). Bursts never cross 4 KB; up to 16
in flight, each with its own ID.

lsn_unpack: stream unpacker
---------------------------

::

  input         flush
  input  [LC_W-1:0] layer_cfg
  input  [PC_W-1:0] pass_cfg
  input         pass_start         // ignored when PC_RESID
  // from rdma
  output [2:0]  in_sel
  input         in_valid
  output        in_ready
  input  [AXI_DW-1:0] in_data
  input         in_end
  output [7:0]  in_grp_done
  // pixel-memory write port
  output        pm_wr_req
  input         pm_wr_gnt
  output [PM_LA_W-1:0] pm_wr_addr
  output [127:0] pm_wr_data        // a whole line: no write mask
  // writer position (to idp; lines before wr_line of row (wr_row, wr_grp) are written)
  output [9:0]  wr_row             // row being written; H when the map is complete
  output [2:0]  wr_grp
  output [PM_LA_W-1:0] wr_line     // next line to write
  output        wr_wrap_ev         // write pointer wrapped the ring (to trk)
  // row starts (to trk)
  output        trk_wr_valid
  output [8:0]  trk_wr_row
  output [2:0]  trk_wr_grp
  output [PM_LA_W-1:0] trk_wr_line
  // free space
  input  [PM_LA_W-1:0] tail_line   // first line still needed (from trk)
  input  [9:0]  stripe_bot_row     // last input row of the current stripe (from idp)
  output        unp_pass_done
  output        unp_idle
  output fmt_ev / [39:0] fmt_addr   // set padding bit, read past stride, early end
  output ovf_ev / [39:0] ovf_addr   // one stripe cannot fit
  output        stall_space        // performance: waiting on free space

``tail_stable`` (from trk) is low from the cycle after a ``keep_row`` change
until the new ``tail_line`` is loaded; the overflow error needs the blocked
condition with ``tail_stable`` high for several consecutive cycles.
``unp_pass_done`` is set when the last line of the map is written; the top
level ANDs it into the pass-done level that seq sees, so that no pass ends
(and ``trk_resident`` is not read) while the map is still being written.

Rows are written line-aligned: each (row, group) begins on a new line and
its last line is completed with zero words. The ring holds PM_LINES lines; the
writer never writes line ``tail_line - 1`` (one line stays free so that full
and empty differ).

lsn_pixmem: pixel memory
------------------------

::

  input         pm_wr_req / output pm_wr_gnt
  input  [PM_LA_W-1:0] pm_wr_addr
  input  [127:0] pm_wr_data
  input  [NFSM-1:0] rd_req
  output [NFSM-1:0] rd_gnt
  input  [NFSM*PM_LA_W-1:0] rd_addr
  output [NFSM-1:0] rd_valid       // LSN_PM_RD_LAT = 3 cycles after the grant
  output [NFSM*128-1:0] rd_data    // corrected
  output [NFSM-1:0] rd_ue          // uncorrectable: rd_data is not to be used
  output ce_ev, ue_ev / [39:0] err_addr   // line address
  input  [1:0]  inj_ecc / output inj_done
  MBIST bus, scan_en

Bank = line address modulo PM_BANKS (low bits). Each bank has a round-robin
arbiter over the writer and the NFSM readers; one access per bank per cycle.

lsn_trk: input tracker
----------------------

::

  input         flush
  input  [LC_W-1:0] layer_cfg
  input  [PC_W-1:0] pass_cfg
  input         pass_start
  input         trk_wr_valid / [8:0] trk_wr_row / [2:0] trk_wr_grp / [PM_LA_W-1:0] trk_wr_line
  input         wr_wrap_ev
  input  [9:0]  keep_row           // first row still needed (from idp)
  output [PM_LA_W-1:0] tail_line   // start line of (keep_row, group 0)
  input         rd_valid / output rd_ready
  input  [8:0]  rd_row / [2:0] rd_grp
  output        rd_resp_valid      // in request order, exactly 3 cycles after the
                                   // accepted read (a requester allows 2 or more)
  output [PM_LA_W-1:0] rd_resp_line
  output        trk_resident       // pass 0 ended without a wrap
  output ce_ev, ue_ev / [39:0] err_addr
  input  [1:0]  inj_ecc / output inj_done
  MBIST bus, scan_en

trk drives its RAM from a read register and a write register: a row start
written in cycle n is in the RAM from cycle n+2 (readable by a read accepted
in n+1 or later), and ``inj_done`` pulses in the cycle after the
``trk_wr_valid`` of the write it corrupted.

lsn_idp: IDP manager
--------------------

::

  input         flush
  input  [LC_W-1:0] layer_cfg
  input  [PC_W-1:0] pass_cfg
  input         pass_start
  input  [9:0]  wr_row / [2:0] wr_grp / [PM_LA_W-1:0] wr_line   // writer position
  input         resident           // PC_RESID: every row is already written
  output [9:0]  keep_row
  output [9:0]  stripe_bot_row
  // trk read port (trk_rd_valid, trk_rd_ready, trk_rd_row, trk_rd_grp,
  // trk_rd_resp_valid, trk_rd_resp_line) and pixmem read ports (pm_rd_req,
  // pm_rd_gnt, pm_rd_addr, pm_rd_valid, pm_rd_data, pm_rd_ue): the idp names
  // them with these prefixes; the top level connects them to trk's rd_* and
  // pixmem's rd_* ports
  // pixel bus: one bundle per cycle, all of one column
  output        px_valid
  input         px_ready
  output [3:0]  px_pix             // slot k holds a pixel
  output [4*16-1:0] px_value
  output [4*10-1:0] px_chan        // channel c of the layer (group*CPG + local)
  output [4*3-1:0]  px_row         // stripe row r: 0..kh-1, or 0..kh in pair mode
  output [9:0]  px_col             // input column x: 0..W-1+PAD_RIGHT
  output        px_eoc             // column x ends with this bundle
  output        px_eos             // the stripe ends with this bundle (implies eoc)
  output        idp_pass_done
  output        idp_idle
  output        zero_skip          // performance: a cycle that skipped zero segments
  output        stall_input        // performance: a row FSM waits on the writer

Ordering assumed between the input-side units: the unpacker shows the new
pass's writer position within 14 cycles of ``pass_start``; it moves
(wr_row, wr_grp) to (y, g) no earlier than its trk write of (y, g); trk answers
a lookup accepted before ``flush`` within 16 cycles or not at all; the idp
holds a pending trk lookup or pixmem request across ``flush`` until it is
accepted or granted and drops the answer. ``idp_pass_done`` clears on
``pass_start`` and on ``flush``.

Every column x from 0 to W-1+PAD_RIGHT of every stripe gets exactly one
bundle with ``px_eoc``; columns W..W-1+PAD_RIGHT carry no pixel and exist to
finish the right-border outputs. A bundle may carry zero pixels (an empty
column). Stripes: in single-row mode (POOL clear) stripe s covers input rows
s-PAD_TOP .. s-PAD_TOP+kh-1; in row-pair mode (POOL set) it covers
2s-PAD_TOP .. 2s-PAD_TOP+kh. There are NSTR (layer field) stripes per pass.

lsn_alloc and lsn_ctrl: pixel allocator and controllers
-------------------------------------------------------

lsn_alloc takes the pixel bus, writes each pixel into the FIFO of lane
``c mod K`` (K = 2^CLUSTER_LOG2) and every column marker into every lane FIFO.
Slice s belongs to lane ``s mod K``. For each slice it presents the head of
its lane's FIFO::

  output [C-1:0] sl_valid
  input  [C-1:0] sl_pop             // the assigned slices of a lane pop in the same cycle;
                                    // an unassigned slice pops (discards) every valid head
  output [C*PXE_W-1:0] sl_entry     // {is_pix, eoc, eos, col[9:0], row[2:0], chan[9:0], value[15:0]}

lsn_ctrl (one per slice) iterates the valid taps of the head pixel, one per
cycle, and drives the broadcast of its slice (registered, no backpressure)::

  output        bc_mac             // a product this cycle
  output [KB_AW-1:0] bc_kaddr      // (c >> CLUSTER_LOG2)*kh*kw + ky*kw + kx
  output [15:0] bc_value
  output        bc_orow            // output row 0 or 1 of the pair
  output [2:0]  bc_slot            // accumulator ring index 0..kw-1
  output        bc_hand            // hand off and clear slots (0,bc_hand_slot), (1,bc_hand_slot)
  output [2:0]  bc_hand_slot
  input         credit_ret         // PRE freed one column buffer of this slice
  input         kl_pass_done       // kernels loaded: taps may start
  output        ctrl_idle, slice_active
  output par_ev / [39:0] par_addr
  input  inj_par / output inj_par_done

Output column ``x + PAD_LEFT - (kw-1)`` is complete when input column x ends;
it is handed off when it lies in 0..WCV-1. Each slice holds four credits
(PRE's column buffers for the slice); a hand-off takes one. Slot of output column xo: ``xo mod kw``, kept as a ring
pointer, never computed with a modulo operator.

lsn_kbank (kmem) and lsn_mac (mac)
----------------------------------

lsn_kbank: one bank per MAC block, two halves of KB_WORDS/2 x 16, each an
lsn_ram_1p_ecc (kmem page)::

  input  rd_en / rd_half / [KB_AW-1:0] rd_addr     // data 2 cycles later
  output [15:0] rd_data
  input  wr_en / wr_half / [KB_AW-1:0] wr_addr / [15:0] wr_data
  output ce_ev, ue_ev

lsn_mac: one 16x16 multiplier (two stages), two sets of 2*kw 32-bit
accumulators (set 1 in INT8 mode)::

  input          in_int8
  input          in_mac / [15:0] in_value / [15:0] in_weight
  input          in_orow / [2:0] in_slot / in_hand / [2:0] in_hand_slot
  output         hand_valid
  output [127:0] hand_data         // LSN_HAND_W: {set 1 row 1, set 1 row 0, set 0 row 1,
                                   //  set 0 row 0} of the handed-off column, int32 each

The slice delays the broadcast so that weight and value meet at the
multiplier; a hand-off travels with the product stream, so it clears a slot
in the same cycle as the next product is accumulated.

lsn_kmem_loader
---------------

::

  input  kp_start / [7:0] kp_np_m1 / kp_half / kp_last   // kernel-pass command
  input  kd_valid / output kd_ready / [AXI_DW-1:0] kd_data / kd_last / kd_gen
  output        kd_stop            // pulse: drop the rest of the kernel region
  output        kw_valid           // write beat to one slice's banks
  output [C_W-1:0] kw_slice
  output [15:0] kw_be              // MAC block enables within the slice
  output [KB_AW-1:0] kw_addr
  output        kw_half            // bank half written (kwr_half at the slices)
  output [16*16-1:0] kw_data       // bank word for block i in bits 16i+15:16i
  output        bias_valid
  output [7:0]  bias_base          // map index of the first bias
  output [3:0]  bias_be
  output        bias_bank          // bias bank written
  output [127:0] bias_data         // four int32
  output        kl_pass_done       // kernel of the running pass loaded
  output [31:0] kl_kend            // blob offset after the bytes taken
  output [31:0] kl_kernel_crc      // running over the layer's blob, all passes
  output        kl_idle
  output        stall_kernel       // performance
  output kf_ev / [39:0] kf_addr    // kernel blob format error (layer error)

lsn_pre
-------

::

  input  [C-1:0] hand_valid
  input  [C*16*128-1:0] hand_data  // LSN_HAND_W per MAC block: {set 1 row 1, set 1 row 0,
                                   //  set 0 row 1, set 0 row 0}; set 1 used in INT8 mode
  output [C-1:0] credit_ret
  input  bias_valid / bias_base / bias_bank / bias_be / bias_data (from the loader)
  output        wd_valid
  input         wd_ready
  output [127:0] wd_words          // up to 8 words, word 0 first
  output [3:0]  wd_count           // 1..8
  output        wd_last            // last words of the pass stream
  output        pre_pass_done
  output        pre_idle
  output par_ev / [39:0] par_addr  // bias file parity
  input  inj_par / output inj_par_done
  output ecc_ce_ev / ecc_ue_ev / [39:0] ecc_ce_addr / ecc_ue_addr  // column buffers, chunk FIFO
  input  [1:0] inj_ecc / output inj_ecc_done
  output        stall_output       // performance: a column waits for its partner lanes,
                                   // or the output for the write DMA
  input  scan_en, MBIST bus (LSN_MB_ID_PRE + index, PRE page, Storage)

``bias_data`` word j goes to entry ``bias_base + j`` of bank ``bias_bank``;
``par_addr`` is the entry index; words of ``wd_words`` beyond ``wd_count``
are undefined. In INT8 mode (``LC_INT8``) the words are INT8 segments (PRE
page, INT8 mode).
``pre_pass_done`` rises the cycle after the ``wd_last`` bundle is accepted and
every column of the pass has been consumed; ``pass_start`` and ``flush``
clear it. ``credit_ret`` pulses for every active slice of a column in the
same cycle (the lanes' lockstep relies on it); the controllers return to four
credits on ``flush`` and ``pass_start``.

lsn_wdma: write DMA
-------------------

::

  input         flush
  input  [LC_W-1:0] layer_cfg / [PC_W-1:0] pass_cfg
  input         layer_start, pass_start
  input  [31:0] axi_timeout
  input  wd_valid / output wd_ready / wd_words / wd_count / wd_last (from PRE)
  input  wb_valid / output wb_ready / wb_addr / wb_data / output wb_done (from seq)
  output        aw_valid / input aw_ready / aw_id / aw_addr / aw_len
  output        w_valid / input w_ready / w_data / w_strb / w_last
  input         b_valid / output b_ready / b_id / b_resp
  output        wd_pass_done, wd_idle, wr_beat
  // wd_ready stays low from wd_last until the next pass_start; wb_done and
  // berr_ev come two cycles after the B handshake
  output [31:0] wd_out_bytes, wd_out_crc
  output berr_ev / [39:0] berr_addr
  output tmo_ev / [39:0] tmo_addr
  output bound_ev / [39:0] bound_addr
  output wbuf_ce_ev, wbuf_ue_ev / [39:0] wbuf_err_addr
  input  [1:0] inj_ecc / output inj_done
  MBIST bus, scan_en

lsn_safety: safety and diagnostics
----------------------------------

::

  input  [ES_NUM-1:0] err_ev
  input  [ES_NUM*40-1:0] err_addr
  input  [15:0] layer_tag
  input         progress           // any unit moved data this cycle
  input         layer_active
  input  [31:0] watchdog_limit     // from lsn_regs; 0 disables
  input  [31:0] perf inputs: busy, mac_slices (count of slices with bc_mac),
                stall_input, stall_output, stall_kernel, stall_barrier, zero_skip,
                rd_beat, wr_beat
  output        fault_ce, fault_ue // from flops, within 16 cycles of the event
  output        fault_abort        // pulse to seq on a new enabled uncorrectable error
  output        irq_fault_ev       // to lsn_regs: IRQ_STATUS.FAULT
  output        fault_pend         // to lsn_qch: an enabled CE/UE event or fault level change
                                   // in flight
  output [ES_NUM-1:0] pend_en      // to lsn_host_collect: ERR_ENABLE's CE and UE bits (flop)
  output [INJ_NUM*2-1:0] inj_ecc / input [INJ_NUM-1:0] inj_done
  output [PINJ_NUM-1:0] inj_par / input [PINJ_NUM-1:0] inj_par_done
  register port: sreg_wr, sreg_rd, sreg_addr[11:0], sreg_wdata, sreg_strb -> sreg_rdata,
                 sreg_slverr (one cycle later)

The safety page gives the final port list, including the parameters ES_NUM,
INJ_NUM, PINJ_NUM and C checked against lsn_defs.vh at elaboration.

lsn_regs, lsn_apb_cdc, lsn_axi_cdc, lsn_qch
-------------------------------------------

lsn_apb_cdc carries one APB transfer at a time to the core domain as a
toggle request and back as a toggle acknowledge; the core side is::

  output req_ev / req_write / [11:0] req_addr / [31:0] req_wdata / [3:0] req_strb
  input  rsp_ev / [31:0] rsp_rdata / rsp_slverr

lsn_regs decodes the register map (registers page) and forwards
0x080..0x1FF to lsn_safety. Beyond the core side of the APB crossing and the
seq and safety groups above it has ``apb_busy`` (to the Q-channel's APB
activity), ``units_idle``, ``qch_state``, ``mbist_en`` and ``irq_fault_ev``
inputs, and drives ``cg_disable``, ``qch_accept_after_chain``,
``watchdog_limit``, ``axi_timeout``, ``drain_limit``, ``mbist_port_enable``,
``irq`` and ``irq_pend`` (an interrupt event or an ``irq`` change in flight;
the regs page gives the list). lsn_axi_cdc holds the five asynchronous FIFOs;
lsn_qch the Q-channel device state machine. Its ``pin_pend`` input holds back
every accept while an event or a level change is on its way to ``irq``,
``fault_ce`` or ``fault_ue``: lsn_host_bus drives it with ``irq_pend`` OR its
``ev_pend`` input, which lsn_part_bus drives with lsn_safety's ``fault_pend``
OR the event collection's ``ev_pend`` (lsn_host_collect: an enabled CE or
UE datapath event at the bus partition's ports, before the collection's
register; Q-channel page, Pin levels at the accept). lsn_host_collect takes
the enables as its input ``pend_en`` (``[ES_NUM-1:0]``, indexed by LSN_ES_*
source) from lsn_safety's output of that name, a flop copy of ERR_ENABLE's
CE and UE bits, so that a disabled source holds back no accept.

Common-cell ports
-----------------

Every unit uses these names and ports exactly; the common-cell page gives
their timing.

::

  lsn_sync_2ff   #(WIDTH=1, RESET_VAL=0) (clk, rst_n, d[WIDTH], q[WIDTH])
  lsn_sync_pulse (src_clk, src_rst_n, src_pulse, dst_clk, dst_rst_n, dst_pulse)
  lsn_rst_sync   (clk, rst_in_n, scan_mode, rst_out_n)
  lsn_async_fifo #(WIDTH, DEPTH) (wr_clk, wr_rst_n, wr_valid, wr_ready, wr_data[WIDTH],
                                  rd_clk, rd_rst_n, rd_valid, rd_ready, rd_data[WIDTH])
                 // first word falls through: rd_data is valid while rd_valid
  lsn_sync_fifo  #(WIDTH, DEPTH) (clk, rst_n, clr, wr_valid, wr_ready, wr_data,
                                  rd_valid, rd_ready, rd_data, count[$clog2(DEPTH):0])
  lsn_skid_buf   #(WIDTH) (clk, rst_n, clr, in_valid, in_ready, in_data,
                           out_valid, out_ready, out_data)   // all outputs from flops
  lsn_rr_arb     #(N) (clk, rst_n, req[N], take, gnt[N], gnt_idx[$clog2(N)-1:0])
                 // gnt one-hot, combinational; priority moves past the granted
                 // requester in a cycle with take high
  lsn_clk_gate   (clk, en, test_en, gclk)
  lsn_ram_1p     #(DEPTH, WIDTH, MB_ID) (clk, en, we, addr, wdata, rdata, scan_en,
                                         mbist_en, mbist_id, mbist_addr, mbist_we,
                                         mbist_wdata, mbist_rdata)
  lsn_ram_1r1w   #(DEPTH, WIDTH, MB_ID, NCP) (clk, rd_en, rd_addr, rd_data, wr_en,
                                              wr_addr, wr_data, scan_en, mbist_*)
                 // NCP (default 1) equal copies of every port input (common
                 // cells page, lsn_ram_1r1w)
  lsn_secded_enc #(DATA_W) (data[DATA_W], code[DATA_W+CHK_W])   // code = {check, data}
  lsn_secded_dec #(DATA_W) (code, data, syndrome, ce, ue)       // combinational
  lsn_ram_1p_ecc #(DEPTH, DATA_W, MB_ID) (clk, rst_n, en, we, addr, wdata,
                                          rvalid, rdata, ce, ue, raddr,
                                          inj_ecc[1:0], inj_done, scan_en, mbist_*)
                 // rvalid, rdata (corrected), ce, ue and raddr two cycles after a read
  lsn_ram_1r1w_ecc #(DEPTH, DATA_W, MB_ID, NCP) (clk, rst_n, rd_en, rd_addr, rvalid,
                                                 rdata, ce, ue, raddr, wr_en, wr_addr,
                                                 wdata, inj_ecc[1:0], inj_done,
                                                 scan_en, mbist_*)
  lsn_crc32      #(DATA_W) (clk, rst_n, init, en, data[DATA_W], be[DATA_W/8], crc[32])
                 // bytes in ascending order, byte k = data[8k+7:8k]; be holds
                 // contiguous ones from bit 0; crc equals zlib.crc32 of every byte
                 // taken since init, one cycle after the last en

CHK_W is the SEC-DED check width of DATA_W (lsn_defs.vh: LSN_ECC_W*). RAM
read data are not defined for a read of the address written in the same cycle
(lsn_ram_1r1w); no unit relies on it, and the checker flags it.
