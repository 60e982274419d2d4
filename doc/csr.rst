CSR block (hce_csr)
===================

``hce_csr`` is the AXI4-Lite 32-bit subordinate that decodes the register map (see
:doc:`registers/registers`, generated from ``rtl/csr/hce_regs.rdl``), holds the
software-written configuration and turns command writes into one-cycle pulses for the queue
manager (:doc:`qmgr`). It is hand-written; the SystemRDL source describes the same map for the
C header (``sw/hce_regs.h``) and the reference table.

Files: ``rtl/csr/hce_csr_pkg.sv`` (the interface structs to the queue manager),
``rtl/csr/hce_csr_map_pkg.sv`` (the register map's addresses and offsets, the structs between
the register groups, the byte-enable functions), the register groups below and
``rtl/csr/hce_csr.sv``, which connects them; file list ``rtl/csr/csr.f``. The periphery
(responses, access rules, locks, error causes, IP_ID, CAP_FEAT) is specified in
:doc:`periphery` and the key range in :doc:`keys`. Checker: ``dv/assert/hce_csr_chk.sv``,
bound by ``dv/assert/hce_csr_bind.sv``. ``make regs`` regenerates the C header and the
register reference from the SystemRDL source; both say so in their first lines.

Structure
---------

``hce_csr`` holds no register of its own; it instantiates one module per register group and
connects them by name:

* ``hce_csr_axil``, the AXI4-Lite front end: the AW, W and AR holding registers and the B and
  R response registers. It gives the write performed (``csr_wr_t``: fire, word address, the
  address-above-the-map flag, AWPROT, data, strobes) and the read held (``csr_rd_t``), and takes
  each one's refusal in the same cycle and the read value.
* ``hce_csr_wdec``, the write decode: the write's access rule (``hce_csr_rule``), CFG_LOCK and
  its refusals, the write's refusal by ERR_CAUSE cause (``csr_refuse_t``) and its allowed
  targets (global block, queue block, key range, counter range).
* ``hce_csr_glb``, the global control and interrupt registers: CTRL.ENABLE, IRQ_ENABLE, the
  ABORT, IRQ_STATUS clear and IRQ_TEST pulses, the coalescing unit's IRQ_STATUS.CQ set pulses
  and the SQ_HEAD write value (``csr_ctrl_t``).
* ``hce_csr_queue``, one per queue: the queue's configuration registers and command pulses
  (``csr_queue_cfg_t``, ``csr_queue_cmd_t``), the refusal of a SIZE or ring-base write of a
  busy queue and of a locked QCTRL change, and the queue's IRQ_COAL write and QERR clear.
* ``hce_csr_rdata``, the read decode and read-data multiplexer: the read's access rule, the
  capability constants and the read views of the global block (``csr_glb_view_t``), of each
  queue block (``csr_queue_view_t``) and of the RAS, key and counter ranges.
* ``hce_csr_key`` (the key range: staging registers, KEY_CMD, KEY_STATUS, slot maps),
  ``hce_csr_err`` (ERR_CAUSE, ERR_CAUSE_EN, ERR_ADDR), ``hce_csr_qerr`` (each queue's QERR
  and CPL_FAIL_IDX), ``hce_csr_coal`` (COAL_CTRL, IRQ_COAL) and ``hce_csr_perf`` (the counter
  range).

The RAS range is forwarded to the RAS unit from ``hce_csr`` itself. The refusals are
combinational across the groups in the cycle of the write: the key range's and each queue's
refusal come from the raw write (not from the allowed targets), so the write decode's targets
depend on them without a loop.

Parameters
----------

``NumQueues`` (1 to 8), ``NumCores`` (1 to 4), ``NumCtx`` (1 to 64), ``NumKeys`` (1 to 16),
``DataWidth`` (64 or 128), ``RdOutstanding`` (1 to 16), ``WrOutstanding`` (1 to 8),
``TreeStackDepth`` (1 to 65535) give the capability registers; ``AddrWidth`` (12 to 32) the
address width. All are checked at elaboration. The SystemRDL source carries the
Datacenter-RoT values as the reset values of CAP_CONFIG and CAP_SIZES.

Decoding
--------

Bits [11:8] of the byte address select the global block (0), the RAS range (1), the key range
(2) or the performance counters (3, ``hce_csr_perf``; BYTES[q] not built); bits [11:10] = 1 the queue blocks, bits [9:6]
the queue and [5:2] the register. The RAS range (0x100 to 0x1FF) is forwarded to the RAS unit:
a write that its access rule allows in the cycle it is performed (``csr_ras_we_o`` with the
word index ``csr_ras_waddr_o`` = address bits 7:2, the data and the strobes), a read by its
registered word index ``csr_ras_raddr_o``, whose data ``ras_csr_rdata_i`` the RAS unit gives
combinationally and this block registers as its own views (RAS unit microarchitecture,
"Registers"); CFG_LOCK.RAS_INJ refuses writes of its INJ_* registers. Address bits above bit
11, the ranges not built, queue blocks of absent queues, unlisted offsets, writes to read-only
registers and accesses that fail their AxPROT rule answer SLVERR, write nothing and read 0
(:doc:`periphery`, "Responses" and "Access rules"). Reads of write-only registers answer OKAY
with 0. WSTRB applies
byte by byte: a read-write register keeps the bytes whose strobe is 0; a write-1 field
(IRQ_STATUS clear, IRQ_TEST set, ABORT, RESTART) sees 0 in a byte whose strobe is 0.

