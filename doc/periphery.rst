CSR periphery specification
===========================

This document specifies what the CSR block (``hce_csr``, :doc:`csr`) gains around the register
map of :doc:`registers/registers`: SLVERR responses, access rules by AxPROT, configuration
locks, the error-cause register behind the error interrupt, interrupt coalescing per completion
queue, performance counters, an IP identification register, the capability rule, and the
properties of the SystemRDL source that the RTL needs. Built (``rtl/csr/hce_csr.sv`` with ``hce_csr_rule.sv``, ``hce_csr_key.sv``,
``hce_csr_err.sv``, ``hce_csr_coal.sv``, ``hce_csr_perf.sv`` and ``hce_csr_perf_cnt.sv``; in
``rtl/csr/hce_regs.rdl`` and the generated register reference): the responses, the access
rules, CFG_LOCK, the error causes, interrupt coalescing (IRQ_COAL, COAL_CTRL), the performance
counters except BYTES[q], IP_ID, CAP_FEAT and the key range. Not built: the BYTES[q] counters
("Not built yet"); their offsets answer SLVERR. The RAS range (0x100 to 0x1FF) is specified in
:doc:`ras` and the key range (0x200 to 0x2FF) in :doc:`keys`.

Standards: AMBA AXI and ACE Protocol Specification (AXI4-Lite; AxPROT in section "Access
permissions"; RRESP and BRESP in section "Read and write response structure").

Responses
---------

An access answers SLVERR, writes nothing and reads 0 when it is:

* to an unmapped offset, a reserved offset of a range, an address above bit 11, or a queue block
  of an absent queue (ERR_CAUSE.DECODE);
* a write to a register with no writable field (VERSION, the capability registers, IP_ID,
  STATUS, CQ_TAIL, QSTATUS, the counters) (ERR_CAUSE.DECODE);
* refused by its access rule (ERR_CAUSE.PROT);
* a write refused by a configuration lock, a refused SIZE or ring-base write
  (:doc:`programming`, "Setting a queue up again"), or a key register write refused while
  KEY_STATUS.BUSY (ERR_CAUSE.LOCKED).

A read of a write-only register (the key registers, IRQ_TEST, ERRLOG_POP) answers OKAY with 0.
ERR_ADDR captures the first refused access ("Error causes"). DECERR is never returned: it is the
interconnect's answer for an address with no subordinate.

Access rules
------------

Each register has a rule for reads and one for writes (``csr_acc_e``): ANY (any AxPROT), PRIV
(AxPROT[0] = 1, privileged) or PRIV_SEC (AxPROT[0] = 1 and AxPROT[1] = 0, privileged and
secure). AxPROT[2] (instruction or data) is not checked. The rule is decoded from the address
in the cycle of the handshake with the address, so it adds no stage to the response.

=============================================================  ========  =========
Registers                                                      Reads     Writes
=============================================================  ========  =========
Key range 0x200 to 0x2FF (:doc:`keys`)                         PRIV_SEC  PRIV_SEC
CTRL, CFG_LOCK, COAL_CTRL                                      ANY       PRIV_SEC
Queue SQ_BASE_LO/HI, CQ_BASE_LO/HI, SIZE, QCTRL, SQ_HEAD,      ANY       PRIV_SEC
IRQ_COAL
RAS range: RAS_CTRL, RAS_CAUSE_EN, CORR_THRESH, SCRUB_CTRL,    ANY       PRIV_SEC
TIMEOUT_CTRL, INJ_*
IRQ_STATUS, IRQ_ENABLE, IRQ_TEST, ERR_CAUSE, ERR_CAUSE_EN,     ANY       PRIV
PERF_CTRL, RAS_CAUSE, ERRLOG_POP, ERRLOG_STATUS,
SCRUB_STATUS, QERR
Queue SQ_TAIL, CQ_HEAD (doorbells)                             ANY       ANY
Every other register (read only)                               ANY       —
=============================================================  ========  =========

So software that is not privileged and secure can ring doorbells and read status, but cannot
change a ring, a policy, a key or an injection, and cannot read any key register.

Configuration locks
-------------------

CFG_LOCK (``cfg_lock_e``): each bit is set by writing 1 and cleared only by a reset of the bus
domain; writing 0 changes nothing.

==========  ========  =======================================================================
Bit         Name      While 1
==========  ========  =======================================================================
0           QCFG      writes of SQ_BASE_LO/HI, CQ_BASE_LO/HI, SIZE, SQ_HEAD, IRQ_COAL and
                      COAL_CTRL are refused; a QCTRL write keeps HALT_ON_ERR and WEIGHT and
                      answers SLVERR if it tried to change them (ENABLE and RESTART stay
                      open, so a queue can still be stopped and restarted)
1           KEY_CSR   writes of KEY_DATA, KEY_LEN and KEY_POLICY are refused; a KEY_CMD of
                      LOAD, LOAD_LOCK or LOCK is refused with ``KEY_REF_CSR_OFF``; a ZEROIZE
                      over the CSRs stays open
2           RAS_INJ   writes of the INJ_* registers are refused
==========  ========  =======================================================================

Error causes
------------

ERR_CAUSE (``err_cause_e``, write 1 to clear; an event and a clear of one bit in the same cycle
leave it set). In every cycle in which an event sets a bit that ERR_CAUSE_EN enables,
IRQ_STATUS.ERR is set; ``irq_err_o`` is IRQ_STATUS.ERR AND IRQ_ENABLE.ERR as today.

===  ==========  ==================================================================
Bit  Name        Set by
===  ==========  ==================================================================
0    CPL         a completion record with a status other than ``ST_OK``
1    CPL_FAIL    a failed completion-record write (:doc:`programming`)
2    RAS         a RAS_CAUSE bit that RAS_CAUSE_EN enables (:doc:`ras`)
3    DECODE      an unmapped access or a write to a read-only register
4    PROT        an access refused by its access rule
5    LOCKED      a write refused by CFG_LOCK, a refused SIZE or ring-base write, or a
                 key register write refused while KEY_STATUS.BUSY
6    KEY         a key load, zeroization or lock refused (either path)
7    KEY_USE     a record with ``ST_KEY_POLICY``, ``ST_KEY_ZEROIZED`` or ``ST_ECC_KEY``
===  ==========  ==================================================================

ERR_ADDR holds the first refused access after DECODE, PROT and LOCKED were all 0: VALID (bit
31), WRITE (bit 12), AXPROT (bits 15:13) and the byte address (bits 11:0). It clears when
software clears the last of those three bits.

Interrupt coalescing
--------------------

Per completion queue, IRQ_COAL sets COUNT (bits 7:0) and TIMEOUT (bits 31:16, in ticks of
2^COAL_CTRL.PRESCALE aclk cycles). A record of a descriptor with ``FLAG_IRQ`` and ``ST_OK`` is
pending until IRQ_STATUS.CQ[q] is set; IRQ_STATUS.CQ[q] is set when:

* the pending records reach COUNT (0 and 1 both mean every record: the reset behaviour), or
* TIMEOUT is not 0 and TIMEOUT ticks have passed since the first pending record was written,
  or
* a record with a status other than ``ST_OK`` is written (errors are never coalesced).

Setting it clears the pending count and stops the timer. Bounds, each to be checked by a test:
with TIMEOUT = T > 0 a pending record sets IRQ_STATUS.CQ[q] at most (T + 1) ticks + 2 aclk cycles
after its write response (the tick phase is free-running); with COUNT = C the C-th pending
record sets it within 2 aclk cycles of the latest write response of this record and of the
records written before it (write responses may come out of order, records are reported in the
order taken: :doc:`wdma`, "Completion ordering"); no record sets it earlier than one of
the three rules allows. With TIMEOUT = 0 and C > 1 a record may stay pending until C - 1 more
arrive: that is software's choice. Coalescing never delays the record itself, CQ_TAIL or the
phase bit; only the interrupt. Cost per queue: an 8-bit count, a 16-bit timer and one tick
counter for the block.

Performance counters
--------------------

48-bit counters in aclk, saturating, read as LO (bits 31:0) and HI (bits 47:32): a read of a LO
register copies bits 47:32 of that counter into one shadow register, which every HI register
reads until the next LO read, so LO then HI gives a consistent value. PERF_CTRL.ENABLE (reset
1) lets them count; PERF_CTRL.CLEAR (write 1, one-cycle pulse) clears all of them.

==========  ===============  =====================================================================
Offset      Counter          Counts
==========  ===============  =====================================================================
0x308       STALL_DISP       aclk cycles with a checked job at the dispatcher and no core free
                             for it
0x310       PAIR_ELIG        jobs dispatched that were eligible for pairing (``OP_HASH``
                             SHA-224/256, or ``OP_CHAIN`` SHA-256 plain form; ``FLAG_NO_PAIR``
                             clear, checks passed)
0x318       PAIRED           jobs dispatched into a pair; the pairing rate is PAIRED / PAIR_ELIG
0x320       STALL_RD         aclk cycles with ARVALID high and ARREADY low
0x328       STALL_WR         aclk cycles with AWVALID high and AWREADY low, or WVALID high and
                             WREADY low
0x340+8q    JOBS[q]          completion records written for queue q (every status)
0x380+8q    BYTES[q]         source bytes (``slen``) of queue q's records with ``ST_OK``
0x3C0+8c    BUSY[c]          aclk cycles in which core c is not idle (its engine-idle level, as
                             synchronized into aclk)
==========  ===============  =====================================================================

Each counter's LO is at its offset and HI at the offset + 4. The counters of absent queues and
cores are not built and their offsets are unmapped.

IP identification and capabilities
----------------------------------

IP_ID (0x018, read only) is 0x41424845: DESIGNER 0x4142 in bits 31:16 and PRODUCT 0x4845 in
bits 15:0; VERSION keeps the register map version. CAP_FEAT (0x01C, read only) has one bit per
periphery feature: 0 SLVERR responses, 1 AxPROT rules, 2 CFG_LOCK, 3 ERR_CAUSE, 4 coalescing,
5 performance counters, 6 the RAS unit, 7 the key store's CSR path, 8 the load port.

Capability rule
  Every capability bit and field (CAP_CONFIG, CAP_ALGS, CAP_SIZES, CAP_FEAT) reads 1, or the
  configuration's size, exactly for what the build has and a top-level test runs: a bit is set in
  ``hce_csr_rdata.sv`` and the SystemRDL source in the same change that makes its feature run at
  the top level, and is cleared where a part of its feature is not built. CAP_ALGS: MODES has bit
  m for every ``mode_e`` value m of the specification's functions (SHA-224 to SHA-512/256,
  SHA3-224 to SHA3-512, SHAKE128/256, cSHAKE128/256, KMAC128/256, KMACXOF128/256); HMAC,
  DUAL_LANE, CHAIN, TREE, MULTI_PART and KEY_STORE read 1 in every shipped configuration (each
  runs in its top-level groups: ``mac`` and ``keys``, ``pairing``, ``chain``, ``tree``, ``ctx``).
  CAP_FEAT reads 0x1DF: PERF is 0 while the per-queue BYTES counters are not built. The register
  test ``tc_cap_regs.py`` (group ``cap_regs``, both configurations) reads every field and bit
  against the specification's configuration table and feature list, typed into the test, and
  checks that bits outside the fields read 0.

