Integration guide
=================

This guide is for the SoC integrator: ports, clocks and resets, crossings, the AXI behaviour an
interconnect sees, interrupts, the key port, parameters and configurations, and timing
constraints. The top level is ``hce_top`` (``rtl/top/hce_top.sv``); its file list is
``rtl/top/top.f`` (paths relative to the repository root, dependency order).

Ports
-----

Clocks and resets
  ``aclk_i`` bus clock (500 MHz in the reference flow), ``arst_ni`` its active-low
  asynchronous reset; ``eclk_i`` engine clock (400 MHz), ``erst_ni`` its active-low asynchronous
  reset. ``aclk_i`` and ``eclk_i`` are asynchronous: any ratio of their frequencies is allowed,
  each clock at most at its rated frequency (the top-level tests run 500 and 400 MHz, and
  ``key_slow_eclk`` eclk at 1/16 of aclk; the asynchronous FIFO and pulse synchronizer benches
  other ratios too: :doc:`common`). The RAS unit counts the error reports dropped in the engine
  domain whose events would be logged into ERRLOG_STATUS.OVF_COUNT exactly while eclk runs at
  most 6 times faster than aclk, and its crossings see each reset of the engine domain alone
  while an aclk period is shorter than three eclk periods (RAS unit microarchitecture, "Event
  crossings" and "Injection").
  Each reset is synchronized inside the block (asynchronous assertion, synchronous
  deassertion); they may be asserted and released in any order. Either may be asserted alone
  under traffic (programming guide, "Reset of one domain alone"): after an engine reset alone
  every job that was in an engine ends with ``ST_ABORTED`` and the queues go on, and a key port
  operation in flight ends with its done report, refused with ``KEY_REF_RESET`` ("Key port");
  an aclk reset alone also resets the engines, the context store (every session slot empty),
  the key store's engine side (every key slot empty) and the eclk side of the RAS crossings (no
  injection armed before the reset reaches an engine after it), and forgets every ring, as a
  block reset does. Every completion record needs the engine clock: its acceptance crosses into
  the key store's engine side, and the queue manager accepts no completion while that crossing
  is full (:doc:`keys`, "Acceptance crossing"). With eclk below half of aclk, records are
  accepted at about one per eclk cycle, those of jobs that need no engine included; while the
  engine domain is in reset, only the first few are accepted until a few cycles after its
  release.

AXI4 manager (``m_axi_*``)
  All five channels with their full signal sets: AW (``awid`` 6 bits, ``awaddr`` 64, ``awlen``
  8, ``awsize`` 3, ``awburst`` 2, ``awlock``, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4,
  ``awregion`` 4, ``awvalid``, ``awready``), W (``wdata`` DW, ``wstrb`` DW/8, ``wlast``,
  ``wvalid``, ``wready``), B (``bid``, ``bresp``, ``bvalid``, ``bready``), AR (as AW), R
  (``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``). DW is 128 in
  Datacenter-RoT and 64 in Secure-boot. Output ports end in ``_o``, inputs in ``_i``.

