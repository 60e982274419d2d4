Dispatcher and engine bridge microarchitecture
==============================================

Files: ``rtl/disp/hce_disp.sv`` (dispatcher: input stage, check, input register, issue stage,
lane aborts, completion arbitration), ``hce_disp_win.sv`` (job window, pairing, core and lane
choice), ``hce_disp_pkg.sv`` (the checked job record and the issue kinds), ``hce_desc_check.sv``
(descriptor checks), ``hce_disp_retire.sv`` (per-core retire path), ``hce_eng_bridge.sv``
(per-core clock-domain crossing), ``hce_beat_dsize.sv`` (bus-to-engine downsizer) and
``hce_disp_spill.sv`` (per-core node stack spill and refill crossings and refill reads,
instantiated by ``hce_top`` beside the bridge). All in aclk except the eclk sides of the bridge
and of the spill paths. Checkers: ``dv/assert/hce_disp_chk.sv`` (bound to
``hce_disp``), ``dv/assert/hce_disp_win_chk.sv`` (bound to its window),
``dv/assert/hce_disp_retire_chk.sv`` (bound to every retire path),
``dv/assert/hce_disp_bridge_chk.sv`` (bound to every bridge) and
``dv/assert/hce_disp_spill_chk.sv`` and ``hce_disp_spill_rst_chk.sv`` (bound to every
core's spill paths), all by ``dv/assert/hce_disp_bind.sv``.

Parameters
----------

=======================  =======  ==================================================================
Parameter                Value    Meaning
=======================  =======  ==================================================================
``NumCores``             4 / 1    engines (Datacenter-RoT / Secure-boot)
``NumQueues``            8 / 2    queues: the park registers and the context hold levels
``MaxJobs``              2        jobs in flight per core lane (header issued, status not yet taken)
``PairWaitCycles``       64       ``PAIR_WAIT_CYCLES``: longest wait of a lone eligible job with
                                  nothing submitted behind it, aclk (see "Lone wait")
``PairWaitFetchCycles``  320      ``PAIR_WAIT_FETCH_CYCLES``: longest wait of a lone eligible job
                                  in all, aclk
``LaneJobs``             1        1 when the engine runs a lone paired header in one lane while the
                                  other lane runs or idles (see "Unpairing"); ``hce_top`` sets 1
                                  in both configurations, the module's default is 0
``InStages``             1 / 0    register stages on the job port ahead of the check (the input
                                  stage, "Dispatcher pipeline"), 0 or 1; ``hce_top`` sets 1
                                  where the queue manager reads a descriptor in one buffer read
                                  (128-bit bus, Datacenter-RoT) and 0 where it collects it over
                                  four (64-bit bus, Secure-boot); the module's default is 0
window depth             4        checked jobs held for pairing, fences and busy cores
=======================  =======  ==================================================================

Dispatcher pipeline
-------------------

===========  ==================================================================================
Stage        Work
===========  ==================================================================================
input stage  With ``InStages`` = 1 (Datacenter-RoT): the job as the queue manager offers it
             (``job_t``) lands in a register slice (``hce_reg_slice``, two entries, valid and
             ready from flops), one job per cycle with no bubble, and the check reads it there.
             With ``InStages`` = 0 (Secure-boot) there is no stage and the check reads the job
             port.
check,       ``hce_desc_check`` and ``hce_disp_seq_check`` (combinational) on the input
input        stage's job (or the job port), ahead of the input register, and the job's class:
             direct (a failed check, a descriptor error, ``OP_NOP``), eligible for pairing
             (``OP_HASH``, SHA-224 or SHA-256, ``FLAG_NO_PAIR`` clear, checks passed; or
             ``OP_CHAIN``, SHA-256 plain form, ``FLAG_NO_PAIR`` clear, checks passed, which pairs only with
             another such chain job and never goes as a lone lane job), a part of a
             multi-part session, or another core job; ``FLAG_FENCE``. A SHA-256 plain-form
             ``OP_TREE`` job without ``FLAG_NO_PAIR`` is marked ``eng_job_t.split`` (it runs
             in both lanes of its core, :doc:`seq`); an ``OP_INIT`` with ``FLAG_HMAC`` is
             marked ``eng_job_t.hmac`` (an HMAC session, :doc:`ctx`). The checked job record
             (``disp_job_t``) is registered in ``hce_reg_slice``, so that the pick reads only
             registered check results; from there it enters the window, or goes straight to
             the issue stage when it may go at once (a part always enters the window first).
window,      Four checked jobs, oldest first (a register array that closes its gaps a cycle
pick         after the pick, "Check and pick timing"), plus the incoming job. In each cycle that the issue stage is empty, the oldest candidate that may go,
             is not waiting for a partner and has its resource is registered into the issue
             stage with its issue kind, core and lane (rules below). Lanes are reserved in
             this cycle, so the next pick sees them taken.
issue        Engine headers (to the core's bridge) with their retire records; the read
             commands of each job lane (N and S first for customization modes with
             ``n_len + s_len > 0``, then the message with ``last``) to the read DMA client of
             that lane, ``1 + 2c + l``, both lanes in parallel. A pair's two headers go in
             consecutive cycles, lane 0 first; nothing else is sent to that core between them.
             A direct job goes to a two-entry FIFO of completions without a core.
===========  ==================================================================================

A job on an idle core leaves the dispatcher 2 + ``InStages`` cycles after it arrives: three at
Datacenter-RoT (into the input stage, check into the input register, then pick into the issue
register), two at Secure-boot; a part of a multi-part session
takes one cycle more (it enters the window, where its slot table entry is read, before it may
go). The issue stage is loaded only while
empty, so it takes a whole-core or lane job every two cycles and a pair every three, against
a core time of at least 68 eclk cycles (85 aclk) per job.

Input stage and input register
  The input register holds the checked record (``disp_job_t``) that the window and the pick
  read. The input stage, where there is one, holds up to two jobs as offered, not yet
  checked, in arrival order; it never reorders, drops or repeats a job. Both count as behind
  the window's jobs for the lone wait (the window's ``more_i``: a job in the input stage, the
  queue manager's offer or a submitted descriptor; and the input register's valid), and
  ``idle_o`` is low while either holds a job. For every other rule a job in the input stage is
  a job not yet in the window, as one in the input register is: the queue manager has handed
  it on (its hand-over is the job port's handshake, so its in-flight count, fence hold and
  halt rule count it from there, :doc:`qmgr`, "Halt, disable and restart"); a queue disable,
  ``CTRL.ABORT`` and a halt do not end it, and it is checked, picked, issued and completed
  normally ("Abort and queue abort"); the context hold level and the window's order and
  fence rules apply to it once it is in the window. The queue manager's job FIFO stops only
  on the stage's registered ready.

Issue kinds
  ``ISS_DIRECT`` (completion without a core); ``ISS_WHOLE`` (``paired = 0``, lane 0, both lanes
  reserved); ``ISS_PAIR`` (two eligible jobs, ``paired = 1``, lanes 0 and 1, both reserved);
  ``ISS_LANE`` (with ``LaneJobs`` only: one eligible job, ``paired = 1``, in one lane).

Pick rules
----------

Order and fences
  A candidate may go only when no older job of its queue is in the window (jobs of one queue
  start in submission order) and, with ``FLAG_FENCE``, when no job of its queue is in flight
  (a count per queue from the pick to the completion leaving the dispatcher, up to two
  increments per cycle for a pair of one queue). A fenced job, and the later jobs of its
  queue, wait in the window; jobs of other queues pass them. Only a window full of waiting
  jobs stops the input, and every waiting job waits for something bounded (its fence's
  completions, a core with room, or the pairing timer).

Pairing
  The first of a pair is the oldest eligible window job that may go; its partner is the
  oldest later eligible window job that is not fenced and whose only older job of its queue
  (if any) is the first. Two jobs of one queue therefore pair in submission order, lane 0
  first; jobs of different queues pair whatever their WRR weights. The partner is taken from
  the window only, never from the input register, so an incoming eligible job spends one
  cycle in the window before it pairs. A pair goes as a pair (``ISS_PAIR``) to a core with room
  in both lanes. With ``LaneJobs``, where no core has room in both lanes, a later eligible job
  that may go (a partner of another queue among them) goes alone as a lane job (``ISS_LANE``)
  to a lane with room; a partner of the first's queue may not go before the first, so such a
  pair sends its first job alone as a lane job instead. The partner is then the oldest
  eligible job and goes, or waits, by the lone wait rules below. So a lane with room never
  waits for a pair to find a core with room in both lanes. A chain pair never splits: it needs
  a core with room in both lanes. Without ``LaneJobs`` every pair needs a core with room in
  both lanes.

Lone wait (``PAIR_WAIT_CYCLES`` = 64, ``PAIR_WAIT_FETCH_CYCLES`` = 320 aclk cycles)
  The first eligible job without a partner waits for one, and then goes alone, at the
  earliest of:

  * 64 cycles of waiting (counted while it is the first eligible job without a partner) in a
    cycle with no other work behind it (no job in the input stage or the input register, none
    offered by the queue manager, and no descriptor submitted to an enabled, not halted queue
    and not yet handed on: the flag of the second rule), or 320 cycles of waiting in any case.
    A partner already submitted may still be in its descriptor fetch, which queues behind the read
    DMA's data bursts (16 bursts of 16 beats at Datacenter-RoT, 256 R beats, and the fetch's own
    round trip of about 40 cycles with 20-cycle memory): the job waits for it up to 320 cycles. The
    dispatcher does not know the mode of a descriptor before it reaches its input register,
    so any submitted descriptor extends the wait, whether or not it is an eligible partner;
  * a core with both lanes empty (with ``LaneJobs``: any empty lane) while no other work is
    behind the job: no other job in the window, the input stage or the input register, none offered
    by the queue manager, and no descriptor submitted to an enabled, not halted queue and not yet
    handed on (SQ_TAIL != SQ_HEAD within the ring) or handed on and still read from the prefetch
    buffer (four reads a descriptor at Secure-boot), a registered flag from the queue manager. A
    core is never left idle by a wait when there is no other work, and a job whose partner
    has already been submitted waits for it;
  * with ``LaneJobs``, an empty lane beside a busy one: the job then runs beside the job in
    the other lane, which is pairing in the engine's sense.

  An incoming eligible job goes at once only under the second or third rule; otherwise it
  enters the window. A waiting job never holds back a job that can run: it is skipped by
  the selection. The bounds: at the queue manager's dispatch rate (2 jobs per 3 cycles) a
  partner already prefetched arrives within a few cycles, and a descriptor fetch on an idle
  read path with 20-cycle memory takes about 36 cycles; 64 cycles is below the 81 aclk cycles
  (65 eclk) of one SHA-256 compression, so with nothing submitted behind it a lone job waits
  at most about one block time. 320 cycles, about four block times, bounds the wait for a
  submitted descriptor whose fetch queues behind data reads, and any wait behind a queue
  that the queue manager holds (a fenced head, a context slot). A lone job waits at all only
  when no core is idle or other work is behind it. The 64-byte latency case (an idle engine,
  one job) never waits.