Registers and side effects
--------------------------

* Read-write storage: CTRL.ENABLE, IRQ_ENABLE, and per queue SQ_BASE (bits [63:6]), CQ_BASE
  (bits [63:4]), SIZE, CTRL (ENABLE, HALT_ON_ERR, WEIGHT), SQ_TAIL, CQ_HEAD. The low address
  bits below the ring alignment read 0.
* Pulses, one cycle, the cycle after the write: CTRL.ABORT (``csr_abort_o``), queue
  CTRL.RESTART, an SQ_HEAD write while that queue's CTRL.ENABLE is 0 (with the merged value),
  a SIZE write while that queue's CTRL.ENABLE is 0 (``cq_reset``: the queue manager restarts
  the completion ring at slot 0 with phase 1 if the queue is not busy), IRQ_STATUS
  write-1-to-clear and IRQ_TEST write-1-to-set masks. They read 0.
* IRQ_ENABLE, IRQ_TEST and IRQ_STATUS bits of queues that are not built are not stored and
  read 0.
* Read from the queue manager: SQ_HEAD, CQ_TAIL, QSTATUS, IRQ_STATUS, STATUS.HALTED; from the
  top level: STATUS.IDLE (``idle_i``).
* QERR and CPL_FAIL_IDX (``hce_csr_qerr``, RAS unit microarchitecture, "Registers"):
  CFG_REFUSED is set by a refused SIZE or ring-base write of the queue and cleared by writing 1
  (a refusal in the same cycle wins; QERR writes need AxPROT[0] = 1); CQ_NOROOM reads the queue
  manager's level ``qmgr_csr_cq_noroom_i``; CPL_FAIL, CPL_FAIL_CNT (saturating at 255) and
  CPL_FAIL_IDX (slot and ``sq_index`` of the first) come from the RAS unit's one event per
  failed record write (``cpl_csr_fail_valid_i``, ``_queue_i``, ``_slot_i``, ``_index_i``) and
  are cleared by the queue's RESTART pulse (an event in that cycle is kept). As built, the top
  level holds the event and the level idle: neither the RAS unit nor the queue manager
  reports them yet, so CPL_FAIL, CPL_FAIL_CNT, CPL_FAIL_IDX and CQ_NOROOM read 0.
* Constants: VERSION (1.0.0), CAP_CONFIG, CAP_ALGS, CAP_SIZES, IP_ID, CAP_FEAT. CAP_ALGS gives
  this release as built: modes 0-5 and 8-19, HMAC (bit 24) and KEY_STORE (bit 29) are 1;
  DUAL_LANE, CHAIN, TREE and MULTI_PART (bits 25-28) read 0 until their bits are set in both
  ``hce_csr.sv`` and the SystemRDL source with their tests.
* CFG_LOCK (write 1 to set, cleared by the bus reset), ERR_CAUSE (write 1 to clear),
  ERR_CAUSE_EN, ERR_ADDR; the key range (:doc:`keys`, "CSR path").

Every side effect happens once per transaction: a write is performed in one cycle, and reads
have no side effects.

AXI4-Lite timing
----------------

AW and W are accepted independently (``awready``/``wready`` are high while that channel's
holding register is empty and no B response is pending). The write is performed in the cycle
of the later of the two handshakes, from the channel itself or from the holding register of
the one that came first, and B is valid from the next cycle. So AW before W, W before AW and
both together all complete: B is valid 1 cycle after the later handshake, and the written
register holds its new value from that cycle. One write is outstanding: the next AW and W are
accepted from the cycle after the B handshake.
AR is accepted when no read is held or answered; the address is registered, the read
multiplexer is registered the next cycle, and R is valid 2 cycles after the AR handshake. One
transaction per direction is outstanding; reads and writes proceed independently.

Reset values
------------

All storage resets to 0 (queues disabled, rings of size 1 with log2 0, weights 0 counting as
1, interrupts masked, global enable 0). The queue manager resets SQ_HEAD, CQ_TAIL, QSTATUS and
IRQ_STATUS to 0 and the completion phase to 1. STATUS.IDLE reads 1 after reset when the whole
engine is idle.

Interface to the queue manager
------------------------------

``csr_ctrl_t`` (global enable, SQ_HEAD write value, IRQ_ENABLE, clear and test masks),
``csr_queue_cfg_t`` per queue (levels) and ``csr_queue_cmd_t`` per queue (RESTART, SQ_HEAD
write and completion ring reset pulses) go to
``hce_qmgr``; ``qmgr_queue_sts_t`` per queue and ``qmgr_glb_sts_t`` come back. Configuration
changes reach the queue manager in the cycle after the later of the AW and W handshakes;
command pulses one cycle after that.

