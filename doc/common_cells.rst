Common cells and clock-domain crossings
=======================================

This page specifies the cells of ``rtl/common`` and the two crossings of
``rtl/host`` (``lsn_apb_cdc``, ``lsn_axi_cdc``). The port lists are those of
the interfaces page, section "Common-cell ports"; this page adds widths,
parameter ranges, cycle timing, reset and test behaviour. Every unit composes
these cells and none re-implements one.

Conventions used below:

* "Cycle n" is the clock period that ends with rising edge n. An input that
  is high in cycle n is sampled at edge n; a registered output that changes
  at edge n is visible in cycle n+1.
* "Combinational" means the output depends on inputs of the same cycle;
  "from flops" means the output is a register or a mux addressed by
  registers.
* Parameter checks run at elaboration: an illegal value raises ``$error``
  (slang and Yosys stop; Verilator reports USERERROR, which stops the build
  unless ``-Wno-fatal`` is given).
* File lists: ``rtl/common/common.f`` holds every cell (and the ASAP7 tiling
  modules, used only under ``LSN_ASAP7``); ``rtl/common/asap7/asap7_models.f``
  holds the simulation models of the platform macros and clock gate, for
  simulations with ``LSN_ASAP7`` only (synthesis reads the platform .lib).
* ``AW`` of a RAM is ``$clog2(DEPTH)``; ``CHK_W(k)`` is the SEC-DED check width
  of ``k`` data bits (section SEC-DED code); ``NB`` is ``DATA_W/8``.

Synchronizers and reset
-----------------------

lsn_sync_2ff
~~~~~~~~~~~~

Two-flop level synchronizer. ``#(WIDTH=1, RESET_VAL=0)``.

====================  ===  =========  =======================================
port                  dir  width      meaning
====================  ===  =========  =======================================
clk                   in   1          destination clock
rst_n                 in   1          destination reset, asynchronous, low
d                     in   WIDTH      signal from another clock domain
q                     out  WIDTH      synchronized value (from the 2nd flop)
====================  ===  =========  =======================================

* WIDTH >= 1. RESET_VAL is a WIDTH-bit vector; both flop stages reset to it.
* ``q`` equals ``d`` as sampled by the first flop at edge n, from edge n+1
  on (two flops: a change of ``d`` shows on ``q`` after two or, with a
  setup violation at the first flop, three destination edges).
* A multi-bit ``d`` is legal only when at most one bit changes between
  destination edges (Gray code) or when ``d`` is held stable by a protocol
  while it is sampled. The synchronizer flops carry no logic between them.

lsn_sync_pulse
~~~~~~~~~~~~~~

Toggle pulse synchronizer: ``(src_clk, src_rst_n, src_pulse, dst_clk,
dst_rst_n, dst_pulse)``, all one bit.

* Source: a toggle flop inverts at every src edge that samples
  ``src_pulse`` high; it resets to 0.
* Destination: the toggle goes through ``lsn_sync_2ff`` and one more flop;
  ``dst_pulse`` is the XOR of the synchronized value and that flop, so it is
  high for exactly one dst cycle, starting two to three dst edges after the
  src edge that sampled the pulse.
* Two source pulses must be at least 3 dst periods plus 1 src period apart;
  closer pulses may merge or be lost.
  A ``src_pulse`` held high for k src cycles counts as k pulses.
* Both resets must be asserted together.

lsn_rst_sync
~~~~~~~~~~~~

Reset synchronizer: ``(clk, rst_in_n, scan_mode, rst_out_n)``, all one bit.

* Two flops, both cleared asynchronously by ``rst_in_n`` low; the first
  loads 1, the second loads the first.
* Assertion is asynchronous: ``rst_out_n`` falls with ``rst_in_n`` (no
  clock needed). Release is synchronous: after ``rst_in_n`` rises,
  ``rst_out_n`` rises at the second ``clk`` rising edge (third if the first
  edge falls inside the recovery window).
* ``scan_mode`` high: ``rst_out_n = rst_in_n`` (combinational bypass, so that
  the tester controls reset directly). ``scan_mode`` is static in function.

Clock gate
----------