Core and lane choice
  Round-robin among cores with both lanes empty, else among cores with room in both lanes
  (``MaxJobs`` per lane), for a whole-core job or a pair. For a lane job (a lone job or the
  first of a pair that goes alone, "Pairing" above): a lane empty beside a busy one, else an
  empty lane, else a lane with room. Lane occupancy is counted in the
  window from the pick (one lane for a lane job, both for a whole job or a pair) to the
  retire path taking the lane's status (a whole-core job frees both lanes with its lane 0
  status). A tree job whose node stack may spill (its check found a spill area needed,
  ``disp_job_t.spill``) holds its core from its pick to its status (``spill_hold``): the
  core has no room for any other job meanwhile, because the tree's refill reads use the core's
  lane 1 read client (:doc:`seq`, "Spill and refill interfaces").

Check and pick timing
  The pick reads registers only: the window entries and the input register (checked records),
  lane occupancy counters, per-queue counts and their zero flags (one register bit per queue
  for the fence test), the registered park choice and each candidate's copy of its slot table
  entry. Selection: 6 x 6 queue compares of 3 bits, a six-way priority choice, two round-robin
  arbiters over the registered lane state (4 and 8 inputs, computed in parallel with the
  selection), then the selected candidate's kind, core, slot and queue through AND-OR
  multiplexers of the one-hot selection (its queue as a one-hot code decoded from the records
  beforehand, so that no binary index is encoded and decoded after the selection), the issue
  stage's registers, the lane, per-queue and per-core counts and the window's valid bits. The
  slot table's increment for a dispatched part is registered and applied a cycle later ("Slot
  table entries in the window"). The issue stage is loaded only while empty, so no ready from
  the bridges or the read DMA enters the pick.

  The pick drives no wide register's enable and no window move. The window's job records
  (about 620 bits each) do not move at the pick: the pick clears the valid bits of the jobs it
  takes, and in the next cycle the valid jobs move down over those gaps, in order, with the
  incoming job written behind them, so the records' multiplexers and enables follow the
  registered valid bits and the input register only. A gap lasts one cycle and changes no
  decision: the pick takes candidates by position, oldest first, skipping invalid ones, and a
  job is taken whenever a position is free (``in_ready_o`` is "not every valid bit set").

  Nor do the issue stage's job records and the park registers wait for the pick. The pick
  registers where its jobs' records are in the next cycle (a window job at the position it
  moves to, the incoming job at the position its record is written to, a parked job in its park
  register: a few one-hot bits), and each record stays there for that cycle. In the issue
  stage's first cycle its records are read there through an AND-OR multiplexer of registers
  with a registered one-hot select, and are registered from it for the cycles after; a parking
  job's record is written into its park register in that cycle, before the park choice can see
  the register full. The headers and read commands therefore leave in the same cycles as with
  records registered at the pick. The N/S read flag (``cust_rd``, ``cust_len`` not 0) is kept
  with the record, so that the first cycle's read command select needs no 17-bit compare.

  At Datacenter-RoT (``InStages`` = 1) the check runs from the input stage's registers into the
  input register, a cycle of its own, and the job port ends at the stage's slice: the queue
  manager's job FIFO read pointer, its read and bypass multiplexers and their buffering (about
  300 ps) and the check do not fit one cycle together in the whole-block netlist of that
  configuration. The stage costs one aclk cycle of the 64-byte latency (316 of the
  specification's 320) and two ``job_t`` registers (output and skid, 1,078 flops). At Secure-boot
  (``InStages`` = 0) the check runs in the cycle in which the queue manager offers the job from its
  prefetch buffer's read registers (or its job FIFO): that cycle holds the FIFO's read and bypass
  multiplexers, the check and the input register's multiplexer, and the stage's flops would add
  to an area over its budget. In the whole-block netlists (README, "Measured results") the
  check into the input register has +559.9 ps at Secure-boot and +677.9 ps from the stage at
  Datacenter-RoT.
  In both configurations the check is written to
  be shallow. Each check's failure is formed in parallel; the status is the priority choice
  among them, and whether the job passed (``needs_core_o``, ``ok_o``) is their NOR, formed
  beside that choice, so that the class bits the pick reads (core job, pairable, chain pair,
  part, spill) wait for no status. The check reads the descriptor as read, not zeroed on an
  error: a job that arrives with an error status (a descriptor read error or an uncorrectable
  prefetch buffer word) keeps only its identity and status, a selection made last by that
  status, so the check does not wait for the buffer's error flags. The tree checks (S2 and S4
  of the programming model) are written without a subtract, priority encoder, multiplier or
  carry chain: the height ``ceil(log2 N)`` and the words per node ``ceil(n / 8)`` are one-hot
  codes from compares of N and n with constants; each (height, words, parts) case has its
  spill size and stack need as elaboration constants, so S4 is a compare of ``spill_len``
  with a constant per case; and ``slen = N x n`` is decided by carry-save adders that reduce
  the partial products of N by the bits of n and the inverted ``slen`` to two words, equal
  exactly when one is the other inverted. The number field fits of S3 are decided from split
  sums: the chain's last counter ``start_ctr + step_count - 1`` from the carry out of its low
  byte (a step count of 1 to 255 carries at most 1) and the high byte, the tree's largest
  node index ``(B >> 1) + floor(N / 2) - 1`` from the carry out of the low 12 bits
  (``floor(N / 2)`` is at most 2,048 for N up to 4,096) and the high 19 bits, so the only
  carry chains are 9 and 13 bits long. In Yosys's generic two-input gates the deepest path
  from the job port to the checked record is 31 to 33 gates (44 with the class bits taken
  from the ordered status and the fits from full-width sums). The carry-save and one-hot
  forms of S2 and S4 were proved equal to the arithmetic form, and the parallel failures and
  split sums equal to the ordered, full-width form (both check modules on every output, and
  the checked record of ``entry_build``, for every job at the key and context slot counts of
  both configurations), each with a Yosys SAT proof (``sat -prove``), once, not in CI.

