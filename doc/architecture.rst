Abacus-HCE architecture specification
=====================================

Abacus-HCE is a hash and MAC offload engine. Software writes descriptors into submission rings
in memory and rings a doorbell; the block fetches each descriptor, reads the message bytes over
AXI4, hashes them on one of up to four unified SHA-2/Keccak cores, writes the digest, tag or XOF
output to memory and then a completion record into the queue's completion ring.

This document is the specification of the whole first release; the README's known-issues list
says which parts are not built. The programming model (descriptor and completion layouts, status codes, rings, interrupts,
error policy) is in :doc:`programming`, the registers in :doc:`registers/registers`, the
integration guide in :doc:`integration` and the test plan in :doc:`testplan`. Each unit's
microarchitecture has its own document.

Standards: FIPS 180-4 (Secure Hash Standard), FIPS 202 (SHA-3 Standard), NIST SP 800-185
(SHA-3 Derived Functions), FIPS 198-1 (The Keyed-Hash Message Authentication Code), AMBA AXI and
ACE Protocol Specification (AXI4 and AXI4-Lite). The shared state bank, the dual-lane ("duet")
SHA-256 mode and the shared round-constant storage follow "SHARMONY: Composing SHA-2 and SHA-3
Hardware for Crypto-Agile PQC" (sections 3 and 4), restructured for the clock targets below.

Block diagram
-------------

::

                 aclk domain (bus, 500 MHz)                  |  eclk domain (engine, 400 MHz)
                                                             |
  AXI4-Lite ──► CSR block ──► queue manager ◄──────────┐     |
  (32-bit)      hce_csr       hce_qmgr                 │     |
                    │            │ desc fetch (client 0)     |
                    │            ▼                     │     |
                    │        read DMA ◄── AXI4 AR/R    │     |
                    │        hce_rdma ───────────────┐ │     |
                    │            ▲ data (client 1+2n+l)│     |
                    │            │                   ▼ │     |
                    │        dispatcher ──► engine bridge n ═╪═► engine n: framing ─► core ─► squeeze
                    │        hce_disp   ◄── (async FIFOs)  ◄═╪══ hce_pad    hce_core   hce_squeeze
                    │            │                     │     |       ▲          ▲
                    │            ▼ output (source 1+n) │     |   key store   context store
                    │        write DMA ──► AXI4 AW/W/B │     |   hce_keys    hce_ctx
                    │        hce_wdma                  │     |
                    │            ▲ record (source 0)   │     |   chain and tree sequencer
                    │        completion writer ────────┘     |   hce_seq (beside each core,
                    │        hce_cpl_writer                  |   bridge to core)
                    ▼                                        |
               RAS unit hce_ras (error log, counters, scrubbing, injection)
               interrupts irq_cq_o[q], irq_err_o

Clock domains and resets
------------------------

Two clocks, each with its own active-low asynchronous reset, synchronized inside the block by
``hce_rst_sync`` (asynchronous assertion, synchronous deassertion):

* ``aclk_i`` / ``arst_ni``: AXI4 manager, AXI4-Lite subordinate, CSR block, queue manager,
  read DMA, write DMA, completion writer, dispatcher, RAS unit, key port.
* ``eclk_i`` / ``erst_ni``: engines (framing unit, unified core, squeeze unit), key store,
  context store, chain and tree sequencer.

Every crossing goes through the common cells; there is no other path between the domains.

======================  ===========  ===================================  =====================
Crossing                Direction    Cell                                 Width per core
======================  ===========  ===================================  =====================
job header              a → e        hce_fifo_async, depth 4              eng_job_t
lane 0 message stream   a → e        hce_fifo_async, depth 16             ebeat_t (64-bit data)
lane 1 message stream   a → e        hce_fifo_async, depth 16             ebeat_t (64-bit data)
output beats + status   e → a        hce_fifo_async, depth 16             ebeat_t or eng_sts_t
abort                   a → e        hce_pulse_sync                       1
engine idle             e → a        hce_sync_2ff                         1
key port                a → e        hce_fifo_async (key store)           slot + key + policy
RAS events              e → a        hce_pulse_sync / hce_fifo_async      per source
configuration levels    a → e        hce_sync_2ff (quasi-static)          per field
======================  ===========  ===================================  =====================