lsn_clk_gate: ``(clk, en, test_en, gclk)``, all one bit.

* A latch, transparent while ``clk`` is low, holds ``en | test_en``;
  ``gclk = clk & latch``. ``en`` high in cycle n (captured while ``clk`` is
  low, before edge n) lets edge n through: a flop on ``gclk`` behaves as a
  flop on ``clk`` with enable ``en``. ``en`` must come from flops on ``clk``
  (it may change only after a rising edge), so ``gclk`` has no glitch.
* ``test_en`` (scan enable) forces the clock on.
* With ``LSN_ASAP7`` defined the cell is the platform's integrated clock
  gate ``ICGx2_ASAP7_75t_R`` (pins ``CLK``, ``ENA``, ``SE``, ``GCLK``:
  ``ENA = en``, ``SE = test_en``). The platform lists ``ICG*`` as
  do-not-use for mapping only; an instantiated cell is kept.

FIFOs, skid buffer, arbiter
---------------------------

lsn_async_fifo
~~~~~~~~~~~~~~

``#(WIDTH, DEPTH)``: asynchronous FIFO with Gray pointers.

====================  ===  =========  =======================================
port                  dir  width      meaning
====================  ===  =========  =======================================
wr_clk, wr_rst_n      in   1          write clock and its reset
wr_valid              in   1          write request
wr_ready              out  1          not full (from a flop)
wr_data               in   WIDTH      word written when wr_valid & wr_ready
rd_clk, rd_rst_n      in   1          read clock and its reset
rd_valid              out  1          not empty (from a flop)
rd_ready              in   1          pop when rd_valid & rd_ready
rd_data               out  WIDTH      head word, valid while rd_valid
====================  ===  =========  =======================================

* WIDTH >= 1; DEPTH a power of two, 4 <= DEPTH <= 256. All DEPTH words are
  usable (pointers have ``$clog2(DEPTH)+1`` bits).
* Storage is a flop array written on ``wr_clk``; ``rd_data`` is the entry
  addressed by the read pointer (first word falls through, no read latency).
* Each side keeps a binary and a Gray pointer register; the Gray pointer of
  the other side comes through ``lsn_sync_2ff`` (WIDTH = pointer width).
  ``wr_ready`` and ``rd_valid`` are registered flags computed from the next
  local pointer and the synchronized remote pointer, so a transfer can
  happen on every cycle of either side with no bubble while the FIFO is
  neither full nor empty.
* Latency: a word written at wr edge n makes ``rd_valid`` rise at the third
  (or fourth) rd edge after it. A pop frees its entry for the writer three or
  four wr edges later. The checker verifies that each Gray pointer changes
  by at most one bit per edge.
* ``rd_valid`` stays high and ``rd_data`` stable until the pop.
* Reset: both resets must be asserted together (each released through its
  own ``lsn_rst_sync``); the FIFO is empty after reset. Contents are not
  reset.

lsn_sync_fifo
~~~~~~~~~~~~~

``#(WIDTH, DEPTH)``: synchronous FIFO in flops, fall-through off.

Ports ``clk, rst_n, clr`` (in, 1), ``wr_valid`` (in), ``wr_ready`` (out),
``wr_data`` (in, WIDTH), ``rd_valid`` (out), ``rd_ready`` (in),
``rd_data`` (out, WIDTH), ``count`` (out, ``$clog2(DEPTH)+1``).

* WIDTH >= 1, DEPTH >= 2 (not necessarily a power of two).
* ``wr_ready`` = not full, ``rd_valid`` = not empty, both from flops;
  ``count`` is a register holding the number of stored words.
* A word written in cycle n is readable from cycle n+1 (fall-through off:
  no path from ``wr_*`` to ``rd_*``). When full, ``wr_ready`` is low even if
  a pop happens in the same cycle; when not full, a push and a pop in the
  same cycle leave ``count`` unchanged.
* ``clr`` (synchronous, priority over everything): pointers and ``count``
  go to zero at the edge; a push or pop in the ``clr`` cycle is discarded.
* Reset: empty. Contents not reset.

lsn_skid_buf
~~~~~~~~~~~~

