Queue manager (hce_qmgr)
========================

The queue manager owns the submission and completion rings of ``NumQueues`` queues (1 to 8;
8 in Datacenter-RoT, 2 in Secure-boot). It fetches descriptors through read DMA client 0 into a
SECDED prefetch buffer, hands them to the dispatcher as jobs, turns the dispatcher's
completions into completion ring records written by the completion writer, and keeps the
interrupt status. It runs on ``aclk`` (500 MHz). Configuration registers live in the CSR block
(:doc:`csr`); the queue manager holds the hardware-updated state (SQ_HEAD, CQ_TAIL, QSTATUS,
IRQ_STATUS).

Files: ``rtl/qmgr/hce_qmgr.sv`` (top, interrupt status), ``hce_qmgr_queue.sv`` (one per queue),
``hce_qmgr_fetch.sv`` (prefetch engine), ``hce_qmgr_disp.sv`` (weighted round robin, prefetch
buffer, job FIFO), ``hce_qmgr_cpl.sv`` (completion path). File list ``rtl/qmgr/qmgr.f``; it
needs ``rtl/pkg/hce_pkg.sv``, the common cells and ``rtl/csr/hce_csr_pkg.sv`` first.
Checkers: ``dv/assert/hce_qmgr_chk.sv``, bound by ``dv/assert/hce_qmgr_bind.sv``.

Parameters
----------

``NumQueues`` (1 to 8), ``DataWidth`` (64 or 128, the read DMA stream width) and
``PrefetchDepth`` (4; checked at elaboration). Internal constants: job window per queue
``JobWindow`` = 16, job FIFO depth 2, records awaiting their write 4, fetch commands tracked
``4 * NumQueues``.

Interfaces
----------

* CSR block: ``csr_qmgr_ctrl_i`` (global enable, SQ_HEAD write value, IRQ_ENABLE, IRQ_STATUS
  write-1-to-clear and IRQ_TEST pulses), ``csr_qmgr_cfg_i[q]`` (ring bases, sizes, enable,
  HALT_ON_ERR, weight, SQ_TAIL, CQ_HEAD), ``csr_qmgr_cmd_i[q]`` (RESTART and SQ_HEAD write
  pulses); back ``qmgr_csr_sts_o[q]`` (SQ_HEAD, CQ_TAIL, HALTED, BUSY, LAST_ERR) and
  ``qmgr_csr_glb_o`` (IRQ_STATUS). Types in ``rtl/csr/hce_csr_pkg.sv``.
* Read DMA client 0: ``rdma_cmd_*`` (``rd_cmd_t``, client 0, last = 1) and the packed stream
  ``rdma_valid_i`` ... ``rdma_status_i``. The stream is always accepted (``rdma_ready_o`` = 1).
* Dispatcher: ``job_valid_o``/``job_ready_i``/``job_o`` (``job_t``) and the completion inputs
  ``cpl_*``.
* Completion writer: ``cplw_valid_o``/``cplw_ready_i`` with ``cplw_addr_o``, ``cplw_cpl_o``
  (``cpl_t``) and ``cplw_queue_o``; its reports ``cplw_done_*`` (always accepted).
* RAS: ``ras_inj_single_i``/``ras_inj_double_i`` (prefetch buffer injection),
  ``ras_corr_o``/``ras_uncorr_o`` (one pulse per buffer read that corrected, or could not
  correct, a bank).
* ``irq_cq_o[q]`` = IRQ_STATUS.CQ[q] and IRQ_ENABLE.CQ[q]; ``irq_err_o`` likewise; ``idle_o``.

Per-queue state
---------------

Each ``hce_qmgr_queue`` holds:

* ``sq_head`` (SQ_HEAD, the first descriptor not handed to the dispatcher) and ``sq_fetch``
  (the next descriptor to fetch). SQ_TAIL, CQ_HEAD and the stored SQ_HEAD are used modulo the
  ring size (log2 from SIZE), so software may store any value.
* The number of fetch commands in flight (at most 4) and a drain flag.
* Four prefetch slots: a ready bit and a 2-bit read error code each, and two slot counters
  modulo 4, ``land_slot`` (the next slot a returning descriptor fills) and ``head_slot`` (the
  slot of SQ_HEAD). Because descriptors land and leave in ring order, the slot of a descriptor
  is its position modulo 4 in that order; no allocator is needed.