Planned registers
-----------------

Access: RO read only, RW read-write, W1C write 1 to clear, W1S write 1 to set, W1P write 1 for a
one-cycle pulse (reads 0). Reset values are those of every configuration; bits not listed read 0.

========  ============  =====  ======  ==========  =========================================
Offset    Register      Bits   Access  Reset       Field
========  ============  =====  ======  ==========  =========================================
0x018     IP_ID         31:0   RO      0x41424845  DESIGNER (31:16), PRODUCT (15:0)
0x01C     CAP_FEAT      8:0    RO      build       feature bits ("IP identification")
0x02C     COAL_CTRL     3:0    RW      0x8         PRESCALE: tick = 2^PRESCALE aclk cycles
0x030     ERR_CAUSE     7:0    W1C     0           cause bits (``err_cause_e``)
0x034     ERR_CAUSE_EN  7:0    RW      0xff        causes that set IRQ_STATUS.ERR
0x038     ERR_ADDR      11:0   RO      0           ADDR of the first refused access
..                      12     RO      0           WRITE
..                      15:13  RO      0           AXPROT
..                      31     RO      0           VALID
0x03C     CFG_LOCK      2:0    W1S     0           QCFG, KEY_CSR, RAS_INJ (``cfg_lock_e``)
0x300     PERF_CTRL     0      RW      1           ENABLE
..                      1      W1P     0           CLEAR
0x308+    PERF_*        31:0   RO      0           counters, LO and HI, 0x308 to 0x3DC
                                                   ("Performance counters")