``#(WIDTH)``: two-entry skid buffer; ``clk, rst_n, clr, in_valid, in_ready,
in_data[WIDTH], out_valid, out_ready, out_data[WIDTH]``.

* All outputs from flops: ``in_ready`` is "skid entry empty", ``out_valid``
  is "output entry full". No combinational path between the sides.
* Latency one cycle (``in`` accepted in cycle n shows on ``out`` from cycle
  n+1); throughput one word per cycle; a stall of ``out_ready`` reaches
  ``in_ready`` one cycle later, the word in flight goes to the skid entry.
* Order is kept. ``clr`` empties both entries at the edge (synchronous).
* WIDTH >= 1. Reset: empty.

lsn_rr_arb
~~~~~~~~~~

``#(N)``: round-robin arbiter; ``clk, rst_n, req[N], take, gnt[N],
gnt_idx[$clog2(N)-1:0]``.

* 2 <= N <= 64.
* ``gnt`` is combinational: the first requester at or above the priority
  pointer, searching upward and wrapping from N-1 to 0. ``gnt`` is one-hot
  when ``req != 0``, zero otherwise; ``gnt`` is a subset of ``req``;
  ``gnt_idx`` is the index of the granted requester (0 when none).
* The priority is a registered thermometer mask. At an edge where ``take``
  is high and a grant exists, the pointer moves to granted index + 1 (after
  N-1 it wraps to 0). With ``take`` low the priority is held, so a requester
  that keeps ``req`` high keeps its grant (hold behaviour).
* Reset: requester 0 has the highest priority.

RAM wrappers
------------

Common rules for ``lsn_ram_1p``, ``lsn_ram_1r1w`` and their ``_ecc`` forms.

* Parameters: 2 <= DEPTH <= 2^LSN_MB_AW (65,536); raw word width (WIDTH, or
  DATA_W + CHK_W(DATA_W) for the ECC forms) from 1 to LSN_MB_DW (144);
  0 <= MB_ID < 2^LSN_MB_ID_W. Addresses must be below DEPTH (an access
  above DEPTH is undefined).
* Synchronous: an access in cycle n happens at edge n; read data are valid
  in cycle n+1 (raw forms) and held until the next access of that port.
  Read data after a write of the same port, and for a ``lsn_ram_1r1w`` read
  of the address written in the same cycle, are undefined; the bound
  checker of ``lsn_ram_1r1w`` flags the latter.
* No write mask: a write stores the whole word.
* ``scan_en`` high: every access (functional and MBIST) is suppressed, the
  contents are held and ``rdata`` / ``rd_data`` are undefined.
* MBIST: the RAM is selected when ``mbist_en`` is high and
  ``mbist_id == MB_ID``. While selected, the functional ports are ignored
  and each cycle is one raw access at ``mbist_addr[AW-1:0]``: a write of
  ``mbist_wdata[W-1:0]`` (the whole raw word: data and check bits) when
  ``mbist_we`` is high, a read otherwise. ``mbist_rdata`` holds the raw word
  (zero-extended to LSN_MB_DW) in the cycle after a selected read, and is
  zero in every other cycle; it is an AND of the RAM output with a flop,
  defined from the first clock edge on. The MBIST bus is idle during reset.
* MBIST ports: ``mbist_en`` (in, 1), ``mbist_id`` (in, LSN_MB_ID_W = 8),
  ``mbist_addr`` (in, LSN_MB_AW = 16), ``mbist_we`` (in, 1), ``mbist_wdata``
  (in, LSN_MB_DW = 144), ``mbist_rdata`` (out, 144). The port ranges are
  written as numbers (the include is read inside the body) and checked
  against ``lsn_defs.vh`` at elaboration.
* The raw forms have no reset (no control state besides the MBIST read
  flag, which the idle MBIST bus clears at the first edge).

lsn_ram_1p
~~~~~~~~~~

``#(DEPTH, WIDTH, MB_ID)``: ``clk, en, we, addr[AW], wdata[WIDTH],
rdata[WIDTH], scan_en``, MBIST bus. ``en & we`` writes, ``en & ~we`` reads.

lsn_ram_1r1w
~~~~~~~~~~~~

