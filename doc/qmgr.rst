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
Checkers: ``dv/assert/hce_qmgr_chk.sv`` (bound to ``hce_qmgr``) and
``dv/assert/hce_qmgr_queue_chk.sv`` (bound to every ``hce_qmgr_queue``), both by
``dv/assert/hce_qmgr_bind.sv``; see "Checkers" below.

Parameters
----------

``NumQueues`` (1 to 8), ``DataWidth`` (64 or 128, the read DMA stream width),
``PrefetchDepth`` (4) and ``PrefetchReads`` (prefetch buffer reads per descriptor: 1, 2, 4 or
8, at most the descriptor's beats; 1 in Datacenter-RoT, 4 in Secure-boot, set by ``hce_top``
from the bus width), each checked at elaboration. Internal constants: job window per queue
``JobWindow`` = 16, job FIFO depth 2, records awaiting their write 8 (the completion writer's
depth), fetch commands tracked ``4 * NumQueues``.

Interfaces
----------

* CSR block: ``csr_qmgr_ctrl_i`` (global enable, SQ_HEAD write value, IRQ_ENABLE, IRQ_STATUS
  write-1-to-clear and IRQ_TEST pulses), ``csr_qmgr_cfg_i[q]`` (ring bases, sizes, enable,
  HALT_ON_ERR, weight, SQ_TAIL, CQ_HEAD), ``csr_qmgr_cmd_i[q]`` (RESTART and SQ_HEAD write
  pulses and the completion ring reset of a SIZE write); back ``qmgr_csr_sts_o[q]``
  (SQ_HEAD, CQ_TAIL, HALTED, BUSY, LAST_ERR) and
  ``qmgr_csr_glb_o`` (IRQ_STATUS). Types in ``rtl/csr/hce_csr_pkg.sv``.
* Read DMA client 0: ``rdma_cmd_*`` (``rd_cmd_t``, client 0, last = 1) and the packed stream
  ``rdma_valid_i`` ... ``rdma_status_i``. The stream is always accepted (``rdma_ready_o`` = 1).
* Dispatcher: ``job_valid_o``/``job_ready_i``/``job_o`` (``job_t``), the completion inputs
  ``cpl_*``, the early error strobes ``err_strobe_i[q]`` (one-cycle pulses: an engine or read
  error of a job of queue q decided by a core's retire path in that cycle, from ``hce_top``;
  "Halt, disable and restart"), and ``qmgr_disp_more_o``: registered, 1 while any enabled, not halted queue (with
  CTRL.ENABLE set) holds a submitted descriptor not yet handed on (SQ_TAIL and SQ_HEAD differ
  within the ring) and has a completion slot to reserve; the dispatcher's pairing wait reads
  it.
* Key store: ``key_acc_ready_i`` (registered in the key store): a completion may be accepted
  ("Completion path and ordering").
* Completion writer: ``cplw_valid_o``/``cplw_ready_i`` with ``cplw_addr_o``, ``cplw_cpl_o``
  (``cpl_t``) and ``cplw_queue_o``; its reports ``cplw_done_*`` (always accepted).
* RAS: the INJ_PREFETCH command (``ras_inj_wr_i``/``ras_inj_wmask_i``,
  ``ras_inj_rd_i``/``ras_inj_rmask_i``, ``ras_inj_done_o``), the prefetch buffer's event
  (``ras_ev_valid_o``/``ras_ev_o``: one per dispatch read that corrected or could not correct
  any bank, with the job's queue and ``sq_index``, the bank word in bits 11:0 and the first
  failing bank in bits 15:12), and ``ras_irq_err_i`` (a pulse from the RAS unit that sets
  IRQ_STATUS.ERR).