Slot table entries in the window
  A part decides from its slot's table entry (parts in flight, holder queue and core). The
  table has ``NumCtx`` entries; reading it through a 64-way multiplexer per candidate, behind
  the park choice's own table reads, was the dispatcher's critical path. Each window job
  therefore keeps a copy of its slot's entry (``slot_ent_t``), read from the table once as it
  enters the window and then updated in every cycle with the table's own events (the dispatch
  of a part of that slot, the retire of a core's oldest lane-0 part of that slot: a 6-bit
  compare each), so that it equals the table's entry whenever a pick reads it. A part in the
  input register therefore never goes at once: it enters the window first.

  The increment of a dispatched part is registered in ``hce_disp_slots`` (the pending
  increment: slot, queue and core) and applied at the next edge, to the table and to every
  copy alike, so that the pick reaches seven flops instead of the slot decode and enables of
  all ``NumCtx`` entries, and no copy waits for the pick. In that cycle the table and the
  copies lag the dispatch, and nothing decides from them: the dispatch has loaded the issue
  stage, so the window picks nothing in that cycle. A job entering the window then, and the
  park choice, add the pending increment to the entry they read, as they add the cycle's
  decrements, and a park register's free flag is clear while the pending increment is of its
  slot; so every pick sees the entries that a table updated at the pick would hold. A retire
  of the dispatched part cannot arrive in that cycle (its header has not left the issue
  stage), and would still count right (the entry takes both at one edge).
  ``hce_disp_slots_chk`` counts the pending increment with the table's held count and fails a
  dispatch or park of a slot job while an increment is pending.