AXI4-Lite subordinate (``s_axil_*``)
  32-bit data, 12-bit address, ``wstrb`` honoured per byte, one write and one read
  outstanding. ``awprot``/``arprot`` are checked against each register's access rule: the key
  registers need privileged, secure accesses (AxPROT[0] = 1, AxPROT[1] = 0), configuration
  writes likewise, interrupt register writes privileged ones; doorbells and other reads take
  any AxPROT (:doc:`periphery`, "Access rules"). An unmapped or reserved address, a write to a
  read-only register, a refused AxPROT, a write refused by CFG_LOCK and a write of a queue's
  SIZE or ring base while the queue is enabled or busy (programming guide, "Setting a queue up
  again") answer SLVERR, write nothing and read 0; DECERR is never returned. The software that
  configures the block must therefore issue privileged, secure accesses.

Key port (``key_*``)
  ``key_valid_i``, ``key_ready_o``, ``key_op_i`` (2 bits, ``key_op_e``: 0 LOAD, 1 LOAD_LOCK,
  2 ZEROIZE, 3 LOCK), ``key_slot_i`` (4 bits), ``key_data_i`` (512 bits, key byte 0 in bits
  7:0), ``key_len_i`` (7 bits, bytes, 0 to 64), ``key_policy_i`` (32 bits, ``key_policy_t``:
  bit m of bits 19:0 allows ``mode_e`` m, HMAC with the SHA-2 modes in bits 5:0 and the KMAC
  modes in bits 19:16; bit 24 + q allows queue q), and the done report ``key_done_o`` (one
  aclk cycle) with ``key_done_code_o`` (``key_refuse_e``, 0 = taken) and ``key_done_slot_o``.
  An operation is taken when valid and ready are both high; ``key_ready_o`` stays low from
  then until its done report, and during the key store's zero fill after reset. An operation
  in flight at a reset of the engine domain alone gets its done report 3 to 4 aclk cycles
  after that reset starts, ``key_done_code_o`` = 6 (``KEY_REF_RESET``: the reset has emptied
  and unlocked every slot, so nothing the operation did is left), and ``key_ready_o`` rises
  again once the zero fill after the reset is done; the port then works as before. A reset of
  the bus domain resets the port itself: an operation in flight then gets no report (a key
  manager that is not reset with the bus domain ends its wait on that reset). A LOAD
  zeroizes the slot first and waits for the slot's users (:doc:`keys`, "Zeroization"); a
  locked slot can only be zeroized over this port; a ZEROIZE or LOAD reports done only once
  every job that used the slot has left the block (its completion record written). The port is
  in aclk; the operation crosses to eclk inside the block through the word crossing cell
  ``hce_cdc_hold``, whose source register is zeroed once the engine side has the key (the key
  sits in aclk flops for about 8 cycles per load). Keys can never be read back.

Interrupts
  ``irq_cq_o[NumQueues-1:0]`` one per completion queue, ``irq_err_o`` the error interrupt; level,
  active high, registered in the aclk domain.

Clock-domain crossings
----------------------

Every crossing goes through the common cells; there is no other path between ``aclk`` and
``eclk``. Per engine bridge (``hce_eng_bridge``, one per core; ``u_disp`` hierarchy):

=======================  =========  ======================================  ======================
Crossing                 Direction  Cell (instance)                         Constraint
=======================  =========  ======================================  ======================
Job header               a to e     ``hce_fifo_async`` depth 4              Gray pointers and
                                    (``u_job_fifo``)                        clear handshake: max
                                                                            delay; storage: max
                                                                            delay
Lane 0 and lane 1        a to e     ``hce_fifo_async`` depth 16             as above
message streams                     (``gen_lane[l].u_dat_fifo``)
Output beats and         e to a     ``hce_fifo_async`` depth 16             as above
statuses                            (``u_ret_fifo``)
Abort                    a to e     ``hce_pulse_sync`` (``u_abort_sync``),  max delay on both
                                    request and acknowledge through         synchronizer inputs
                                    ``hce_sync_2ff``
Engine idle              e to a     ``hce_sync_2ff`` (``u_idle_sync``),     max delay on the
                                    from a flop in eclk                     synchronizer input
=======================  =========  ======================================  ======================

Elsewhere (``u_keys``, ``u_escrub``, the RAS crossings ``u_ras_*_cdc`` and each core's
``gen_core[c].u_ras_cdc``):

=======================  =========  ======================================  ======================
Crossing                 Direction  Cell (instance)                         Constraint
=======================  =========  ======================================  ======================
Key operation            a to e     ``hce_cdc_hold``                        max delay from the
                                    (``u_keys.u_op_hold``)                  hold register; the
                                                                            toggles: max delay
                                                                            on the synchronizer
                                                                            inputs
Key done report          e to a     ``hce_cdc_hold``                        as above
                                    (``u_keys.u_done_hold``)
Accepted completions to  a to e     ``hce_fifo_async`` depth 8              as the FIFOs above
the key store                       (``u_keys.u_acc_cdc``), behind a
                                    register slice in aclk; it holds the
                                    queue manager's acceptance back
Done record count to     a to e     ``hce_sync_2ff``, Gray-coded            max delay on the
the key store                       (``u_keys.u_done_sync``)                synchronizer inputs
Key engine-ready level,  e to a,    ``hce_sync_2ff``                        max delay on the
slot bit maps, bus       a to e                                             synchronizer inputs
alive level
RAM and parity           a to e     ``hce_cdc_hold`` (``u_cmd.u_cmd_hold``  max delay from the
injection commands                  in each RAS crossing)                   hold register
Eclk side up after its   e to a     ``hce_sync_2ff`` (``u_cmd.u_up_sync``   max delay on the
reset (RAS crossings)               in each RAS crossing)                   synchronizer input
Injection done, scrub    e to a     ``hce_pulse_sync``                      max delay on both
passes                                                                      synchronizer inputs
Error reports (key,      e to a     ``hce_fifo_async`` depth 4 (``u_ev``)   as the FIFOs above
context, node stack,
parity)
Dropped-report counts    e to a     ``hce_sync_2ff``, Gray-coded, 3 bits    max delay on the
(key, context, node                 per drop point (``u_drop`` in each      synchronizer inputs
stack, parity)                      RAS crossing)
Scrub ENABLE             a to e     ``hce_sync_2ff`` (one level per RAM)    max delay on the
                                                                            synchronizer input
Scrub INTERVAL           a to e     ``hce_cdc_hold``                        max delay from the
                                    (``u_escrub.u_interval_hold``, sent     hold register
                                    again at every round trip)
Resets                   port to    ``hce_rst_sync`` (``u_arst_sync``,      false path from the
                         domain     ``u_erst_sync``)                        reset ports
=======================  =========  ======================================  ======================

Every word that crosses goes through ``hce_cdc_hold`` (hold register, request toggle through
``hce_sync_2ff``, capture in the destination cell, acknowledge back), every stream through
``hce_fifo_async``, every event through ``hce_pulse_sync`` and every level through
``hce_sync_2ff``; no eclk logic reads an aclk register directly, and no aclk logic an eclk one.
The word crossing cell carries the RAS unit's injection fields of the eclk RAMs and of the
cores' parity, the key store's intake register with its valid bit and its done report, and
the scrubbers' INTERVAL.

Constraints (``syn/top/hce_top.sdc``, written for synthesis and for the layout flow):

* The clocks are in asynchronous groups with ``-allow_paths``: paths between them stay timed,
  so every crossing has a bound and a path between the domains outside the cells above would
  show as a failing path instead of disappearing.
* ``set_max_delay -ignore_clock_latency`` (a data-path-only bound) of one ``aclk`` period
  (2.0 ns, the shorter period) to the first flop of every two-flop synchronizer
  (``sync_meta_q`` in ``hce_sync_2ff``: every Gray pointer and clear-handshake level of
  ``hce_fifo_async``, the request and acknowledge of ``hce_pulse_sync`` and ``hce_cdc_hold``,
  the levels), from the storage of every ``hce_fifo_async`` (``cdc_mem_q``) to its read side
  and from the hold register of every ``hce_cdc_hold`` (``cdc_hold_q``, found by the cell's
  instance names ``*_hold.cdc_hold_q*``) to its destination register. A Gray pointer then
  changes by at most one bit within one source cycle of either clock; the storage word and the
  hold register are read at least two destination cycles after their toggle or pointer
  crossed. Each lookup fails the SDC when it finds no cell (the flat netlist names a flop after
  the signal it drives, so every lookup is of a register that drives only logic inside its own
  cell instance).
* For a CDC tool: the synchronizer flops are the two ``q`` stages inside ``hce_sync_2ff``
  (``sync_meta_q``, ``sync_out_q``); the asynchronous FIFO's storage is written in the write
  domain and read in the read domain only under the pointer handshake; the word crossing's
  hold register is written in the source domain only while no transfer is in flight and read
  by its destination register only on the synchronized toggle.

``hce_fifo_async`` has an ``OutReg`` parameter (default 0): with 1 the read data and valid
come from flops in the read domain, so the storage read multiplexer ends in a register instead
of feeding the consumer's logic; it costs one read-domain cycle of latency (a word is readable
5 to 6 read edges after its write instead of 4 to 5) and one more word of capacity, and keeps
full throughput.