* ``irq_cq_o[q]`` = IRQ_STATUS.CQ[q] and IRQ_ENABLE.CQ[q], registered; ``irq_err_o``
  likewise; ``idle_o``.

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
* ``cq_resv`` (the next completion slot to reserve, advanced when a descriptor is handed on),
  ``cq_alloc`` (the next completion slot given to a record), CQ_TAIL (the next slot to be
  written, advanced by the writer's report), the phase bit of ``cq_alloc`` (1 after reset,
  flipped when ``cq_alloc`` wraps), the registered no-room flag, HALTED and LAST_ERR. In ring
  order CQ_HEAD <= CQ_TAIL <= ``cq_alloc`` <= ``cq_resv``: slots written and not consumed,
  slots given to records not yet written, slots reserved by jobs in flight. Both completion pointers are used
  modulo the completion ring size, so a record is never addressed outside the ring whatever
  SIZE holds. A SIZE write while the queue is disabled and not busy restarts the completion
  ring (``cq_resv``, ``cq_alloc`` and CQ_TAIL to 0, phase to 1): software sets a queue up
  again without a block reset. A SIZE write while the queue is enabled or busy is refused by
  the CSR block (SLVERR, the register keeps its value) and does not restart it.

QSTATUS.BUSY is set while descriptors are fetched or buffered, fetch commands are in flight,
jobs are outstanding, or completion slots are reserved or allocated and not yet written.

Completion slot reservation
---------------------------

A descriptor is handed on only with a completion slot reserved for its record (programming
guide, "Completion ring slots"). The slots written and not consumed plus those reserved are
``(cq_resv - CQ_HEAD) mod size``; the queue's dispatch request is low while that count is
``size - 1``. The no-room flag is a register, so the weighted round-robin arbiter sees a flop:
both candidates for the next cycle, ``(cq_resv + 1) mod size == CQ_HEAD`` (no dispatch in this
cycle) and ``(cq_resv + 2) mod size == CQ_HEAD`` (one dispatch), are computed from registers in
parallel and the dispatch selects one (two 16-bit increments and compares per queue). The flag
uses the CQ_HEAD of the cycle before: CQ_HEAD only moves forward (software consumes records),
so a stale CQ_HEAD can only withhold a dispatch for one cycle, never allow one too many. A ring
of one entry (CQ_LOG2 = 0, the reset value) compares 0 with 0 in both candidates and never
has room: its queue hands on nothing and stops alone. Because every record has its slot when
its completion arrives, the completion path no longer waits for software: a queue whose
completion ring is not drained stops handing on and holds no other queue's completion.

Doorbell handling and the prefetch engine
-----------------------------------------

SQ_TAIL is a plain register: each queue compares it with its fetch pointer every cycle. The
fetch count is registered from the queue's state:
``min(tail - fetch, 4 - (fetch - head), entries up to the ring wrap)`` (all modulo the ring
size), forced to 0 while the queue is disabled, halted or draining, while CTRL.ENABLE is 0,
and in the cycle after the queue issued a command (the registered count would be stale).

``hce_qmgr_fetch`` picks a queue with a non-zero count by round robin (``hce_arb_rr``), pushes
the queue number into the tracking FIFO, advances the queue's fetch pointer and loads the
command register: one ``rd_cmd_t`` of 64 to 256 bytes for up to 4 descriptors contiguous in
the ring, naming its queue and first ring index as its job (``rd_cmd_t.job``) for the read
DMA's error events. The address ``sq_base + 64 * index`` of every queue is computed from registers (the
CSR base and the queue's fetch pointer) in parallel with the arbitration, so the grant only
selects a finished address (``hce_qmgr_ring_addr``, "Timing" below). SQ_TAIL register to command valid is 2 cycles (count register,
command register); the AXI4-Lite W handshake of the doorbell to the SQ_TAIL register is 1
more.

Responses return in command order. Every beat is written straight into the prefetch buffer:
bank ``beat`` (one bank per beat of a 64-byte descriptor: 4 banks of 128 bits or 8 of 64 bits)
at address ``queue * 4 + land_slot``. The last beat of a descriptor sets the slot's ready bit
and records the first read error of its beats as the slot's landing code (``hce_pkg::qm_land_e``:
poison with ST_RD_SLVERR, ST_RD_DECERR, ST_RD_TIMEOUT, or any other cause such as
ST_ECC_RDBUF); the stream's last flag ends the command and pops the
tracking FIFO. Returns for a queue that is stopped or draining are dropped.

Weighted round robin and dispatch
---------------------------------