Crossing widths: the bus side moves 128 bits at 500 MHz (8 GB/s) in Datacenter-RoT. One shared
128-bit crossing at 400 MHz would carry only 6.4 GB/s, less than the bus; the block therefore
crosses per core and per lane, 64 bits each at 400 MHz (3.2 GB/s per lane, 12.8 GB/s for four
cores), after a downsizer on the aclk side. One SHAKE256 core at its 28-cycle target absorbs
136 bytes per 28 eclk cycles, 1.94 GB/s, so a lane crossing never limits a core.

Units
-----

Each unit's boundary and interfaces; the types are in the shared package ``hce_pkg``.

Queue manager (``hce_qmgr``, aclk)
  Up to eight submission and completion rings in memory (eight in Datacenter-RoT, all working),
  doorbell registers, weighted round-robin between queues with work, descriptor prefetch of up to
  four per queue into a SECDED buffer, completion ring writes with tail update after the record's
  write response, one interrupt per completion queue and the error interrupt, the per-queue
  halt-or-continue policy and restart. Interfaces: CSR block (configuration, doorbells, status);
  read DMA client 0 (``rd_cmd_t`` and the packed stream); dispatcher (``job_t`` out,
  completion in); completion writer (record out, done in).

Read DMA (``hce_rdma``, aclk)
  Up to 16 outstanding 16-beat INCR bursts issued against read-buffer credits (one 16-beat slot
  per burst; 4 KiB SECDED RAM in Datacenter-RoT), bursts split at 4 KiB boundaries, responses
  reordered by ID, unaligned sources realigned into packed streams, SLVERR, DECERR and
  uncorrectable read-buffer ECC carried as poison with the data. Interfaces: one command port and
  one output stream per client (descriptor fetch, each core lane), the AXI4 AR and R channels,
  RAS injection and events.

Dispatcher (``hce_disp``, aclk)
  Checks descriptors (see :doc:`programming`, "Descriptor checks"), completes failed ones at
  once, gives each job to a core (pick stage, then issue stage; context affinity and dual-lane
  pairing of two SHA-224/256 jobs into one core's lanes replace the pick stage's choice), issues
  the job's read commands and the engine job header, turns each job's output into a write DMA
  command, and merges read, engine and write statuses into one completion per job. Interfaces:
  queue manager, engine bridges, read DMA clients 1..2n, write DMA sources 1..n.

Engine bridge (``hce_eng_bridge``, aclk and eclk)
  The per-core crossing listed above, with the bus-to-64-bit downsizer and the per-job first read
  error record.

Padding and framing (``hce_pad``, eclk)
  The engine's job sequencer and byte-oriented padding unit: Merkle-Damgard padding with the
  64-bit or 128-bit length (FIPS 180-4, section 5.1), sponge pad10*1 with the domain suffix of
  SHA-3, SHAKE and cSHAKE (FIPS 202, sections 5.1 and 6; NIST SP 800-185, section 3), bytepad,
  left_encode and right_encode for cSHAKE and KMAC (NIST SP 800-185, sections 2.3 and 4), HMAC
  inner and outer key blocks (FIPS 198-1, section 4) with the inner digest fed back from the
  squeeze unit; per-lane state in dual-lane mode. Interfaces: engine job and lane streams, key
  store request and response, core command and block words, squeeze command, digest feedback.

Unified hash core (``hce_core``, eclk)
  One 25 x 64-bit state bank that serves as the SHA-2 message schedule window and working
  variables and as the 25 Keccak lanes, with parity on every lane; one SHA-2 round per cycle
  for all six SHA-2 functions, with the adders' carry split at bit 32 for two SHA-224/256 lanes
  in lockstep; one Keccak-f[1600] round per cycle with the next rate block absorbed in one cycle;
  a message block buffer; one shared constant ROM addressed by a mode base plus the round
  counter; the chaining update with two adders on a serial load path. Interfaces: core command
  and block words from the framing unit, state to the squeeze unit, midstate load, context save
  and restore, abort and zeroization, parity error and injection.