Reset tree
----------

Each reset is synchronized once per domain (``u_arst_sync``, ``u_erst_sync``): its second flop
drives the asynchronous reset pin of every flop of its domain, several thousand pins through
one cell (the synthesis report prints the count). The tree is the layout flow's to buffer
(placement and its timing repair); the SDC is used there unchanged, and recovery and removal
are checked on every reset pin after placement. Before placement the unbuffered net fails
recovery by construction (by tens of ns), so ``make synth`` reports recovery apart
(``RECOVERY`` lines) and reads setup and hold on data pins only. The reset ports themselves are
false paths: they reach only the synchronizers' reset pins.

RAM inventory
-------------

Every RAM is an ``hce_secded_ram`` (data plus SECDED check bits) behind the RAM wrappers of
``rtl/common``. With ``HCE_ASAP7_MACROS`` (synthesis) an array of more than 4,096 bits is built
from ASAP7 macros, tiled in depth and width by ``hce_ram_1p_tiles`` / ``hce_ram_2p_tiles``;
smaller arrays are flops. Stored word = data + check bits.

=================================  ===============================  ===============================
RAM (instance)                     Datacenter-RoT                   Secure-boot
=================================  ===============================  ===============================
Read buffer (``u_rdma.u_rbuf``)    256 x (130 + 9) = 35,584 bits:   64 x (66 + 8) = 4,736 bits:
                                   6 x ``fakeregfile_128x64``       2 x ``fakeregfile_64x64``
                                   (2 deep, 3 wide)                 (2 wide)