A queue requests dispatch while the slot of SQ_HEAD is ready, the queue is enabled and not
halted, and its job window has room. ``hce_arb_wrr`` grants one queue (weights from
CTRL.WEIGHT, 0 counting as 1); the read is issued only while the two pipeline stages and the
two-entry job FIFO together hold fewer than 2 jobs, so the FIFO never overflows. The read
issue is the hand-over point: SQ_HEAD advances, the slot is freed and the job's window bit is
set in that cycle. ``PrefetchReads + 1`` cycles later (2 in Datacenter-RoT, 5 in Secure-boot)
the buffer has delivered the corrected descriptor and the job is offered at once (the job FIFO falls through while empty; a job the dispatcher does not take
in that cycle waits in the FIFO, with valid and payload held); the job is
``{desc, queue, sq_index, status}`` with status ST_DESC_SLVERR, ST_DESC_DECERR,
ST_DESC_TIMEOUT or ST_ECC_RDBUF from the slot's landing code, else ST_ECC_DESC if any bank reported an uncorrectable error, else
ST_OK. Such jobs are dispatched like any other, so each gets a completion. Jobs of one queue
leave in SQ_HEAD order; jobs of different queues interleave as the arbiter grants. Last
descriptor beat to job valid is ``2 + PrefetchReads`` cycles (3 or 6); sustained dispatch is 2
jobs per 3 cycles with one read per descriptor, else one job per ``PrefetchReads`` cycles.
CTRL.WEIGHT may be written while its queue runs: the arbiter counts the next hand-over against
the new weight, with the descriptors the queue has already taken in its present turn (common
cells, "hce_arb_prio, hce_arb_rr, hce_arb_wrr"). Run: group ``queue_weight``
(``HceQueueWeightTest``).