Squeeze and output (``hce_squeeze``, eclk)
  Digest truncation, XOF squeezing of any length with re-permutation, byte-order conversion
  between SHA-2 big-endian words and little-endian Keccak lanes, the output byte stream with
  backpressure, the digest feedback to the framing unit and the per-lane completion status.

Chain and tree sequencer (``hce_seq``, eclk, one beside each core)
  Chain jobs: up to 255 steps of one hash, each step from a cached prefix midstate, with the step
  counter, a chain index and the previous chain value patched into a one-block template at
  programmed byte offsets. Tree jobs: pairwise reduction of 2 to 4,096 leaves to a root, with the
  node's height and index patched per node, through a node stack in SECDED SRAM that spills to
  memory past its depth, with two node hashes paired in the two lanes of a core where the mode
  allows. It sits between the engine bridge and the core and, for a chain or tree job, takes the
  place of the framing unit's byte stream. Interfaces, microarchitecture and budgets:
  :doc:`seq`.

Context store (``hce_ctx``, eclk)
  64 slots of SECDED SRAM holding a multi-part session: mode, the full SHA-2 chaining state or the
  1600-bit Keccak state, the 128-bit byte count, the partial block not yet absorbed and the
  squeeze position (4 slots at Secure-boot). Save and restore are serialized against jobs in
  flight: a part whose slot is held by a job of its own queue waits for it, one from another
  queue ends with ``ST_CTX_BUSY``; an empty or mismatched slot is ``ST_CTX_INVALID``, an
  uncorrectable word ends the restoring job with ``ST_ECC_CTX`` (:doc:`ctx`).

Key store (``hce_keys``, eclk)
  16 write-only SECDED key slots loaded over the sideband key port or the CSRs; each slot holds a
  key of up to 64 bytes, its length and a policy (one bit per algorithm allowed). Reads of key
  registers return zero. Zeroization clears a slot after its present users drain; a job whose key
  is zeroized while it runs ends with ``ST_KEY_ZEROIZED`` and writes no partial output.

Write DMA and completion writer (``hce_wdma``, ``hce_cpl_writer``, aclk)
  Up to eight outstanding write bursts, byte-unaligned destinations, bursts split at 4 KiB and
  16 beats, BRESP errors reported per command; the completion writer writes each 16-byte record
  only after the write responses of all of its job's data (the dispatcher holds the completion
  until the write DMA's done).

RAS unit (``hce_ras``, aclk)
  Error log FIFO (RAM, address, syndrome class, job), correctable-error counters per RAM,
  background scrubbing of the context and key stores, the injection registers (one or two bit
  flips per protected RAM, lane parity flip in each core) and the error interrupt.

CSR block (``hce_csr``, aclk)
  AXI4-Lite 32-bit subordinate: queue configuration (ring bases and sizes, head and tail,
  doorbells, enable, WRR weight, halt-or-continue policy, restart), interrupt status, enable and
  test, global control and status, version and capability registers.

Common cells (``rtl/common``)
  RAM wrappers (one and two port), SECDED encoder, decoder and RAM wrapper with injection,
  synchronizers, reset synchronizer, pulse synchronizer, clock gate, asynchronous and synchronous
  FIFOs, round-robin and weighted round-robin arbiters, credit counter, register slice
  (:doc:`common`).

Engine job interface and dual-lane pairing
------------------------------------------

The contract between the dispatcher (with its engine bridge) and one engine. It holds for every
engine, however early the engine starts a job; the dispatcher relies on nothing else.

Job headers (``eng_job_t``, one FIFO per core, taken in order)
  * ``paired = 0``: a whole-core job (any opcode and mode); ``lane = 0``; its message bytes
    come on lane 0's stream.
  * ``paired = 1``: a dual-lane SHA-224 or SHA-256 ``OP_HASH`` job for lane ``lane``; its
    message bytes come on that lane's stream. A pair issued together is two consecutive
    headers, lane 0 first, both with ``paired = 1``. The two jobs may come from the same or from
    different queues, may differ in mode (SHA-224 with SHA-256) and in length.
  * The engine takes headers in order and never starts a job before every earlier header's job
    has started. A whole-core header starts only when both lanes are free.