========  ============  =====  ======  ==========  =========================================

Per queue (queue block offsets):

======  ========  =====  ======  =====  ======================================================
Offset  Register  Bits   Access  Reset  Field
======  ========  =====  ======  =====  ======================================================
0x34    IRQ_COAL  7:0    RW      0x1    COUNT: pending records that set IRQ_STATUS.CQ[q]
..                31:16  RW      0      TIMEOUT: ticks from the first pending record (0 off)
======  ========  =====  ======  =====  ======================================================

Offsets 0x040 to 0x0FC, 0x304, 0x334, 0x33C, 0x3E0 to 0x3FC and queue offsets 0x38 to 0x3C
are reserved (SLVERR).

As built
--------

* The access rule is decoded combinationally from the registered address of the write being
  performed (or of the read being answered), so it adds no cycle to the responses
  (``hce_csr_rule``). A write that is refused writes nothing; a refused read returns 0.
* ERR_CAUSE.CPL and KEY_USE are set when a record with such a status has been written (the
  completion writer's report of a write that answered OKAY, through the queue manager's
  record report ``qmgr_rec_evt_t.sts_err`` and ``sts_key``), CPL_FAIL when a record's write
  answers with an error (a record whose write failed sets CPL_FAIL only), from the queue
  manager's failure report (``cpl_csr_fail_valid``, one cycle after the completion writer's
  report), the one event that also sets QERR.CPL_FAIL and CPL_FAIL_IDX and logs the failure;
  ERR_CAUSE.RAS by the RAS unit's ``ras_irq_err_o`` pulse (``ras_err_i``: a RAS_CAUSE bit
  that RAS_CAUSE_EN enables). An enabled event sets IRQ_STATUS.ERR through the IRQ_TEST set path of the
  queue manager, one cycle after the event.
