CSR block (hce_csr)
===================

``hce_csr`` is the AXI4-Lite 32-bit subordinate that decodes the register map (see
:doc:`registers/registers`, generated from ``rtl/csr/hce_regs.rdl``), holds the
software-written configuration and turns command writes into one-cycle pulses for the queue
manager (:doc:`qmgr`). It is hand-written; the SystemRDL source describes the same map for the
C header (``sw/hce_regs.h``) and the reference table.

Files: ``rtl/csr/hce_csr_pkg.sv`` (the interface structs to the queue manager) and
``rtl/csr/hce_csr.sv``; file list ``rtl/csr/csr.f``. Checker: ``dv/assert/hce_csr_chk.sv``,
bound by ``dv/assert/hce_qmgr_bind.sv``.

Parameters
----------

``NumQueues`` (1 to 8), ``NumCores`` (1 to 4), ``NumCtx`` (1 to 64), ``NumKeys`` (1 to 16),
``DataWidth`` (64 or 128), ``RdOutstanding`` (1 to 16), ``WrOutstanding`` (1 to 8),
``TreeStackDepth`` (1 to 65535) give the capability registers; ``AddrWidth`` (12 to 32) the
address width. All are checked at elaboration. The SystemRDL source carries the
Datacenter-RoT values as the reset values of CAP_CONFIG and CAP_SIZES.

Decoding
--------

Bits [11:10] of the byte address select the global block (0) or the queue blocks (1); bits
[9:6] select the queue and [5:2] the register. Address bits above bit 11, the reserved RAS and
key-store ranges (0x100 to 0x2FF), queue blocks of absent queues and unlisted offsets read 0
and ignore writes. Every response is OKAY. AxPROT is accepted and not checked. WSTRB applies
byte by byte: a read-write register keeps the bytes whose strobe is 0; a write-1 field
(IRQ_STATUS clear, IRQ_TEST set, ABORT, RESTART) sees 0 in a byte whose strobe is 0.

Registers and side effects
--------------------------

* Read-write storage: CTRL.ENABLE, IRQ_ENABLE, and per queue SQ_BASE (bits [63:6]), CQ_BASE
  (bits [63:4]), SIZE, CTRL (ENABLE, HALT_ON_ERR, WEIGHT), SQ_TAIL, CQ_HEAD. The low address
  bits below the ring alignment read 0.
* Pulses, one cycle, the cycle after the write: CTRL.ABORT (``csr_abort_o``), queue
  CTRL.RESTART, an SQ_HEAD write while that queue's CTRL.ENABLE is 0 (with the merged value),
  IRQ_STATUS write-1-to-clear and IRQ_TEST write-1-to-set masks. They read 0.
* Read from the queue manager: SQ_HEAD, CQ_TAIL, QSTATUS, IRQ_STATUS, STATUS.HALTED; from the
  top level: STATUS.IDLE (``idle_i``).
* Constants: VERSION (1.0.0), CAP_CONFIG, CAP_ALGS (modes 0-5 and 8-19, bits 24-29), CAP_SIZES.

Every side effect happens once per transaction: a write is performed in one cycle, and reads
have no side effects.

AXI4-Lite timing
----------------

AW and W are accepted independently into one holding register each (``awready``/``wready``
are high while the register is empty); the write is performed in the cycle in which both are
held and no B response is pending, and B is valid from the next cycle. So AW before W, W before
AW and both together all complete: with a ready manager a write takes 2 cycles from the later
of AW and W to B valid. A new AW or W is accepted once the previous write has been performed.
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
``csr_queue_cfg_t`` per queue (levels) and ``csr_queue_cmd_t`` per queue (pulses) go to
``hce_qmgr``; ``qmgr_queue_sts_t`` per queue and ``qmgr_glb_sts_t`` come back. Configuration
changes reach the queue manager one cycle after the write; command pulses two cycles after the
write's W and AW are held.

Known limitations
-----------------

* No access control by AxPROT.
* The capability values in the SystemRDL source are those of Datacenter-RoT; a Secure-boot
  build reads its own parameters.