Descriptor prefetch buffer, per    32 x (128 + 9) = 4,384 bits:     8 x (64 + 8) = 576 bits: flops
bank (``u_qmgr.u_disp.gen_bank``,  3 x ``fakeregfile_32x46``        (8 banks)
4 or 8 banks)                      (3 wide)
Write buffer of a core source      32 x (144 + 9) = 4,896 bits:     32 x (72 + 8) = 2,560 bits:
(``u_wdma.gen_src[1..]``)          3 x ``fakeregfile_64x64``        flops
                                   (3 wide)
Write buffer of the completion     4 x (144 + 9) = 612 bits: flops  8 x (72 + 8) = 640 bits: flops
writer (``u_wdma.gen_src[0]``)
=================================  ===============================  ===============================

Datacenter-RoT therefore has 30 macros (6 + 4 x 3 + 4 x 3) and Secure-boot 2. Every other
storage (FIFOs, the engines' state banks and block buffers, the constant ROM) is in flops or
logic; the synthesis run checks that no inferred memory over 4,096 bits other than the
read-only constant ROM is left outside the macros. The ``MACROS`` lines of ``make synth`` list
each RAM's macros as built.

The macro models used to simulate the macro variant are in ``dv/macros`` (see
:doc:`common`, "RAM wrappers").

AXI behaviour seen by the interconnect
--------------------------------------

* INCR bursts only; ``AxSIZE`` is always the full data width; bursts of 1 to 16 beats; no burst
  crosses a 4 KiB boundary. Unaligned starts and ends use ``WSTRB`` on writes and discard bytes
  on reads (a read may fetch up to DW/8 - 1 bytes before and after the buffer).
* ARID is the read-buffer slot of the burst, 0 to 15 in Datacenter-RoT and 0 to 3 in
  Secure-boot, never reused while a burst of that ID is in flight; at most 16 read bursts are
  outstanding in Datacenter-RoT and 2 in Secure-boot; read data of different IDs may return in
  any order and interleaved.
* AWID is 0x20 plus the write slot, 0x20 to 0x27; at most 8 write bursts outstanding (2 in
  Secure-boot); W bursts follow AW order, and a burst is issued only when all of its data is
  buffered. A burst's W may begin before its AW handshake, at most two bursts ahead: the block
  never waits for AWREADY before asserting WVALID (AMBA AXI and ACE Protocol Specification,
  section A3.3.1), so the interconnect must accept W ahead of its AW.
* Completion records: the memory path to the completion rings must keep an aligned 16-byte
  write (Datacenter-RoT) or 8-byte write (Secure-boot) single-copy atomic (AMBA AXI and ACE
  Protocol Specification, "Single-copy atomicity size"), so that software polling a record's
  phase never reads it half written (:doc:`programming`, "Completion record").
* A response from before a reset of the block that arrives after it can be taken for a burst
  issued after the reset under the same ID: reset the interconnect together with the block,
  or drain it first.
* ``AxCACHE`` = 0010 (normal non-cacheable, non-bufferable), ``AxPROT`` = 010, ``AxQOS`` = 0,
  ``AxLOCK`` = 0, ``AxREGION`` = 0.
* SLVERR and DECERR are reported per job in the completion status; the block never hangs on an
  error response.

Configuration parameters
------------------------

``hce_top #(.Config(hce_pkg::CONFIG_DATACENTER_ROT))`` or ``CONFIG_SECURE_BOOT``. The parameter
sets are in ``hce_pkg`` (see :doc:`architecture`, "Configurations"). A custom set is a new
``cfg_t`` constant; every unit checks its parameters at elaboration and stops with a message
that names the parameter and its allowed range.

Timing constraints
------------------

``syn/top/hce_top.sdc`` is the block's SDC (``make synth`` uses it; the layout flow uses it
unchanged):