* Interrupt coalescing (``hce_csr_coal``). The queue manager does not set IRQ_STATUS.CQ
  itself: it reports each written record to the CSR block (``qmgr_rec_evt_t`` in
  ``qmgr_glb_sts_t``: written, FLAG_IRQ with ``ST_OK``, another status; one record per cycle,
  in the cycle of the completion writer's report) and sets IRQ_STATUS.CQ[q] from the CSR
  block's set pulse (``csr_ctrl_t.irq_cq_set``), which is combinational from the report: the
  count compare is between registers, so only an AND and an OR follow the report, and the bit
  is set at the edge after the writer's report; the pin follows
  one cycle later. The writer's report is valid in the cycle after the record's B handshake
  (:doc:`wdma`, "Latency and throughput": the write DMA matches the B in its handshake cycle
  and its done FIFO holds the done at that edge; the writer adds no register), so IRQ_STATUS.CQ
  is set, for the C-th record or an error record, at the clock edge after the one that takes
  the B, and ``irq_cq_o`` rises at the edge after that: within the 2 cycles of the bounds above
  and the pin's one. Records are reported one per cycle in record order:
  a record whose write response came before an older record's is reported in the cycles after
  that older record's report, one record per cycle (README, "Known issues"). IRQ_STATUS.ERR is
  set by the queue manager. The tick is a
  free-running 15-bit divider compared with 2^PRESCALE - 1 and registered. The timer of a
  queue restarts at its first pending record and counts ticks; the bit is set at the tick
  that finds the timer at TIMEOUT or more, that is on the (TIMEOUT + 1)-th tick after the
  record: at least TIMEOUT whole ticks and at most TIMEOUT + 1 ticks after it, plus the cycle
  of the tick register and IRQ_STATUS. The pending count saturates at 255. A change of
  COUNT or TIMEOUT applies from the next record or tick. Cost per queue: an 8-bit count, a
  16-bit timer, IRQ_COAL (24 bits) and a set flop; for the block a 15-bit divider, PRESCALE
  and the tick flop.
* Performance counters (``hce_csr_perf``, one ``hce_csr_perf_cnt`` each): every event is
  registered once in the counter unit, then counted, so a counter moves two cycles after its
  event. A counter is 48 bits, incremented by 0, 1 or 2 through parallel-prefix
  incrementers (the +2 sum increments bits 47:1), and saturates. PERF_CTRL.CLEAR is a
  registered pulse one cycle after the write and wins over an event in its cycle. The events:
  STALL_DISP is a cycle in which the dispatcher holds a checked job (its input register or
  its window) and no issue finishes; this also counts the cycles a lone dual-lane job waits
  for a partner and the cycles a job waits behind an older job of its queue or a fence, not
  only the cycles without a free core. PAIR_ELIG and PAIRED count at the end of an issue: a
  pair adds 2 to both; a whole-core or lane job that was eligible adds 1 to PAIR_ELIG only (a
  lane job that joins a running lane is not counted in PAIRED). STALL_RD and STALL_WR come from the
  AXI4 manager ports at the top level. JOBS[q] counts the queue manager's record reports (every
  status, a failed record write included). BUSY[c] is the engine bridge's synchronized idle
  level inverted; it is ignored for the first three cycles after a reset of the bus domain,
  while the synchronizer (reset value: not idle) fills. In Datacenter-RoT the unit holds 17
  counters (816 bits) and a 16-bit shadow; in Secure-boot 8.