Checker
-------

``hce_csr_chk``: valid/ready rules on all five AXI4-Lite channels (``hce_hs_chk``), BRESP and
RRESP OKAY, ready and response valid known, B only after an accepted AW and W and R only after
an accepted AR, one transaction outstanding per direction, every complete request answered
within 8 cycles whatever the order of AW and W, the command pulses one cycle long, one-hot
across queues and at most one command per write, and every full SQ_TAIL doorbell write in
that queue's configuration by the first cycle of its B response. The checker is armed at a
clock edge inside the first reset.

Verification status
-------------------

Run on the version with the periphery: ``make lint`` and ``make elab`` on the whole design,
both configurations; the top-level groups ``basic``, ``csr_access``, ``keys`` and
``key_driver`` in both configurations, seed 1, with ``hce_csr_chk`` bound (:doc:`periphery`,
"Verification plan and status"). The ``traffic``, ``errors`` and ``reset`` groups were not run
again on this version. On the version before the periphery: Verilator ``-Wall`` and slang on
``hce_csr`` alone and on the whole design (clean); Yosys ``read_slang`` with
``lint/elab_check.ys`` on ``hce_csr`` alone (clean); the top-level register map test (``dv/top``, group ``basic``: every register of the SystemRDL
source out of reset, read/write patterns, strobes, unmapped addresses, interrupts) and the
``traffic``, ``errors`` and ``reset`` groups in both configurations with ``hce_csr_chk`` bound
(the suite's own file list for ``dv/top`` does not bind it yet; these runs added it): all
passed, no assertion fired. Synthesis of ``hce_csr`` alone with the stock OpenROAD flow
(ASAP7, slow corner, 2.0 ns, outside the project's make targets): 10,199 cells, no negative
slack, worst setup path arriving at 0.82 ns (0.4 ns of it the input delay: an AXI4-Lite
channel input through the address decode to a queue register). There is no unit
testbench of the CSR block.

Run after QERR, CPL_FAIL_IDX and the move of ERR_CAUSE.CPL and KEY_USE to the record's write
completion: ``make lint-verilator``, ``lint-slang`` and ``lint-regs`` on both configurations;
the top-level groups ``csr_access`` (``tc_csr_access.py`` now also checks QERR.CFG_REFUSED:
a refused SIZE, SQ_BASE_LO and CQ_BASE_HI write sets it, a write of 0 or under AxPROT[0] = 0
leaves it, writing 1 clears it, CPL_FAIL_IDX refuses writes), ``basic`` (``tc_csr_map.py``:
QERR and CPL_FAIL_IDX from the SystemRDL source), ``keys`` and ``mac`` in Datacenter-RoT,
seed 1; passed. Not run: Secure-boot, seeds 2 and 3; CPL_FAIL, CPL_FAIL_CNT, CPL_FAIL_IDX and
CQ_NOROOM have no source at the top level yet, so no test reaches them.

Run on the split into register groups: ``make lint-verilator``, ``lint-slang`` and ``elab``
on both configurations (clean) and Verible's format check on every file of the split. An
equivalence check of ``hce_csr`` before and after the split, outside the project's make
targets: Yosys reads both with ``read_slang``, flattens them, renames the new design's
registers to the old hierarchy (register correspondence: matching registers start equal) and
proves every matched signal with ``equiv_make``, ``equiv_simple -seq 5``, ``equiv_induct -seq
5`` and ``equiv_status -assert``. With the Secure-boot parameters all 13,430 matched signals
were proved (about 30 s of CPU), with the Datacenter-RoT parameters all 27,827 (about 2 min);
two faults planted in a scratch copy of the new design (QSTATUS read with BUSY and HALTED
swapped; a completion ring reset on a refused SIZE write) were each left unproven. The
top-level groups ``csr_access``, ``csr_strobes``, ``csr_coal``, ``csr_perf``, ``cap_regs``,
``keys``, ``indep_keys``, ``control``, ``halt``, and the cases ``HceRasRegsTest``,
``HceRasInjectTest``, ``HceIndepRasInjectTest``, ``HceCsrMapTest`` and
``HceIsoCfgRefusedTest``, seed 1: in Secure-boot 19 passed and ``HceIndepRasInjectTest`` failed
as its expected-failure entry says; in Datacenter-RoT the same, except that
``HceRasRegsTest`` failed (an armed INJ_CTX injection is taken while the engine is idle, so
INJ_CTX reads DONE set and ARM clear), and it fails the same way on the revision before the
split. Not run: seeds 2 and 3, the other groups.

Known limitations
-----------------

* The capability values in the SystemRDL source are those of Datacenter-RoT; a Secure-boot
  build reads its own parameters.
* Interrupt coalescing (``hce_csr_coal``) sets IRQ_STATUS.CQ through the queue manager; the
  performance counters lack BYTES[q] (:doc:`periphery`, "As built" and "Not built yet").
* The synthesis figure above is of the block before the periphery; the CSR block has not been
  synthesized again.