Held queues
  Two kinds of waiting job are held here, before the hand-over, so that the dispatcher's
  window of four jobs only holds jobs that can run and one waiting queue cannot fill it and
  stop every queue:

  * FENCE: ``FLAG_FENCE`` of every buffered descriptor is kept in one flop per buffer slot,
    written with the descriptor's first beat (byte 2). A queue whose SQ_HEAD descriptor has
    the bit does not request while its job window is not empty (jobs handed on and not
    completed). The window count falls one job per cycle behind the completions, so a fenced
    descriptor may wait a few cycles longer than its last earlier completion; it reaches the
    dispatcher with no job of its queue in flight, and the dispatcher's own fence rule then
    lets it go at once. The bit is not SECDED-protected (a flip only delays or hastens one
    fence by the dispatcher's own rule, which still holds).
  * Context hold: the dispatcher's registered hold level per queue (``ctx_hold_o``, set while
    the queue's oldest window job is a part that waits for its context slot) masks the
    queue's request. Jobs already in the read pipeline, the job FIFO and the dispatcher's
    input register (up to five), and at Datacenter-RoT its input stage (two more), still
    arrive behind it.

  Both mask the queue's own dispatch request in ``hce_qmgr_queue`` (the head's fence bit comes
  from ``hce_qmgr_disp`` through a 4:1 multiplexer on SQ_HEAD's slot index, from registers),
  so the arbiter still grants whenever a request stands. Run: group ``queue_hold``
  (``HceQueueHoldTest``).

SECDED prefetch buffer
----------------------

``BANKS / PrefetchReads`` instances of ``hce_secded_ram`` (two-port, one beat wide, depth
``4 * NumQueues * PrefetchReads``): beat ``b`` of the descriptor in slot ``s`` is word
``s * PrefetchReads + b / (BANKS / PrefetchReads)`` of RAM ``b mod (BANKS / PrefetchReads)``.
Datacenter-RoT: four RAMs of 32 words, one beat each, read together once per descriptor;
Secure-boot: two RAMs of 32 words, read together four times (words 0 to 3 of the slot, in
consecutive cycles). The grant issues word 0; the slot and the job's fields are held in the
sequence registers for the later reads, and the words before the last wait with their error
flags in collect registers until the last word leaves the RAMs. The RAMs are written by the
fetch engine and read by the dispatch stage in the same cycle when they address different
slots: a slot is read only when ready and written only when not; with several reads per
descriptor the slot is freed at the grant, three cycles before its last read, and a new
landing into it needs a new fetch command and its read data, at least ten cycles after the
grant (fetch count and command registers, the read DMA's AR and R paths). The injection command
goes to every RAM: a write injection stays armed until the last beat of a landing is written,
so it flips the same bits in every beat of one descriptor; a read injection stays armed until
the last read of a dispatch, so it flips every beat read out for one job. An uncorrectable
word in any beat makes the job ``ST_ECC_DESC``. A job with any error status goes out with its
descriptor as read, not zeroed, so that the dispatcher's check of the fields does not wait for
the error flags; the dispatcher keeps only such a job's identity and status (no field used, tag
and opcode 0 in the record), and its FLAG_IRQ is returned to the queue as 0. One RAS event per
descriptor read out (all of its reads together) and one per scrubbed slot; the address is the
slot with the first failing beat in bits 15:12. The scrubber walks the slots
(``4 * NumQueues``); a visit to a landed slot reads its ``PrefetchReads`` words one at a time,
each in a cycle with no dispatch read and with no other scrub read in flight, so the scrubber
never delays a descriptor. The words are kept as read (the write-back register holds a whole
slot) with their error flags; with the last word the slot's result is reported, and a slot with
a corrected beat and no uncorrectable one is written back word by word in cycles with no
landing write. The write-back is dropped when the slot is read out or landed between the
visit's first read and the write-back's last word. In Secure-boot a visit takes 4 reads three
cycles apart and up to 4 write-back cycles before the INTERVAL wait.

Sizing
------

What each storage structure of more than about 256 flops must cover, from the specification's
figures, and the depth that follows (``make synth-bus`` measures the result, README's
measured results):

* Prefetch buffer: the specification's 4 descriptors per queue, 64 bytes each: 2 KiB in
  Datacenter-RoT (8 queues), 512 bytes in Secure-boot (2 queues), plus SECDED check bits. Its
  read port must keep up with the landing rate, one 64-byte descriptor per 4 cycles on the
  128-bit bus and per 8 on the 64-bit bus, and its read latency enters the specification's
  64-byte latency (320 ``aclk`` cycles, Datacenter-RoT, 320 measured: no room for another
  cycle). Datacenter-RoT: one read per descriptor, four RAMs of 32 x 137 bits (macros, 12
  ``fakeregfile_32x46`` tiles). Secure-boot: four reads per descriptor from two RAMs of
  32 x 72 bits, which fill a
  ``fakeregfile_32x46`` tile's words and go to the macros (four tiles): one descriptor read
  per 4 cycles, twice the landing rate, at three more cycles from grant to job (no latency
  target in Secure-boot).
* Collect registers (Secure-boot only): the three words read before the last,
  ``(PrefetchReads - 1) x 2 x 64`` data bits and their error flags.
* Scrub write-back register: one slot (512 bits), the slot the scrubber visits, so that its
  result and its write-back cover the whole descriptor as the RAS unit's one word per slot.
* Job FIFO: 2 jobs of ``$bits(job_t)`` (a 512-bit descriptor, its queue, index and status,
  about 1,060 flops): the read is issued against room in the FIFO (the buffer read cannot
  stall), so the FIFO must hold the jobs in the read pipeline when the dispatcher stops
  taking them; two entries, the common FIFO's smallest depth, give 2 jobs per 3 cycles.
* Records awaiting their write: 8 entries of the pending record (slot, index, flags), as many
  as the completion writer holds between intake and done (``PendDepth``), so that a record the
  writer has taken always has an entry.
* Fetch tracking FIFO (``4 * NumQueues`` queue numbers) and the per-queue FLAG_IRQ tables (16
  bits per queue) are under 256 flops.

Completion path and ordering
----------------------------

Completions pass an input register slice (``hce_reg_slice``). A completion is accepted only
while the key store can take the acceptance into its crossing to eclk (``key_acc_ready_i``,
:doc:`keys`, "Users"): the slice sees the completion's valid and gives ``cpl_ready_o`` only
with it, so ``cpl_ready_o`` is the AND of the slice's ready and the key store's, both flops.
The key store's ready falls only in the cycle after an acceptance, so the valid the slice sees
stays high until taken. It is low only while the key store's crossing is backed up: below an
eclk of half the aclk, with records at the completion writer's rate, and during its clear
after a reset of the engine domain.
The slot stage takes the queue's ``cq_alloc`` (a slot the job reserved when it was handed on)
unless the records-awaiting-write FIFO is full, which waits only for the completion writer,
never for software. The stage clears the job's window bit, reads its FLAG_IRQ, sets
HALTED and LAST_ERR on an error status, pushes ``{irq, err}`` into the awaiting FIFO and loads
the output register with the record and its slot address; ``cq_base + 16 * cq_alloc`` of
every queue is computed from registers in parallel with the slot check
(``hce_qmgr_ring_addr``). Records leave in the
order completions arrive, whatever their queue or order within a queue; software matches them
by tag and sq_index. Completion valid to record valid is 2 cycles.

The completion writer reports records in record order. On each report CQ_TAIL of the queue it
names advances, IRQ_STATUS.CQ[q] is set if the descriptor had FLAG_IRQ or a status other than
ST_OK, and IRQ_STATUS.ERR is set if the status was not ST_OK. A failed record write
(a write status other than ST_OK) also sets both bits, sets HALTED whatever HALT_ON_ERR says,
and sets LAST_ERR to ST_CPL_SLVERR, ST_CPL_DECERR or ST_CPL_TIMEOUT (ST_ECC_WRBUF for an
uncorrectable write-buffer beat); CQ_TAIL still advances (programming guide, "Failed completion
record"). Each record awaiting its write keeps its completion slot and ``sq_index`` in the
pending FIFO, so a failure gives one registered report one cycle after the writer's
(``cpl_csr_fail_valid_o`` with the queue, the slot and the ``sq_index``, and the write status)
for the CSR block's QERR and CPL_FAIL_IDX and the RAS unit's error log; ``qmgr_csr_cq_noroom_o``
gives each queue's no-room level (no completion slot free for the next dispatch).

Halt, disable and restart
-------------------------

On a queue with HALT_ON_ERR = 1, HALTED is set one cycle after an error strobe: the
dispatcher's strobe ``err_strobe_i[q]`` (a core's retire path takes an engine status that is
not ST_OK, or whose stream had a read error), a job with a descriptor error (ST_DESC_*,
ST_ECC_DESC) taken by the dispatcher, or a completion with a status other than ST_OK taken at
the completion input (this covers the dispatcher's check failures, write errors and aborts).
The strobes are ORed per queue into one register, so a strobe in cycle t sets HALTED at t + 2
and the queue's dispatch request is low from t + 2 on: no descriptor is handed on in or after
the second cycle after the strobe (programming guide, "Halt or continue"). The slot stage also
sets HALTED for an error completion, and a failed record write sets it at the
writer's report. The hand-over point is the buffer read towards the
dispatcher, not the start on a core: a descriptor already read out of the prefetch buffer (in
the read pipeline, the job FIFO or the dispatcher) counts as handed on and completes
normally. While a queue is halted or disabled (CTRL.ENABLE = 0) it fetches and dispatches
nothing, its slots are cleared, its fetch pointer follows SQ_HEAD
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
set. Bits of absent queues read 0. Each output is a flop loaded with IRQ_STATUS AND
IRQ_ENABLE, so the interrupt lines never glitch; they follow a change of either one cycle
later. The writer's report of a record comes in the cycle after the record's write response
(:doc:`wdma`, "Latency and throughput") and passes only gates in the queue manager and the
coalescing logic (:doc:`periphery`, "As built") before IRQ_STATUS, so IRQ_STATUS.CQ[q] is set
at the clock edge after the one that takes the write response and ``irq_cq_o[q]`` rises one
cycle later.

Timing
------

Every stage is bounded by registers: fetch count (registered), then arbitration and one-hot
multiplexing of the per-queue fetch addresses into the command register; arbitration plus slot
multiplexing into the RAM read address; the completion slot check (16-bit increment and
compare) into the output register, in parallel with the per-queue slot addresses; the
AXI4-Lite channel inputs through the address decode into the register enables of the CSR
block. No loop searches a RAM, and no divide or modulo operator is used.

The job port is not registered here: at Secure-boot the dispatcher's check and input register
follow in the same cycle; at Datacenter-RoT the port ends at the dispatcher's input stage, and
the check has a cycle of its own (:doc:`disp`, "Check and pick timing"). Its descriptor leaves the prefetch buffer's
read registers (and the collect registers) through the job FIFO's bypass multiplexer only; the
uncorrectable flags reach only the status (a few gates), never the descriptor, so the
dispatcher's check starts from registers.

Ring entry addresses (``hce_qmgr_ring_addr``, two per queue). The ring size decode, the mask
and a 64-bit add of base and entry offset in one cycle before the queue select and the
completion writer's address register (46 to 49 cells deep in the whole-block netlist), and
the submission fetch address of the same shape, do not fit 500 MHz.
The entry offset ``index << 6`` (descriptors) or ``index << 4`` (records) reaches only the low
22 or 20 bits (ring index of 16 bits), so the address is a carry-select adder: the low part is
one 22- or 20-bit add of the base's low bits and the offset, the high part is either the
base's high bits or those bits plus one, the increment coming from a register that follows the
base (42 or 44 flops per ring). No wide carry chain is left between the pointer registers and
the command or output register. Cost: no cycle on any path; the high increment follows a
ring base write one cycle later, which the programming model covers (a ring base is written
only while its queue is disabled and idle), and 16 registers of 42 or 44 bits in Datacenter-RoT
(4 in Secure-boot).

Checkers
--------

``hce_qmgr_chk`` (bound to ``hce_qmgr``): valid/ready rules (``hce_hs_chk``: valid held until
ready, payload stable and known) on the read DMA command, the job port, the completion input
and the completion writer's record port; the descriptor stream and the writer's done always
accepted and known; queue indices in range on the job, completion and record ports; one-hot
per-queue events (fetch issue, fetch done, landing, dispatch, flag write, completion accept,
record done); both arbiters' grants one-hot, only to a requester, present whenever a queue
requests, and every issue under the grant; the fetch command shape (64-byte aligned, 64 to
256 bytes, client 0, last) and the stream's last flag at the command's length; per queue the
prefetch depth, the fetch pointer not past SQ_TAIL, the dispatch and completion-slot rules,
records in flight bounded, SQ_HEAD inside the ring, no fetch or dispatch while halted; the
job FIFO never written while full and the jobs in the read pipeline and FIFO never more than
its depth; the prefetch RAMs read together, every dispatch delivered ``PrefetchReads + 1``
cycles after its grant, and no landing write to the slot a dispatch is reading
(``a_no_landing_on_read``); the writer's reports owed and in record order; the interrupt
outputs equal to IRQ_STATUS AND IRQ_ENABLE of the cycle before, and no IRQ_STATUS bit for an
absent queue.

``hce_qmgr_once_chk`` (bound to ``hce_top`` by ``dv/assert/hce_top_bind.sv``, at the queue
manager's job and record ports): one bit per (queue, ``sq_index``), set at the hand-over and
cleared when the record goes to the completion writer; a second hand-over of a descriptor
whose bit is set, or a record for one whose bit is clear (a second record, or a record for a
descriptor never handed on), fails: one record per descriptor per pass over the submission
ring. A bus-domain reset clears the bits; an engine-domain reset alone does not.

``hce_qmgr_queue_chk`` (bound to every ``hce_qmgr_queue``): the completion slot reservation
(no hand-over without room, every completion on a reserved slot, nothing handed on by a queue
with a one-entry completion ring), the doorbell rule (an enabled,
not halted, not draining queue with submitted descriptors and prefetch room has a non-zero
fetch count on the next cycle), the fetch count within the prefetch room and the submitted
descriptors, prefetch slot occupancy (ready slots never more than the descriptors fetched and
not handed on; all dropped one cycle after the queue stops), fetch commands in flight at most
4 and every return and landing owed, no landing for a stopped or draining queue, no fetch or
dispatch while stopped, the job window within its limit, completions only for outstanding
jobs and never into a full ring, ring pointers inside their rings, SQ_HEAD loads only while
disabled with no job outstanding, and the completion ring reset only while disabled and idle,
back at slot 0.

Both checkers, like the CSR block's, are armed at a clock edge inside the first reset and off
while reset is asserted: before the first reset the simulator's random initial values are not
a state the design can be in.

Verification status
-------------------

There is no unit testbench of the queue manager; it is verified at the top level with every
checker of ``dv/assert/all.f`` bound (``hce_qmgr_chk``, ``hce_qmgr_queue_chk``,
``hce_qmgr_once_chk`` and the CSR checker included). Every case below passes in ``make
test`` (seed 1, Secure-boot); ``make test-full`` has not been run on this design.

* ``iso``: ``HceIsoCqStallTest`` (an undrained completion ring on one queue stops at its
  usable slots while every other queue completes), ``HceIsoCqSize1Test`` (a one-entry
  completion ring hands on nothing; set up again by a SIZE write it completes),
  ``HceIsoCfgRefusedTest`` (SIZE and base writes refused with SLVERR while enabled or busy).
* ``iso_ring``: ``HceIsoRingLongTest`` (hundreds of descriptors over rings of 4 entries,
  each with exactly one record; longer runs with ``HCE_RING_JOBS``).
* ``halt``: ``HceHaltRestartTest`` and ``HceHaltBoundTest`` (the halt bound; README,
  "Measured results"), ``HceHaltStrobeTest`` (HALTED on the dispatcher's early strobe, before
  the error's completion, which waits behind a held write response).
* ``basic``, ``traffic``, ``memory``, ``pairing``, ``errors``, ``control``, ``reset``,
  ``aclk_reset``, ``eclk_reset``, ``ras`` (injection into the prefetch buffer),
  ``scrub_prefetch``, ``cpl_atomic``, ``aw_wait``, ``wr_timeout``, and ``perf``
  (``HceLatencyTest``, Datacenter-RoT).

Synthesis (README, "Measured results"; ``make synth-bus``, aclk 500 MHz, ASAP7 slow corner,
ports at 20 % of the period), worst setup slack with port delays (register to register):
Secure-boot +568.7 ps (+811.1), 24,354 cells, 4,119 flops, 3,788 um2 with four macros;
Datacenter-RoT +209.2 ps (+755.7), 51,287 cells, 7,006 flops, 8,047 um2 with twelve macros;
hold +48.4 ps. The worst path with port delays is a queue configuration input through the
dispatch grant to ``ras_inj_done_o`` (port to port, 800 ps of port delays) at Datacenter-RoT and
a queue configuration input into a queue's fetch count at Secure-boot. The job port's worst
path has +1,191.6 ps at Datacenter-RoT (the job FIFO's level through its bypass multiplexer)
and +1,184.6 ps at Secure-boot (an uncorrectable flag through the status).

Not covered: formal proofs of the unit, coverage, a layout.

Known limitations
-----------------

* A full completion ring of one queue stalls completions of all queues behind it (the
  dispatcher delivers completions in one stream); software must keep consuming every ring.
* The first descriptor is not forwarded to the dispatcher as it lands (no bypass of the
  prefetch buffer itself): last descriptor beat to job valid is 3 cycles, within the 6 cycles
  the architecture's latency budget gives this step.
* Sustained dispatch is 2 jobs per 3 cycles (job FIFO of 2 with the read pipeline counted).
* At most 16 jobs of one queue are outstanding (``JobWindow``); a queue with more jobs in
  flight waits for its oldest to complete.
* The failing word address of an uncorrectable buffer word does not reach the completion
  record's detail field (``job_t`` has no detail; the dispatcher builds the error word from
  the status, with address 0); the RAS log record has it. The prefetch buffer's scrubber
  (``hce_ras_scrub`` in ``hce_qmgr_disp``) is described in :doc:`ras`, "Not built yet".
* ``rdma_keep_i`` is not used by the logic (whole descriptors are implied); the checker
  asserts full beats.
* Timed by synthesis only (no placement, no wire load).
* No test of the suite sets a queue up a second time without a block reset, so the completion
  ring restart is checked only by the bound checker and by one directed run outside the suite
  (Secure-boot: CQ_TAIL 3, then 0 after the new set-up, then 2 after six more records, every
  record in slot order with the expected phase).