Passes
  The engine never idles between passes that it has work for: the next pass's configuration is
  taken while the current pass runs, its first block is collected during the current
  compression or permutation, and it starts in the cycle after the current one's last round
  (the overlap is specified per unit in :doc:`core`, :doc:`pad` and :doc:`squeeze`). In
  dual-lane mode each compression runs the lanes that hold a block; a lane whose job has
  finished (its final block compressed) or that has no job does not hold back the other
  (the lane mask changes per compression), so one lane's length field may spill into an extra
  block while the other lane has finished.

Returns (output beats and ``eng_sts_t`` on one FIFO per core)
  Output beats carry their lane; the beats of one job lane are contiguous and followed by that
  lane's status. The returns of one lane come in that lane's dispatch order; the returns of
  the two lanes interleave job by job in any order (a short job in lane 1 may complete before a
  long job in lane 0 that was dispatched first). A whole-core job returns on lane 0.

Abort (per lane) and queue abort
  The engine's abort input has one bit per lane. Bit ``l`` ends the job of lane ``l`` (and any
  job queued behind it in the engine for that lane) with ``ST_ABORTED``, drops its input and
  zeroizes that lane's state; the other lane's job goes on and completes correctly. A
  whole-core job is ended by bit 0. ``CTRL.ABORT`` sets both bits of every core. Disabling a
  queue sends a queue abort (one pulse per queue) to the cores that hold a job of that queue.
  A queue disable ends that queue's framed jobs in the engine with ``ST_ABORTED`` (those its
  framing unit holds, before their squeeze command: :doc:`disp`, "Abort and queue abort");
  its chain and tree jobs run to their end. A job of another queue in the same lane, in front
  or behind, completes correctly.

Errors in one lane
  Poison in a lane's stream, a parity error confined to a lane's half of the state bank, or any
  other error status of one lane's job ends that job only; the other lane completes correctly.
  A parity error in a lane that both lanes share ends both.

Pairing (dispatcher)
  Two eligible jobs (``OP_HASH``, SHA-224 or SHA-256, ``FLAG_NO_PAIR`` clear, descriptor checks
  passed) are paired into one core's two lanes; so are two SHA-256 plain-form ``OP_CHAIN`` jobs
  (a chain job pairs only with another chain job, :doc:`seq`). Pairing is opportunistic: a lone
  eligible job waits for a partner for at most ``PAIR_WAIT_CYCLES`` aclk cycles, or
  ``PAIR_WAIT_FETCH_CYCLES`` while a descriptor submitted behind it has not reached the
  dispatcher (``hce_disp`` parameters, specified in :doc:`disp`), and never while a core is
  idle and no other job is waiting behind it; it then runs alone (``paired = 0``). A job that waits never blocks a job of another queue
  that can run. A ``FLAG_FENCE`` descriptor holds only its own queue: it waits until every
  earlier job of its queue has completed, while other queues' jobs are dispatched.

Job flows
---------

Hash (``OP_HASH``, SHA-2, SHA-3, fixed-output SHAKE)
  Doorbell → descriptor fetch → check → core pick → read command of the message → engine: one
  pass (core command with the algorithm's IV, padded blocks, squeeze command with the output
  length) → output beats → write DMA command at the destination → status → write done →
  completion record → completion tail update → interrupt if requested.

XOF (``OP_HASH`` with SHAKE, cSHAKE; ``OP_MAC`` with KMACXOF)
  As hash; for cSHAKE a first read command fetches N and S from the descriptor's customization
  address, and the framing unit prefixes bytepad(encode_string(N) || encode_string(S), rate).
  The squeeze unit produces exactly the output length, re-permuting after each rate block.