Park choice
  The parked candidate (the lowest queue whose parked job's slot is free) is chosen from the
  park registers and the table in one cycle and offered in the next, with its slot's entry
  read and updated like a window job's. In the cycle it is offered it goes only if its park
  register is still full and the updated entry still shows the slot free, so a stale choice
  costs a cycle and never a wrong decision. The affinity counters count one cycle after the
  dispatch (the events are registered first).

Context hold
  A queue whose oldest window job is a part waiting for its slot (held by earlier parts of its
  queue that it cannot follow, or behind the parked job of that slot) raises its hold level
  (``ctx_hold_o``, registered, one bit per queue). The queue manager then hands on no more
  jobs of that queue (:doc:`qmgr`, "Held queues"), so that its followers do not fill the
  window; a ``FLAG_FENCE`` descriptor is held there too until no job of its queue is in
  flight. The window's own fence rule stays as a second line. The levels keep their value in
  the cycle in which a dispatched part's increment is pending (the slot entry copies lag it
  then), so a hold that a dispatch raises or drops shows one cycle later. A chain or tree job
  with ``SEQ_PRE_CTX`` is a slot user of the table like a part (its record's ``seq_ctx`` bit;
  it is not counted as a multi-part job by the affinity counters) but never parks, a park
  register holding no chain or tree view: where a part would park it waits in the window as the
  queue's oldest job and raises the hold level, as a stalled part does.

Unpairing
---------

The engine's framing unit runs one job state machine per lane with its own header register
(:doc:`pad`, "Job sequencer"); in each lane of a pair the stream, length, status and squeeze
command are the lane's own. A lane that fails (poison, an error status, a short stream) or is
aborted is cut short while the other lane completes normally; a shorter lane stops sending
blocks and the other goes on alone (uneven lengths, a length field that spills into an extra
block); the squeeze unit keeps one request queue per lane, so a lane's result never waits for
the other lane's (:doc:`squeeze`).