``#(DEPTH, WIDTH, MB_ID, NCP)``: ``clk, rd_en[NCP], rd_addr[NCP*AW],
rd_data[WIDTH], wr_en[NCP], wr_addr[NCP*AW], wr_data[NCP*WIDTH], scan_en``,
MBIST bus. One read and one write per cycle. While selected by MBIST, a raw
write uses the write port and a raw read the read port.

Port copies: ``NCP`` (default 1, a power of two) equal copies of every port
input, for a RAM whose tiles would otherwise all hang on one address or
enable net: the user drives each copy from its own register (kept apart in
synthesis), and copy k serves the addresses ``k*DEPTH/NCP`` to
``(k+1)*DEPTH/NCP - 1``: with ``LSN_ASAP7`` it drives those tile rows only
(the tile rows must be a multiple of ``NCP``), and the behavioural array
takes each access from the copy that the upper address bits of copy 0
select, so a copy that differs shows in simulation too. The MBIST
multiplexer is repeated per copy. The bound checker checks the same-address
rule on every copy and that the copies are equal (enables always, addresses
while enabled). ``lsn_ram_1r1w_ecc`` passes ``NCP`` on, with one encoder
per write copy; its read pipeline and ``inj_done`` follow copy 0.

Technology mapping
~~~~~~~~~~~~~~~~~~

Without ``LSN_ASAP7`` the storage is a behavioural array. With
``LSN_ASAP7``, a logical RAM of more than 4,096 raw bits is tiled from the
platform's macros; smaller ones stay arrays (flops). The macro is chosen at
elaboration as the one with the smallest placed footprint including the
platform's 2 um macro halo, ``ceil(DEPTH/d) * ceil(W/w) * (x+4)(y+4)``
(LEF size x by y). Depth tiles are selected by the upper address bits
(registered for the output mux); width tiles are padded with zeros.

One-port candidates (pins ``clk, ce_in, we_in, addr_in, wd_in, rd_out``):
``fakeram7_2048x39``, ``fakeram7_256x34``, ``fakeram7_256x32``,
``fakeram7_128x64``. 1R1W candidates (pins ``rclk, ren_in, raddr_in,
rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in``; mask tied to all
ones): ``fakeregfile_128x64``, ``fakeregfile_64x64``,
``fakeregfile_32x46``. With the expected shapes the rule picks
``fakeram7_2048x39`` for 4,096 x 137 (8 macros) and 4,096 x 22 (2),
``fakeram7_256x32`` for 1,024 x 137 (20) and 1,024 x 22 (4), and
``fakeregfile_128x64`` for 256 x 137 (6) and 4,096-entry tracker words
(32, driven by 8 port copies of four tiles each). The simulation models of these macros are in ``rtl/common/asap7``
(written for this project; a read returns the stored word one cycle later,
a write stores the whole word, the output holds otherwise).

SEC-DED code
------------

``lsn_secded_enc #(DATA_W) (data[DATA_W], code[DATA_W+CHK_W])`` and
``lsn_secded_dec #(DATA_W) (code, data, syndrome[CHK_W], ce, ue)``, both
combinational. 1 <= DATA_W <= 247.

Extended Hamming code. ``r`` is the smallest integer with
``2^r >= DATA_W + r + 1``; ``CHK_W = r + 1`` (16 -> 6, 32 -> 7, 64 -> 8,
128 -> 9, the ``LSN_ECC_W*`` values).

* Hamming positions 1 .. DATA_W + r; check bit i sits at position 2^i; data
  bit j sits at the j-th position (counting from 0) that is not a power of
  two, in ascending order: data 0 -> 3, 1 -> 5, 2 -> 6, 3 -> 7, 4 -> 9 ...
* Check bit i (0 <= i < r) is the XOR of every data bit whose position has
  bit i set.
* Overall parity p is the XOR of all data bits and all r check bits (the
  whole codeword then has even parity).
* Layout: ``code = {p, c[r-1:0], data[DATA_W-1:0]}``, i.e. ``code[j]`` = data
  bit j, ``code[DATA_W+i]`` = check bit i, ``code[DATA_W+r]`` = p.

Decoder:

* ``s[i]`` = stored check bit i XOR the check bit recomputed from the stored
  data; ``sp`` = XOR of all DATA_W + r + 1 codeword bits.
  ``syndrome = {sp, s[r-1:0]}``. For a single flipped bit, ``s`` is its
  position (0 for the overall parity bit).
* ``syndrome == 0``: no error; ``ce = ue = 0``.
* ``sp == 1`` and ``s <= DATA_W + r``: single error, ``ce = 1``; when ``s`` is a
  data position the data bit there is inverted, otherwise (check or parity
  bit) the data pass unchanged.
* ``sp == 0`` and ``s != 0`` (even number of errors), or ``sp == 1`` and
  ``s > DATA_W + r`` (not a position of the shortened code): ``ue = 1``, data
  pass uncorrected.
* ``ce`` and ``ue`` are never both high.

ECC RAM wrappers
----------------

``lsn_ram_1p_ecc #(DEPTH, DATA_W, MB_ID)``: ``clk, rst_n, en, we,
addr[AW], wdata[DATA_W], rvalid, rdata[DATA_W], ce, ue, raddr[AW],
rcode_nz, inj_ecc[1:0], inj_done, scan_en``, MBIST bus.

``lsn_ram_1r1w_ecc #(DEPTH, DATA_W, MB_ID, NCP)``: ``clk, rst_n,
rd_en[NCP], rd_addr[NCP*AW], rvalid, rdata[DATA_W], ce, ue, raddr[AW],
wr_en[NCP], wr_addr[NCP*AW], wdata[NCP*DATA_W], inj_ecc[1:0], inj_done,
scan_en``, MBIST bus (port copies as for ``lsn_ram_1r1w``).

Composition: ``lsn_secded_enc`` on the write data, the raw RAM of width
DATA_W + CHK_W with the same MB_ID, ``lsn_secded_dec`` and registers; the
two wrappers differ in where the decoder sits (below). The syndrome is not
brought out. DATA_W + CHK_W must not exceed LSN_MB_DW (DATA_W <= 135).

* Read pipeline. Cycle n: a functional read (``en & ~we``, or ``rd_en``;
  not in scan, not selected by MBIST). Edge n+1: the RAM drives the
  codeword (SRAM access stage). Cycle n+2: ``rvalid`` is high with
  ``rdata``, ``ce``, ``ue`` and ``raddr`` of the read. Reads are
  pipelined: one per cycle. ``ce`` and ``ue`` are zero when ``rvalid`` is
  low; ``rdata`` and ``raddr`` hold the last read.
* ``lsn_ram_1p_ecc``: the decoder takes the codeword as the RAM drives it,
  in the SRAM access stage, and edge n+2 registers the corrected word,
  ``ce``, ``ue`` (before the AND with ``rvalid``), the read address and the
  valid bit (``_s2``): every output is a flop, and a user can put a whole
  stage of its own logic (the MAC block: its multiplier stage) behind
  ``rdata``. The SRAM access stage holds the macro's access (218 ps in the
  platform's fakeram Liberty view), the tile multiplexer and the decode.
* ``lsn_ram_1r1w_ecc``: edge n+2 registers the codeword, the read address
  and the valid bit; in cycle n+2 ``rdata``, ``ce`` and ``ue`` are driven by
  the decoder from that register (ECC decode stage; the user registers
  them).
* ``rcode_nz`` (``lsn_ram_1p_ecc``): the OR of the codeword the RAM drives
  in the SRAM access stage, registered with the word (same enable); in
  cycle n+2 it is low exactly when the read's codeword is all-zero, the
  codeword of zero data. A user that must know early whether a word is
  zero (the kernel bank for the MAC block's operand isolation) selects on
  this flop instead of comparing ``rdata``. It holds the last read like
  ``rdata``.
* ``rvalid`` is reset to 0 by ``rst_n``.
* Injection. ``inj_ecc`` is a level. In a cycle with a functional write and
  ``inj_ecc != 0``, the stored codeword is the encoded word with
  ``code[0]`` inverted when ``inj_ecc == 2'b01`` (data bit 0, a correctable
  error), and with ``code[0]`` and ``code[1]`` inverted when ``inj_ecc[1]``
  is set (data bits 0 and 1, uncorrectable). ``inj_done`` is high in that
  same cycle (combinational: write enable AND ``|inj_ecc``). Every write
  while the level is high is corrupted; for "next write only" the safety
  unit drops the level on ``inj_done``. MBIST writes are never corrupted.