MAC (``OP_MAC``)
  HMAC-SHA2: the framing unit requests the key slot (policy checked), runs the inner pass on
  (K0 ⊕ ipad) || message, receives the inner digest back from the squeeze unit and runs the
  outer pass on (K0 ⊕ opad) || inner digest. KMAC: one pass on
  bytepad(encode_string("KMAC") || encode_string(S), rate) || bytepad(encode_string(K), rate) ||
  message || right_encode(L), L = 0 for KMACXOF.

Chain (``OP_CHAIN``)
  The sequencer reads the template (one block) and the first chain value, then for each step
  patches the big-endian step counter and the chain value into the template, starts the core
  from the cached prefix midstate (context slot) and feeds the result back as the next chain
  value; the last value is written to the destination. Independent chains of one queue or of
  several queues pair into the two lanes of a core.

Tree (``OP_TREE``)
  Leaves are read in order and hashed pairwise as they stream in; each node digest is pushed
  onto the node stack, and whenever the top two entries are at the same height they are popped,
  patched into the node template with the node's address, hashed and pushed one level up
  (:doc:`seq`). The stack spills to memory beyond its depth. The root is written to the
  destination.

Multi-part (``OP_INIT``, ``OP_UPDATE``, ``OP_FINAL``, ``OP_SQUEEZE``)
  INIT starts a session in a context slot and absorbs its source; UPDATE restores, absorbs and
  saves; FINAL restores, absorbs, pads and writes the output (with ``FLAG_KEEP_CTX`` on an XOF it
  saves the squeeze position); SQUEEZE restores a saved XOF context and continues its output.
  Whole blocks are absorbed as they arrive; the partial block is saved with the context.

Cycle budgets
-------------

The specification's limits (Datacenter-RoT): SHA-512 at 88 eclk cycles or fewer per 1024-bit
block per core; dual-lane SHA-256 at two 512-bit blocks per 72 eclk cycles or fewer per core;
SHAKE256 at 28 eclk cycles or fewer per 1088-bit block per core; four concurrent 4 KiB SHAKE256
jobs with 100-cycle memory keeping read data valid on at least 75% of aclk cycles; a 64-byte
SHA-256 job on an idle engine with 20-cycle memory in at most 320 aclk cycles from doorbell to
completion record; 16 SHA-256 chains of 15 steps with a cached midstate in 2,500 eclk cycles or
fewer. A rate counts every block the core compresses or permutes, the padding block included,
in the steady state of back-to-back 4 KiB jobs. The budgets below are the design's allocation;
the measured figures are in the README with the make target that measured them.

Per block, one core (eclk cycles)

==================================  ======  =========================================  ======
Work                                Rounds  Other cycles (unit and stage)              Limit
==================================  ======  =========================================  ======
SHA-512, 1024-bit block             80      ≤ 8: core load of the block buffer into    88
                                            the schedule window (overlapped),
                                            chaining update (two serial adds,
                                            overlapped with the next block's first
                                            rounds), round pipeline fill
                                            (precompute stage)
Dual SHA-256, two 512-bit blocks    64      ≤ 8: as SHA-512                            72
SHAKE256, 1088-bit block            24      ≤ 4: absorb of the collected block into    28
                                            the lanes (1), permutation start (1),
                                            idle margin (2)
==================================  ======  =========================================  ======

The framing unit supplies one 64-bit block word per cycle: a SHAKE256 block of 17 words is
collected in 17 cycles while the previous block's 24 rounds run, so the absorb path, not the
input, sets the rate.

64-byte SHA-256 latency (aclk cycles; 20-cycle memory; engine time at 1.25 aclk per eclk). The
20-cycle memory is defined exactly as: the first R beat of every read burst is handed over 20
aclk cycles after the burst's AR handshake, the B response of every write burst 20 aclk cycles
after the handshake of its last W beat, and no other stall (ARREADY, AWREADY, WREADY high, the
beats of a burst back to back). The latency counts from the AXI4-Lite W handshake of the
doorbell to the B handshake of the completion record, with every pipeline stage added for
timing inside it. The split below was traced cycle by cycle by a probe simulation outside the
suite, whose memory answered writes 20 cycles after the AW handshake (about 2 cycles less per
write than the memory above); the total is measured by ``make test`` (``HceLatencyTest``;
README, "Measured results"), which builds the memory above and checks every burst against it.