What the engine does with ``LaneJobs = 1`` (architecture specification, "Engine job interface
and dual-lane pairing"): it takes a lone ``paired = 1`` header for lane ``l`` and starts it in
lane ``l`` while the other lane runs a job; it takes the next header for a lane as soon as that
lane's job has ended; it returns per-lane results in that lane's dispatch order, the two lanes
interleaved job by job in any order. The dispatcher then reuses a freed lane at once: an
eligible job goes to the empty lane beside a running one, where no core has room in both lanes
a job of a waiting pair goes alone to a lane with room ("Pick rules", "Pairing"), and a job
that goes alone goes as a lane job so that a later eligible job can join it. The retire path
and the checker take returns of the two lanes interleaved job by job.

``LaneJobs`` is 1 at the top level (``hce_top``, ``EngLaneJobs``), for the dispatcher and the
engines together: the core takes each lane's block words with a ready per lane, so neither
lane's words wait behind the other's (:doc:`core`, "Per-lane jobs"; :doc:`pad`, "Per-lane jobs
and dual-lane mode"). With ``LaneJobs = 0`` (a parameter value the top level does not use)
the engine runs one job, or one pair, at a time; the dispatcher sends pairs (two consecutive
headers; the engine waits ``PairWaitCycles`` = 3 eclk cycles for the lane-1 header, and the
dispatcher writes it in the next aclk cycle, so it is always within the wait) and whole-core
jobs, never a lone paired header, and the freed lane of a pair stays unused until the pair's
longer job ends.

Pairing bound with ``LaneJobs = 1``: a lone lane job never waits in the engine; a partner
header taken within two eclk cycles of its lane-0 header shares the first compression (the
first lane's command waits while the other lane checks its header), and a later partner joins
the running pass at its next block boundary, however late it arrives. The dispatcher's bound
(``PAIR_WAIT_CYCLES``, "Lone wait") is the only wait for a partner.

Per-lane results never mix: the retire path keeps each lane's jobs in a separate record
buffer and matches every status and output beat by its ``lane`` field; ``hce_disp_chk``
checks that each status carries the identity of its lane's oldest job.

Retire path, per core
---------------------

The bridge returns the engine's output beats and statuses in engine order through one FIFO.
The retire path keeps each lane's jobs in a record buffer of ``MaxJobs`` entries, oldest
first (a whole-core job in lane 0), and one wait FIFO of ``2 x MaxJobs`` entries for jobs
whose status has been taken:

* The first output beat of a job lane issues the write DMA command with that lane's oldest
  record (destination, output length) and registers the lane; the beats then go to the write
  DMA source port. The engine returns one job lane's beats contiguously, followed by its
  status, so one set of write state serves both lanes.
* The status of lane ``l`` pops lane ``l``'s oldest record and that lane's first read error
  (recorded by the lane's downsizer at the stream's last beat), frees one job of lane ``l``
  for the window's occupancy count and moves the job to the wait FIFO. The status is the read
  error if there was one (the engine reports a poisoned stream only as a read error), with the
  failing address of the stream's first poisoned beat in the detail (:doc:`rdma`, "RAS
  events"), else the engine's status. Each lane read command names its job (``rd_cmd_t.job``)
  for the read DMA's error events.
* A job that wrote output waits in the wait FIFO for the write DMA's done (all BRESPs of the
  command); a write error replaces an OK status. Then the completion is offered. Jobs enter
  the wait FIFO in write command order, which is the order of the write DONEs.
* A tree job's node stack spills (:doc:`seq`, "Spill and refill interfaces") come from the
  core's ``hce_disp_spill`` with their write address: each node is a write command of its own
  on the same source (8W bytes, W full beats), never inside an output's beats and no output
  inside its beats (a spill goes first when both are offered; an offered command is held). A
  FIFO of 8 command kinds (spill or output) in issue order sorts the write DMA's dones: a
  spill's done goes back to the engine as a status (the sequencer ends the job with a failed
  spill's ``ST_WR_*`` and holds the job's status until every spill has its done), an output's
  to the wait FIFO as above.

The write DMA command always carries the job's output length, and exactly that many bytes
follow it. The retire path counts the bytes left in a register, with two registered flags (8 or
fewer, 16 or fewer left), so that keep and last of each beat come from flops: every beat but
the last holds 8 bytes and the last holds the rest, whatever the engine's beat said. A status
that arrives before all of the job's output bytes, or an engine stream closed short (both after
an abort during the output), makes the retire path send zero bytes for the rest of the command;
the bytes of a short engine beat past its keep are sent as zeros; engine bytes past the output
length are dropped. No engine data is written after an abort. A completion with a status other
than ``ST_OK`` reports 0 output bytes, as the programming model says. The checker
``hce_disp_retire_chk`` checks the byte count of every write command, the full-beat rule and
the 0 output bytes on error.

Completions of all cores and of the direct FIFO are arbitrated round-robin straight into the
queue manager's completion input slice (no register here; the queue manager keeps that slice).
A grant that is not accepted is held: the arbiter then sees only that source, so valid and
payload stay stable until ready.

Abort and queue abort
---------------------