* MBIST accesses the raw codeword without encoding or decoding; a raw
  read does not raise ``rvalid``.

lsn_crc32
---------

``#(DATA_W)``: ``clk, rst_n, init, en, data[DATA_W], be[NB], crc[32]``.
DATA_W is 32, 64 or 128 (the interfaces page names 64 and 128; 32 is also
accepted).

* The CRC of zlib: reflected polynomial 0xEDB88320, register initialised to
  0xFFFFFFFF, output inverted. Byte k of a beat is ``data[8k+7:8k]``; bytes
  are taken in ascending k, each byte LSB first.
* ``be`` holds contiguous ones from bit 0 (``be = 2^k - 1``, 1 <= k <= NB);
  in a cycle with ``en`` high, bytes 0..k-1 are taken. ``en`` with
  ``be[0] == 0`` takes no byte. Non-contiguous ``be`` is undefined.
* ``init`` restarts the CRC. With ``en`` in the same cycle, the beat is the
  first data after the restart. After ``init`` alone, and after reset,
  ``crc = 0`` (the CRC of no bytes).
* Timing: ``crc`` equals ``zlib.crc32`` of every byte taken since the last
  ``init`` (or reset) from the cycle after the last ``en`` on; one beat per
  cycle, no stall.
* Implementation: the state register holds the 4-byte message that
  produces the CRC register from the zero state (``R = A^-32(S)``, A one
  CRC shift step). A beat forms the message ``{R, bytes 0..k-1}``, shifted
  so that it ends at the last of NB+4 byte slots (zero bytes before it leave
  a zero state unchanged); a fixed XOR matrix maps the slots to the next
  ``R``. ``crc = ~A^32(R)`` is a fixed 32 x 32 XOR network on the register.
  One stage: byte count, a log2(NB)-level byte shifter, one XOR tree of up
  to 8*(NB+4) inputs.

Clock-domain crossings
----------------------

lsn_apb_cdc
~~~~~~~~~~~

APB4 target on ``clk_bus``; one transfer at a time to the core domain.

Bus side (``clk_bus``, ``rst_bus_n``): ``s_apb_psel``, ``s_apb_penable``,
``s_apb_pwrite`` (in, 1), ``s_apb_paddr`` (in, 12), ``s_apb_pwdata`` (in, 32),
``s_apb_pstrb`` (in, 4), ``s_apb_pprot`` (in, 3, ignored),
``s_apb_prdata`` (out, 32), ``s_apb_pready``, ``s_apb_pslverr`` (out, 1),
``apb_active`` (out, 1). Core side (``clk``, ``rst_n``): ``req_ev``,
``req_write`` (out, 1), ``req_addr`` (out, 12), ``req_wdata`` (out, 32),
``req_strb`` (out, 4); ``rsp_ev`` (in, 1), ``rsp_rdata`` (in, 32),
``rsp_slverr`` (in, 1).

* Bus side: in the first cycle with PSEL high and no transfer in flight,
  PWRITE, PADDR, PWDATA, PSTRB are captured in bus-domain hold flops and the
  request toggle inverts. PREADY stays low until the acknowledge returns;
  then PREADY, PRDATA and PSLVERR come from flops for one cycle, in which
  the access phase completes.
* Core side: the request toggle comes through ``lsn_sync_2ff``; on a change
  the hold flops (stable since before the toggle moved) are copied into
  core flops and ``req_ev`` is high for one cycle with ``req_*`` valid;
  ``req_*`` hold until the next request. The core answers with exactly one
  ``rsp_ev`` per ``req_ev`` (reads and writes), ``rsp_rdata`` and
  ``rsp_slverr`` valid with it, any number of cycles later, at the earliest
  in the cycle after ``req_ev``. The response is captured in core flops and
  the acknowledge toggle inverts; a ``rsp_ev`` with no request pending is
  ignored.