* ``aclk`` 2.0 ns (500 MHz) on ``aclk_i`` and ``eclk`` 2.5 ns (400 MHz) on ``eclk_i``, the
  specification's clocks, with 50 ps setup and 20 ps hold uncertainty before clock tree
  synthesis.
* The crossings as above: asynchronous groups with paths kept, max delay of one ``aclk`` period
  on every synchronizer input and asynchronous FIFO storage read.
* Input and output delays of 20 % of the period on every port: all AXI4, AXI4-Lite, key port
  and interrupt ports relative to ``aclk``; ``arst_ni`` to ``aclk`` and ``erst_ni`` to
  ``eclk``, and both reset ports as false paths (they are synchronized inside).
* No other exception, and no multicycle path.

The interrupts are registered outputs; the key port is a valid/ready interface in aclk.

Layout (``make pnr``)
---------------------

``make pnr`` takes Secure-boot, the smallest shipped configuration, through the stock OpenROAD
flow (ASAP7) from RTL to a routed layout. Its flat netlist is about 490,000 cells, past the
40,000 cells that a whole-block layout may have, so the flow runs unit by unit: each distinct
unit once, with the parameters ``hce_top`` and ``hce_engine`` give it at Secure-boot. One flow
configuration (``syn/pnr/config.mk``, which lists the units and their parameters), one SDC
(``syn/pnr/unit.sdc``) and one run script (``syn/pnr/run.sh <unit>``) serve every unit;
``PNR_UNITS="<units>"`` picks some of them. The SDC puts ``aclk`` 2.0 ns or ``eclk`` 2.5 ns on
``clk_i``, or both clocks on ``aclk_i`` and ``eclk_i`` in a unit that holds a crossing (its
``a_*`` ports in ``aclk``, its ``e_*`` ports in ``eclk``, with the block's crossing bounds of
"Timing constraints" above); the block's uncertainties; and input and output delays of 20 % of
the period on every port but the clocks, the reset included (in the block a unit's reset comes
from a synchronizer flop, so its recovery and removal are timed). The flow settings are the
project's ASAP7 settings (``syn/asap7.mk``: slow ``WC`` and fast ``BC`` corners, 40 % core
utilization, macro halos of 2 um, the RAM macros' LEF and Liberty), with a hold repair margin
of 20 ps for every unit (``HOLD_SLACK_MARGIN``) and 4 threads (``NUM_CORES``). The flow repairs
hold after clock tree synthesis and after global routing, on estimated wires; the routed
layout's extracted parasitics then move the fast-corner hold slack of short paths by a few ps,
so a repair that stops at 0 ps can leave a path below zero at sign-off. The margin sets only the
repair's own target: the constraints and the sign-off check (no negative slack) are the same
for every unit. A unit passes when the flow finishes, every signal net has a routed wire, the
router reports no violation, and setup and hold (with recovery and removal) have no negative
slack at either corner, read on the final database with the propagated clock tree and the
flow's extracted parasitics (``syn/pnr/check.tcl``); a missing report or figure fails the
unit. Each unit's ``PNR`` lines (cells and area, utilization, worst and total negative slack
per corner, router violations, run time) are in ``build/pnr/<unit>/pnr.log``.

The units are the CSR block, queue manager, read DMA, write DMA, completion writer,
dispatcher and RAS unit (``aclk``); the dispatcher's spill unit, engine bridge, the core's RAS
crossing, key store, engine-RAM scrubber and the three RAM error crossings (both clocks); and
the context store, session control, framing unit, squeeze unit, unified core and chain and
tree sequencer (``eclk``). The glue of ``hce_top`` (reset synchronizers, the few gates between
units) and of ``hce_engine`` (the multiplexers between its units) belongs to no unit and is
not laid out. Layout memory grows with the unit (about 18 GB for 60,000 cells), so the chain
and tree sequencer (about 190,000 cells) and the unified core (about 78,000) need a machine
with more than 23 GB; ``NUM_CORES`` sets the flow's threads, and the router's memory with
them. The README, "Measured results", lists the units that have been through ``make pnr``
and their figures. On this revision, with the hold repair margin, eight units have been laid
out, one at a time with ``syn/pnr/run.sh <unit>``, and each passes: the three RAM error
crossings, the core's RAS crossing, the engine-RAM scrubber, the session control, the
completion writer and the CSR block. The other 13 units have not been laid out (README, "Known
issues"), so the layout sign-off of a release has not passed.