* BYTES[q] is not built: a record does not carry the descriptor's ``slen`` back from the
  dispatcher's retire path, so the count has no source at the record. Its offsets 0x380 to
  0x3BC answer SLVERR, and CAP_FEAT.PERF reads 0 until it is built.
* IRQ_TEST is described in the SystemRDL source with one single-pulse field per bit (CQ0 to
  CQ7, ERR): the compiler accepts ``singlepulse`` only on one-bit fields. KEY_CMD's fields are
  plain write-only fields.
* CAP_FEAT reads 0x1DF: SLVERR, AxPROT, CFG_LOCK, ERR_CAUSE, coalescing, the RAS unit, the
  key CSR path and the load port. CAP_FEAT.PERF reads 0: BYTES[q] is not built. CAP_ALGS.HMAC
  and KEY_STORE read 1 (HMAC and KMAC run at the top level).
* The SystemRDL source describes the RTL: IRQ_STATUS.CQ and .ERR ``sw = rw; onwrite = woclr;
  hwset`` with a hardware read, whose value drives the interrupt outputs; IRQ_TEST single-pulse
  fields that set IRQ_STATUS and read 0; IRQ_STATUS.ERR set also by the RAS unit and every
  enabled ERR_CAUSE bit; SLVERR for unmapped addresses; SIZE writes while busy refused with
  SLVERR (programming model, "Setting a queue up again"); no descriptor handed on while
  written plus reserved completion slots reach 2^CQ_LOG2 - 1 (programming model, "Completion
  ring slots"); CAP_ALGS.HMAC, DUAL_LANE, CHAIN, TREE and MULTI_PART 1. ``make lint``
  (``lint-regs``) regenerates ``sw/hce_regs.h`` and ``doc/registers/registers.rst`` into
  ``build/regs`` and fails on a difference.

Verification plan and status
----------------------------

Every case below runs in ``make test`` (seed 1, Secure-boot) with the checkers
``hce_csr_chk``, ``hce_top_port_chk`` (SLVERR allowed, a refused read returns 0),
``hce_csr_coal_chk`` and ``hce_csr_perf_chk`` bound (the last two register their inputs once
and check the registered copies), and passes. ``make lint`` (``lint-regs``) compares the generated register
header and reference with the SystemRDL source. ``make test-full`` has not been run on this
design.

* ``csr_access`` (``HceCsrAccessTest``): every register class under all eight AxPROT values,
  unmapped offsets in every range and of an absent queue, writes to read-only registers,
  ERR_CAUSE, ERR_CAUSE_EN and ERR_ADDR, IP_ID, CAP_FEAT, CFG_LOCK.QCFG and its reset, and the
  rules of COAL_CTRL, IRQ_COAL and PERF_CTRL with their CFG_LOCK.QCFG refusals.
* ``basic`` (``tc_csr_map.py``: every register of the SystemRDL source out of reset, read-only
  and unmapped addresses answering SLVERR), ``csr_strobes`` (``HceCsrStrobesTest``),
  ``cap_regs`` (``HceCapRegsTest``) and ``keys`` (the key range, CFG_LOCK.KEY_CSR).
* ``csr_coal`` (``HceCsrCoalTest``): one job at a time on queue 0, each rise of
  ``irq_cq_o[0]`` against the last B handshake before it plus the cycle to the writer's
  report and the pin's flop: COUNT 1 and 0, COUNT C from the seed, TIMEOUT T with PRESCALE
  from the seed, a second record that does not restart the timer, an error record that sets
  the bit at once and clears the pending count. ``indep_coal`` (``HceIndepCoalTest``, written from
  this specification) checks the count, time-out and error bounds from the write response,
  2 cycles plus the pin's flop, at both configurations.
* ``csr_perf`` (``HceCsrPerfTest``: random traffic on every queue under backpressure, JOBS[q]
  against the records of each queue, PAIR_ELIG against the jobs the queue model finds
  eligible, PAIRED, the stall and BUSY counters bounded by the traffic's cycles, a pair of two
  SHA-256 jobs, CLEAR, ENABLE = 0, BYTES[q] answering SLVERR; ``HceCsrPerfClearTest``: CLEAR in
  a cycle where a counter counts).
* ``errors``, ``control`` and ``mac``: records with error statuses and FLAG_IRQ, IRQ_STATUS
  checked by the driver model.

Not covered: the HI shadow with non-zero high bits and counter saturation (2^32 events are
out of a simulation's reach); STALL_DISP and BUSY are checked by bounds only, not by exact
counts (the model does not time the dispatcher or the cores).

Not built yet
-------------

* The BYTES[q] performance counters (see "As built").