* The job window: a pending bit and the descriptor's FLAG_IRQ for each of the last
  ``JobWindow`` ring positions handed on, the oldest pending position and a count. At most
  ``min(JobWindow, ring entries)`` jobs of a queue are outstanding, so the low four bits of
  ``sq_index`` identify a job uniquely; the completion looks up FLAG_IRQ there (the
  dispatcher's completion does not carry the flags).
* ``cq_alloc`` (the next completion slot given to a record), CQ_TAIL (the next slot to be
  written, advanced by the writer's report), the phase bit of ``cq_alloc`` (1 after reset,
  flipped when ``cq_alloc`` wraps), HALTED and LAST_ERR.

QSTATUS.BUSY is set while descriptors are fetched or buffered, fetch commands are in flight,
jobs are outstanding, or records are allocated and not yet written.

Doorbell handling and the prefetch engine
-----------------------------------------

SQ_TAIL is a plain register: each queue compares it with its fetch pointer every cycle. The
fetch count is registered from the queue's state:
``min(tail - fetch, 4 - (fetch - head), entries up to the ring wrap)`` (all modulo the ring
size), forced to 0 while the queue is disabled, halted or draining, while CTRL.ENABLE is 0,
and in the cycle after the queue issued a command (the registered count would be stale).

``hce_qmgr_fetch`` picks a queue with a non-zero count by round robin (``hce_arb_rr``), pushes
the queue number into the tracking FIFO and advances the queue's fetch pointer. The next stage
adds ``sq_base + 64 * index`` (a registered stage so that the 64-bit add has a cycle of its own)
and loads the command register: one ``rd_cmd_t`` of 64 to 256 bytes for up to 4 descriptors
contiguous in the ring. Doorbell to command valid is 3 cycles.

Responses return in command order. Every beat is written straight into the prefetch buffer:
bank ``beat`` (one bank per beat of a 64-byte descriptor: 4 banks of 128 bits or 8 of 64 bits)
at address ``queue * 4 + land_slot``. The last beat of a descriptor sets the slot's ready bit
and records the first read error of its beats (poison with ST_RD_SLVERR, ST_RD_DECERR, or any
other cause such as ST_ECC_RDBUF); the stream's last flag ends the command and pops the
tracking FIFO. Returns for a queue that is stopped or draining are dropped.

Weighted round robin and dispatch
---------------------------------

A queue requests dispatch while the slot of SQ_HEAD is ready, the queue is enabled and not
halted, and its job window has room. ``hce_arb_wrr`` grants one queue (weights from
CTRL.WEIGHT, 0 counting as 1); the read is issued only while the two pipeline stages and the
two-entry job FIFO together hold fewer than 2 jobs, so the FIFO never overflows. The read
issue is the hand-over point: SQ_HEAD advances, the slot is freed and the job's window bit is
set in that cycle. Two cycles later the banks deliver the corrected descriptor; the job is
``{desc, queue, sq_index, status}`` with status ST_DESC_SLVERR, ST_DESC_DECERR or ST_ECC_RDBUF
from the slot's read error, else ST_ECC_DESC if any bank reported an uncorrectable error, else
ST_OK. Such jobs are dispatched like any other, so each gets a completion. Jobs of one queue
leave in SQ_HEAD order; jobs of different queues interleave as the arbiter grants. Last
descriptor beat to job valid is 4 cycles; sustained dispatch is 2 jobs per 4 cycles.

SECDED prefetch buffer
----------------------

``BANKS`` instances of ``hce_secded_ram`` (two-port, depth ``4 * NumQueues``), written by the
fetch engine and read by the dispatch stage in the same cycle when they address different
slots (a slot is never written and read at once: it is read only when ready, written only
when not). Injection inputs go to every bank, so an injected write corrupts every beat of the
descriptor landing then; ``ras_corr_o``/``ras_uncorr_o`` are the OR of the banks.

Completion path and ordering
----------------------------

Completions pass an input register slice (``hce_reg_slice``: ``cpl_ready_o`` is registered).
The slot stage takes the queue's ``cq_alloc`` unless the ring is full
(``(cq_alloc + 1) mod size == CQ_HEAD``) or the records-awaiting-write FIFO is full; a waiting
completion holds every completion behind it (completions of other queues included) until
software advances CQ_HEAD. The stage clears the job's window bit, reads its FLAG_IRQ, sets
HALTED and LAST_ERR on an error status, and pushes ``{irq, err}`` into the awaiting FIFO. The
address stage computes ``cq_base + 16 * slot`` and loads the output register. Records leave in
the order completions arrive, whatever their queue or order within a queue; software matches
them by tag and sq_index. Completion valid to record valid is 3 cycles.

The completion writer reports records in record order. On each report CQ_TAIL of the queue it
names advances, IRQ_STATUS.CQ[q] is set if the descriptor had FLAG_IRQ or a status other than
ST_OK, and IRQ_STATUS.ERR is set if the status was not ST_OK. A failed record write
(a write status other than ST_OK) also sets both bits, LAST_ERR, and HALTED when HALT_ON_ERR
is set; CQ_TAIL still advances.

Halt, disable and restart
-------------------------

A completion with a status other than ST_OK on a queue with HALT_ON_ERR = 1 sets HALTED in
the cycle it takes its completion slot. While a queue is halted or disabled (CTRL.ENABLE = 0)
it fetches and dispatches nothing, its slots are cleared, its fetch pointer follows SQ_HEAD
and its landing slot follows the head slot; fetch commands already in flight are counted and
their data dropped (the drain flag holds new fetches back until they have all returned). Jobs
already handed on complete normally. SQ_HEAD therefore always names the first descriptor not
handed to the dispatcher. RESTART clears HALTED (an error in the same cycle wins) and fetching
resumes at SQ_HEAD. SQ_HEAD is loaded from software only while the queue is disabled and no
job of the queue is outstanding.

Interrupts
----------

IRQ_STATUS (8 queue bits and the error bit) is set by the writer's reports and by IRQ_TEST
writes and cleared by IRQ_STATUS writes of 1; a set and a clear in the same cycle leave the bit
set. Bits of absent queues read 0. The outputs are the AND of the status and enable flops.

Timing
------

Every stage is bounded by registers: fetch count (registered), arbitration plus one-hot
multiplexing into the address stage, the 64-bit address add into the command register;
arbitration plus slot multiplexing into the RAM read address; the completion slot check
(16-bit increment and compare) into the address stage and the 64-bit add into the output
register. No loop searches a RAM, and no divide or modulo operator is used.

Known limitations
-----------------

* A full completion ring of one queue stalls completions of all queues behind it.
* The completion ring position (CQ_TAIL and the phase) survives a queue's disable and set-up;
  software reads CQ_TAIL and keeps its own phase.
* ``rdma_keep_i`` is not used by the logic (whole descriptors are implied); the checker
  asserts full beats.
* Not synthesized or timed yet.