=============================================================  =======
Step (unit, stage)                                              Cycles
=============================================================  =======
Doorbell W handshake to SQ_TAIL register (CSR block)                 1
SQ_TAIL to descriptor read command (queue manager)                   2
Command to AR (read DMA split and AR slice)                          2
Memory latency to the first R beat, then 3 more beats               23
Last R beat to last stream beat (read DMA buffer, realign)           6
Last beat to job at the dispatcher (prefetch buffer, SECDED)         3
Job to engine header and read command (dispatcher)                   2
Data read: command to AR, memory, first R, drain (read DMA)         28
Crossing to eclk (bridge)                                          4.75
Framing to the first block word, 8 block words (framing unit)     11.25
Two SHA-256 compressions of 65 cycles plus 2 (core)                165
Capture to first output beat (squeeze unit)                        2.5
Crossing to aclk (bridge)                                          3.5
Write command, 4 beats, AW (retire path, write DMA)                  9
Write response, 20-cycle memory, done (write DMA)                   23
Completion: record command (queue manager, completion writer)        3
Record beats, AW, write response (write DMA)                        27
Total                                                              316
=============================================================  =======

The core's two compressions are half of the total. The remaining margin is small; cuts not
made: starting SHA-256 round 0 on the block's first word instead of its eighth (about 9
cycles, core) and preparing the completion record while the digest write is in flight (about
10 cycles, retire path, queue manager, completion writer, write DMA). The read and write DMAs'
command FIFOs pass a command through when empty.

Read bandwidth, four 4 KiB SHAKE256 jobs, 100-cycle memory
  Bytes in flight needed: 100 cycles x 16 bytes = 1,600; the read DMA holds 16 bursts x 256
  bytes = 4,096 in flight, so the AXI read channel is never starved by credits. Four cores at
  28 eclk per 136 bytes absorb 4 x 136 / 28 x 0.8 = 15.5 bytes per aclk cycle, 97% of the
  16-byte bus: read data is then valid on about 97% of cycles, above the 75% limit, provided the
  drain of the read buffer keeps one beat per aclk cycle and each core's lane crossing (8 bytes
  per eclk, 6.4 bytes per aclk) never backs up.

16 SHA-256 chains of 15 steps with a cached midstate
  240 one-block compressions. Four cores with both lanes paired compress eight blocks per
  72 eclk cycles: 240 / 8 x 72 = 2,160 cycles, plus about 100 cycles of template reads and
  result writes, within the 2,500-cycle limit. Without pairing the same work needs 4,320 cycles:
  chain steps must pair.

Reliability
-----------

Every internal RAM is SECDED-protected through ``hce_secded_ram`` (read buffer, descriptor
prefetch buffer, write buffer, context store, key store, tree node stack): a single-bit error is
corrected and counted, a double-bit error poisons the data that carries it and ends only the
affected job with the RAM's status code. The core's state bank lanes carry parity, generated on
write and checked on every use; a parity error ends the job on that core with
``ST_STATE_PARITY``. Error-injection CSRs flip one or two bits of the next write of each RAM and
the parity of one lane. Each error writes a completion status and an error-log record and applies
the queue's halt-or-continue policy; other queues go on.

Configurations
--------------

==========================  ===============  ============
Parameter                   Datacenter-RoT   Secure-boot
==========================  ===============  ============
Cores                       4                1
Queues                      8                2
Contexts                    64               4
Key slots                   16               2
AXI data width              128              64
Outstanding reads           16               2
Read buffer                 4 KiB            512 bytes
Outstanding writes          8                2
Tree stack entries          256              64
==========================  ===============  ============

Both are named parameter sets in ``hce_pkg`` (``CFG_DATACENTER_ROT``, ``CFG_SECURE_BOOT``),
selected by ``hce_top``'s ``Config`` parameter; every unit checks its parameters at elaboration.