The bridge carries two lane abort pulses and one queue abort pulse per queue (``MAX_QUEUES``)
per core, one ``hce_pulse_sync`` each. ``CTRL.ABORT`` sets both lane aborts of every core: the
engine ends every job it holds. A queue disable (its ``CTRL.ENABLE`` falling, detected in
``hce_top``) sets the queue abort of that queue for every core that holds a job of it: a job
whose header has gone to the bridge and whose status the retire path has not taken (each
lane's record buffer gives the set of queues it holds). Both are registered before the
synchronizers. A queue disable ends that queue's framed jobs in the engine; its chain and tree
jobs run to their end (the sequencer takes no queue abort). The framed jobs ended are those
that the framing unit holds (running, or with their header waiting in the engine) and whose
squeeze command has not been offered: their passes are cut short through the framing unit's
error path, so the core and the squeeze unit are not aborted, and a job of another queue in
front of or behind one in the same lane is never ended by it (:doc:`pad`, "Abort"). A job
whose header is still in the bridge's header FIFO when the pulse arrives, or whose squeeze
command has been offered, completes normally.

The queue manager's rules hold: every job handed to the dispatcher gets its completion record;
an aborted job completes with ``ST_ABORTED`` (or its earlier error) and 0 output bytes, its
output zero-filled if it had started; jobs of the disabled queue still in the dispatcher's
input stage, input register or window, or picked later, are issued and complete normally (the
queue manager's hand-over point is the buffer read, before the dispatcher).

Ordering and hazards
--------------------

* A lane's jobs complete in that lane's dispatch order; jobs of one queue on different cores
  or lanes may complete in any order (the programming model allows it).
* The per-job read error FIFO of each lane holds two entries, matching ``MaxJobs``; it is pushed
  when the stream's last beat leaves the downsizer, which is always before the engine's status
  for that job, because the engine consumes the whole stream before it ends a job.
* The bridge's return FIFO takes a status before an output beat offered in the same cycle: the
  engine raises a lane's status only after that lane's last output beat.
* Each read client's command FIFO (``hce_rdma_split``) holds four commands: a lane holds at
  most ``MaxJobs`` = 2 jobs, each with at most two read commands (N and S or the template,
  then the message), so every command of a lane's jobs fits and the single issue stage never
  waits for a lane busy with a long read (with two entries a second two-command job behind a
  1 MiB read held issue to every core until that read was nearly done). Run: group
  ``lane_stall`` (``HceLaneStallTest``).
* The read DMA reserves one read-buffer slot per client; with lane 1 carried, every lane client
  of every core receives commands, so no slot is reserved for a client that never reads. The
  reservation also breaks the deadlock between the two lanes of a pair (:doc:`rdma`,
  "Reservation").

Engine bridge
-------------

Per core: a job header FIFO, two lane data FIFOs (64-bit engine beats) and one return FIFO
(output beat or status), all ``hce_fifo_async``; two abort pulses through ``hce_pulse_sync``;
the engine's idle level, registered in eclk, through ``hce_sync_2ff``. The downsizer splits
each bus beat into one or two 64-bit engine beats, dropping an empty upper half.

Key word of ``ST_ECC_KEY`` (eclk side): the engine does not know which key word failed, so
the bridge keeps, per lane, the failing word {slot, word} of the last key response of
``ST_ECC_KEY`` to its engine (``e_key_valid_i``, ``e_key_rsp_i``, ``e_key_addr_i`` from the key
store) and puts it into that lane's ``ST_ECC_KEY`` status as ``eng_sts_t.err_addr`` before the
return FIFO; the completion record's detail then names the word. This relies on a lane's
next key response coming after its job's status has entered the return FIFO (a lane takes
its next header after its job's status); no assertion checks it, and a later response would
change only the detail's address. Two 9-bit registers per bridge.

FIFO sizes (both configurations; the engine side is the same):

==============  =====  =====  ==================================================================
FIFO            Depth  Bits   Reason
==============  =====  =====  ==================================================================
job headers     4      146    At most ``2 x MaxJobs`` = 4 headers per core are outstanding (the
                              window's lane reservation), so the FIFO never fills and never
                              holds the shared issue stage; 4 is also the smallest
                              ``hce_fifo_async``.
lane data       8      71     The smallest depth at which ``hce_fifo_async`` moves one word per
                              cycle of the slower clock (its pointer round trip): one 8-byte
                              word per eclk cycle, above a core's need (SHAKE256 at 17 words
                              per 28 cycles, dual SHA-256 at 8 words per lane per block). The
                              read buffer upstream holds the bursts in flight.
returns         8      72     As the lane data: one output beat per eclk cycle; the squeeze
                              unit gives at most one beat per cycle.
==============  =====  =====  ==================================================================

The storage per bridge is 4 x 146 + 2 x 8 x 71 + 8 x 72 = 2,296 bits. The bridge is
synthesized only inside the whole block (``make synth``); it has no synthesis of its own.

Reset of one domain alone
-------------------------

The programming guide ("Reset of one domain alone") asks that every job in flight in an
engine end with a status after a reset of the engine domain alone, and that no job started
before a reset of the bus domain alone write memory after it.

* Reset wiring (``hce_top``): the engines and the eclk side of their bridges take
  ``eng_rst_n``, the AND of the synchronized eclk reset and ``u_eng_arst_sync`` (an
  ``hce_rst_sync`` in eclk of the aclk reset port); both are eclk flops released on eclk
  edges. An aclk reset alone therefore resets the engines too (asserted with it, released two
  eclk edges after the port is released), and both sides of every
  crossing FIFO run the clear sequence of ``hce_fifo_async``: nothing of a job from before the
  reset can reach the bus side after it, and no engine waits for the rest of a stream the
  bus side has forgotten.
* Engine reset alone (``hce_eng_bridge_rst``, aclk side of each bridge): the eclk side's reset
  sets a flop that crosses to aclk (``hce_sync_2ff``) and is acknowledged back, so a reset of
  any length is seen. Per lane the unit counts the headers in the crossing without a status,
  the headers whose stream has not started and the streams that started before their header
  (the read command of a job can go out while its header waits for a retire record). At the
  rising edge of the crossed level every such job is lost: the unit offers one ``ST_ABORTED``
  status per lost job (core, the job's identity from a per-lane FIFO of header identities, 0
  output bytes) to the retire path, the lane whose output is open first (the retire path
  takes a status during an open output as that output's job and fills the rest of the
  destination with zeros); it drops the rest of every lost job's stream up to its last beat
  (the downsizer still pushes the stream's read error record, which the retire path pairs with
  the made status); and it takes and drops the header of a lost job whose stream had started
  first. While the level is high no header, beat or return crosses: the crossing FIFOs see the
  same reset through their own synchronizers from flops reset together with this one, at
  most one aclk cycle apart, so the lost set is exactly the set the FIFOs clear. Returns pass
  a register slice (one aclk cycle), so a return already offered to the retire path is never
  withdrawn by a FIFO clear. The bridge's idle output is low while a recovery is in progress.
* Spill paths at an engine reset alone (``hce_disp_spill``, one per core; :doc:`seq`, "Spill
  and refill interfaces"): the same level, from a flop of its own reset by the eclk side's
  reset, crossed to aclk and acknowledged back. While it is high nothing is read from the
  spill word or refill request crossings and nothing is written into the spill response or
  refill word crossings, so that what left a crossing before the level is of the job the
  reset ended and the FIFOs' own clears drop the rest. At its rising edge:

  - a spill node whose first words went to the retire path and whose last did not is
    completed with zero words (its offset and size, ``last`` on word W - 1): the write DMA
    command the retire path issued for it gets its 8W bytes, every beat and WLAST, and no
    burst is left part written on the bus;
  - every spill node sent to the retire path (counted from its first word to its write
    response) is the lost job's: the write DMA finishes each write and returns its response,
    and the unit takes and drops that many responses, the oldest in issue order, instead of
    writing them into the crossing to the engine;
  - every refill read issued or in the read command register (which issues what it holds: a
    command is never withdrawn) is the lost job's: the unit takes its stream on the lane 1
    client, in command order, to its last beat and drops it, and the half-sent beat of a
    128-bit stream is dropped whole.

  These go on while the reset is held. Until they are done ``a_busy_o`` is high, and the
  core's retire path does not take a lane 0 status (the bridge's ``ST_ABORTED`` of the tree
  job, which holds its core from its pick to its status, ``spill_hold``): the job's record,
  ``ST_ABORTED`` with ``detail`` ERESET and 0 output bytes, is written after the responses of
  all of its spill writes, and no other job is issued to the core, nor reads on its lane 1
  client, before the refill streams are drained. The retire path does not hold a status while
  an output is open (its done needs that status, and its write command may be ahead of a
  spill's on the source); a tree's spill words all leave the engine before the compression
  of its root starts, and the retire path takes a spill offered together with an output
  first, so the spill commands of a tree are ahead of its output's on the source and their
  responses come first. The busy flags are set at the edge, at most one aclk cycle after
  the bridge's (the synchronizers sample the same reset) and before its made status reaches
  the retire path (two cycles after its edge). The tree header's ``spill_addr`` stays in the
  unit until the next tree header, which comes after the record, so the zero words of a
  completed node go to the lost job's area.

Checker: ``hce_eng_bridge_rst_chk`` (bound to every ``hce_eng_bridge_rst`` by
``dv/assert/hce_disp_bind.sv``): nothing crosses while the level is held, the per-lane counts
within a lane's jobs, no job counted after the reset edge, a made status only with a job
identity, beats dropped only for lost streams, busy while a recovery is left.
``hce_disp_spill_rst_chk`` (bound to every ``hce_disp_spill`` by the same file) gives each
spill node and refill read an identity when it enters aclk (the core's last tree header's job
identity and the count of engine resets before it) and keeps them in issue order: a spill
response crosses to the engine, and a refill word is written into its crossing, only for a
transfer of the current job and reset count, and one is dropped only for a transfer from
before the last reset; nothing crosses while the level is held; busy while a transfer from
before the reset or a zero-word completion is left; and, counted in eclk from the engine's
own reset, a spill response reaches the engine only while a node it sent has none, and a
refill word only while a refill it requested has not landed.

Tests: ``eclk_reset`` (``HceEclkResetAloneTest``: every descriptor submitted gets exactly one
record, ST_ABORTED or ST_OK with the right output, STATUS shows idle, then a clean round
without another reset) and ``aclk_reset`` (``HceAclkResetAloneTest``), every checker bound.
Not covered: a reset during the zero fill of an open output is not aimed at (the tests reset
at a random point of random traffic).

ERESET: each made status carries ``eng_sts_t.err_src`` = ERESET, so that the retire path's
error word (``ras_status_word``) gives the record's ``detail`` source ERESET, class RESET,
``job_valid``, the job's queue and the core (bits 17:16 and the address). At the completion
port the dispatcher raises the RAS unit's ERESET event for every completion whose detail names
ERESET (``ras_ereset_*``, from a register one cycle after the handshake, with the job's
``sq_index``), which logs the record and sets RAS_CAUSE.ERESET. A lost job whose stream had
a read error ends with that read status instead (the first error decides).

Checkers
--------

``hce_disp_chk`` (bound to ``hce_disp``): valid/ready rules (``hce_hs_chk``) on every core's
header port, every lane's read command port and the completion port; one header port offered
at a time; each read command on its lane's client number; a whole-core header in lane 0; a
paired header only for SHA-224/256 ``OP_HASH``; without ``LaneJobs``, a pair's lane 0 header
followed by its lane 1 header as the next header of that core, and no lane 1 header
otherwise; per core lane at most ``MaxJobs`` jobs between header and status, no status or
output beat for a lane without a job, and every status with the identity of its lane's oldest
job (an unpaired lane's result never mixes with its former partner's); every job taken from
the queue manager completes exactly once (a bit per queue and low four ``sq_index`` bits);
with ``InStages`` = 1, against a model of the input stage's two entries, every job taken at the
job port reaches the input register once, in order and unchanged (``a_stage_order``), the stage
shows valid exactly while it holds a job (``a_stage_valid``), never takes a third
(``a_stage_room``) and takes a job whenever it holds fewer than two (``a_stage_rate``), with the
valid/ready rules on its output.
Cover properties: a pair issued, a lone job sent after its full wait, a paired lane ending in
error while the other lane holds a job, a paired header into a lane beside a busy one (lane
reuse; reached only with ``LaneJobs``), one lane aborted alone.

``hce_disp_win_chk`` (bound to the window, ``hce_disp_win``, with ``LaneJobs``): while an
eligible window job that may go (``OP_HASH`` SHA-224/256 without ``FLAG_NO_PAIR``, no
``FLAG_FENCE``, no older job of its queue in the window) and a lane empty beside a busy one
are both there, a dual-lane job is picked within the window depth (4) of cycles with a free
issue stage (only the older window jobs go first); with any lane with room (fewer than
``MaxJobs`` jobs), within ``PAIR_WAIT_FETCH_CYCLES`` + 4 such cycles (the longest lone wait for
a partner first).
Cover property: the first job of a pair sent alone as a lane job.

``hce_disp_retire_chk`` (bound to every retire path): the write command's byte count, the
full-beat rule and 0 output bytes on error.

``hce_disp_bridge_chk`` (bound to every engine bridge): valid/ready rules on the headers, each
lane's read error records and the returns on the aclk side, and on the headers, each lane's
engine beats and the returns on the eclk side; each lane's engine beats tagged with that lane;
the lane aborts known, and one-cycle pulses on the engine side.

Verification status
-------------------

There is no unit testbench of the dispatcher; it is tested at the top level with every
checker of ``dv/assert/all.f`` bound. Every case below passes in ``make test`` (seed 1; the
groups that run in both configurations on Secure-boot, the others on Datacenter-RoT); none is
an expected failure. ``make test-full`` has not been run on this design.

* ``pairing`` (both configurations): ``HcePairPoisonTest``, ``HcePairDisableTest``,
  ``HcePairDisableBehindTest`` (a queue disable with a job of another queue behind and in
  front of the ended job in the same engine lane), ``HcePairAbortTest``,
  ``HcePairSpillTest``, ``HcePairSha224Test``, ``HcePairNoPairTest``, ``HcePairRandomTest``,
  ``HceFenceTest``.
* ``pair_reuse`` (``HcePairLaneReuseTest``: a lane freed early, by an abort or by poison,
  takes new work beside a running job).
* Figures (README, "Measured results"; ``make test``, Datacenter-RoT): ``pair_perf``
  (``HcePairRateTest``, ``HcePairThroughputTest``, ``HcePairMixedRateTest``),
  ``pair_rate_seeds`` (``HcePairRateSeedsTest``), ``pair_lane_fill``
  (``HcePairLaneFillTest``), ``perf`` (``HceLatencyTest``, ``HceReadBandwidthTest``),
  ``lane_stall`` (``HceLaneStallTest``) and ``queue_hold`` (``HceQueueHoldTest``: other
  queues complete while a fenced job and a session's parts wait).
* ``control``, ``iso``, ``halt``, ``ctx_smoke``, ``basic`` and ``traffic``, and the reset
  groups of "Reset of one domain alone".

Synthesis (README, "Measured results"; ``make synth-disp``: ``hce_disp`` alone, aclk 2.0 ns, 50 ps
setup uncertainty, ports at 20 % of the period, ASAP7 slow corner, ``InStages`` as ``hce_top``
sets it): worst setup slack with port delays / register to register +645.2 / +849.4 ps at
Secure-boot (44,697 cells, 6,285 um2) and +537.9 / +790.3 ps at Datacenter-RoT (84,195 cells,
11,806 um2; the input stage's 1,078 flops among them); hold +77.4 / +78.2 ps. With port delays
the worst paths in both run from a write DMA done through the completion arbitration to the
completion port (port to port). The job port through the descriptor check into the input
register has +708.4 ps at Secure-boot; at Datacenter-RoT the job port reaches only the input
stage (+1,273.5 ps) and the check runs from the stage into the input register (+975.6 ps,
register to register), and no path leads from the job port into the input register. Register
to register the worst paths run from a window job's record through the pick into the per-queue
job counts (Secure-boot) and from a park register's index into the slot table's decrement
(Datacenter-RoT). The unit run stands a 400 ps input delay for the queue manager's part of the
job port's cycle; the joined path is timed by the flat synthesis (README, "Measured results").
The spill paths (``hce_disp_spill``, instantiated in ``hce_top``) are not in the unit synthesis:
1,474 flops per core in Yosys's generic cells (the two register slices 510, the four crossings
about 890), timed only in the flat synthesis, whose reported worst paths do not include them.

Not covered: a unit bench of the pick rules; ``hce_disp_win_chk``'s bound on a lane with
room is checked in the runs above only.