* Latency: 3 to 4 core cycles from the PSEL setup cycle to ``req_ev``, and 3
  to 4 bus cycles from ``rsp_ev`` to PREADY.
* ``apb_active`` (from a flop, bus domain) = registered (PSEL or a transfer
  in flight): high from the bus cycle after PSEL rises through the bus cycle
  after the PREADY cycle. It goes to the Q-channel device twice: through
  ``lsn_sync_2ff`` into its core-domain logic, and unsynchronized to the OR
  that drives ``qactive`` (Q-channel page, Clock domain).
* Resets of both domains are asserted together.

lsn_axi_cdc
~~~~~~~~~~~

``#(DW = LSN_AXI_DW, AW = LSN_AXI_AW, IDW = LSN_AXI_IDW)``; DW a power of two
32..1024, 12 <= AW <= 64, 1 <= IDW <= 16. Five ``lsn_async_fifo``: AR (depth
8), AW (8) and W (16) from the core to the bus, R (16) and B (8) from the bus
to the core. Core side on ``clk``/``rst_n``: ``ar_valid, ar_ready,
ar_id[IDW], ar_addr[AW], ar_len[8]``; ``r_valid, r_ready, r_id[IDW],
r_data[DW], r_resp[2], r_last``; ``aw_valid, aw_ready, aw_id[IDW],
aw_addr[AW], aw_len[8]``; ``w_valid, w_ready, w_data[DW], w_strb[DW/8],
w_last``; ``b_valid, b_ready, b_id[IDW], b_resp[2]``. Bus side on
``clk_bus``/``rst_bus_n``: the AXI4 manager ``m_axi_*`` with the same
fields in AXI4 names (``m_axi_arvalid`` ... ``m_axi_bresp``) and the
constants ``ARSIZE/AWSIZE = $clog2(DW/8)``, ``ARBURST/AWBURST = INCR``,
``ARLOCK/AWLOCK = 0``, ``ARCACHE/AWCACHE = 4'b0010``, ``ARPROT/AWPROT =
3'b000``, ``ARQOS/AWQOS = 0``.

* Each FIFO maps valid to ``wr_valid``/``rd_valid`` and ready to
  ``wr_ready``/``rd_ready``; the payload is the concatenation of the
  channel fields. Every valid presented by the crossing comes from a flop
  and stays stable with its payload until ready (FIFO property).
* AR, AW and W leave the bus side through an ``lsn_skid_buf`` on
  ``clk_bus`` (never cleared), so their ``m_axi_*`` valid and payload come
  from bus flops and one bus cycle is added to each of the three. The FIFO
  storage is written on ``clk``; without the skid buffer its read select
  would run from core flops to the ports, a crossing path that the crossing
  bound (integration page, Clock-domain crossings) shares with the port's
  output budget.
* Sustained rate: one beat per cycle of the slower clock on each channel.

How the cells are tested
------------------------

Unit tests are written from this page, independently of the RTL
(``dv/unit/common``). The bound checkers in ``dv/sva`` (async FIFO
both sides and Gray pointers, sync FIFO, skid buffer, arbiter one-hot and
grant-implies-request, 1R1W same-address access, APB protocol, AXI valid
stability) run in every test with ``--assert``. The build runs Verilator
``--lint-only -Wall`` and slang on every cell in both configurations.

lsn_axi_tmo: per-ID response timeout
------------------------------------

Used by both DMAs. Parameters ``N`` (IDs, 16) and ``IDX_W`` (``$clog2(N)``,
checked at elaboration). A free-running 32-bit cycle counter is stored per ID
when the ID is allocated; a scan visits one ID per cycle; an ID still waiting
for its response (the last R beat, or B) ``tmo_limit`` or more cycles after
allocation raises ``ev`` (with ``ev_id``) once, until it is allocated again.
``tmo_limit`` of 0 disables the check. ``ev`` rises between ``tmo_limit + 1``
and ``tmo_limit + N + 3`` cycles after the allocation (one scan round and
three pipeline stages: read the time stamp, subtract, compare with a re-check
of the pending flag); it is a one-cycle pulse from a flop. The file header
gives the ports.
