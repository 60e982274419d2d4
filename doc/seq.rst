Chain and tree sequencer microarchitecture
==========================================

This document specifies the chain and tree sequencer (``hce_seq``, one per core, eclk). It was
written before the RTL; the part of it that is built, and where the RTL departs from it, is in
"Built in this release" below. The software view, with the descriptor views ``desc_chain_t``
and ``desc_tree_t``, the step and node definitions, the limits, the checks and the statuses, is
in :doc:`programming`, "Chain and tree jobs"; this document does not repeat it. The reference
model of both job types is ``dv/model/hce_seq_model.py``.

Standards: FIPS 205 (Stateless Hash-Based Digital Signature Standard), RFC 8554
(Leighton-Micali Hash-Based Signatures), RFC 8391 (XMSS: eXtended Merkle Signature Scheme),
FIPS 180-4 (Secure Hash Standard), FIPS 202 (SHA-3 Standard).

Place in the engine
-------------------

One sequencer sits beside each core, in eclk, between the engine bridge and the core. For a
chain or tree job it replaces the framing unit's byte stream: it takes the job header and the
lane streams from the bridge, builds every padded block itself, drives the core's command,
block and midstate ports, takes the final state from the core, and sends the job's output (and
spill data) on the engine's output path. Every other job passes it by.

Interfaces this needs beyond the present engine, to be built with the unit:

* Job header: the dispatcher forwards bytes 32..63 of a chain or tree descriptor (the view)
  and ``ctx``, ``src`` length and ``dst`` with the header.
* Core: a one-cycle midstate load (``core_mid_t`` on ``mid_core_*``: the eight chaining words
  of each lane, or of SHA-512, in one cycle, from the sequencer's midstate register) and a
  one-cycle block load (``core_blk_t`` on ``blk_core_*``: a whole padded block into the block
  buffer). Both are built in the core (:doc:`core`) and driven by the sequencer.
* Final state: the sequencer reads the core's ``core_sqz_state_o`` at ``ST_PRESENT`` directly
  (the squeeze unit's output stream is not on the step path).
* Refill reads: one more read DMA client per core (refill), requested by the sequencer through
  a request crossing (eclk to aclk, ``hce_fifo_async``, depth 2) to the dispatcher, which
  turns each request into a read command; the data returns on that client's stream.
* Spill writes: spill beats on the core's output crossing, marked as spill with their area
  offset; the dispatcher's retire path turns them into write DMA commands on the core's write
  source. The completion record waits for their write responses as for any output.
* Context store: a read of the chaining value of slot ``ctx`` (``SEQ_PRE_CTX``) with the
  slot's mode, byte count and partial-block count for the validity check.

Reads of a job (issued by the dispatcher at dispatch, on the core's lane clients, in order):
the prefix block (``SEQ_PRE_MEM``) and the template as one read at ``tmpl_addr``, then the
source. A SHA-256 plain-form tree job reads its left half of the leaves on lane 0's client
(after the template, which fills both lanes' images) and its right half on lane 1's.

Blocks
------

=======================  =========================================================================
Block                    Function
=======================  =========================================================================
check stage              the sequencer checks S1 to S4 of :doc:`programming`, two register
                         stages: field ranges and widths, the pairwise overlap compares of
                         up to five byte intervals (ten 8-bit compares), the fit of the
                         counter and index, and the spill size (a priority encoder for
                         ceil(log2 N), a table of C by node words, one small product)
template image           one per core, 256 bytes in registers (``hce_seq_img``): while both
                         lanes run SHA-256, bytes 0 to 127 are lane 0's share and 128 to 255
                         lane 1's (two blocks each); a SHA-512 job (two blocks) or a SHAKE256
                         job (one rate block) of lane 0 has all of it; filled once per job
                         from the template stream with the padding already in place (the
                         total length is known from the prefix and ``tmpl_len``); the next
                         job's template waits in the lane stream's crossing FIFO (128 bytes)
                         and the read buffer until the image is free
patch masks              per patch, from the offsets: one byte mask per field (counter, index,
                         value, a popped word's bytes), each bound a thermometer code
patch path               one byte rotator per share (``hce_seq_patch``: seven stages over
                         lane 1's 128-byte share, eight over lane 0's 256 bytes), its amount
                         per field and job, used for each n-byte value in turn: a leaf pair
                         after the capture, the popped left child word by word as the stack
                         reads it, the fresh result (the core's state, big-endian words to
                         bytes by wiring, truncated to n) in a chain step's capture cycle; the
                         counter, height and index bytes through 4:1 byte selects; the merge
                         under the patch masks. Size: "Storage and area" below
midstate register        per lane 256 bits (lane 1, SHA-256) or 512 bits (lane 0); loaded once
                         per job from the prefix compression or the context store
value register           per lane 64 bytes (lane 0) or 32 bytes (lane 1, SHA-256): the first
                         chain value from the stream, each pass's result, a carried leaf or
                         node, the output beats
leaf buffer              one per core, 136 bytes in registers (``hce_seq_leaf``: two 64-byte
                         leaves and one stream beat), a byte queue filled from lane 0's stream
                         while the core compresses, read in place by the patch, popped by one
                         or two leaves
node FIFO                split SHA-256 tree only: 16 words of 64 bits in registers
                         (``hce_seq_nfifo``), a node in W = ceil(n / 8) of them, the leaf
                         pairs' parents from lane 1 to lane 0
node stack               one ``hce_secded_ram`` per core, 64 words of 64 bits plus 8 check bits
                         (the configuration's tree stack entries divided by its cores), single
                         port; a pop gives its words one a cycle to the image (no node
                         register); the stack controller, spill and refill queues
step and node control    per lane: the step counter, or the node's height z and position p, the
                         part's level counts, the push, pop and carry decisions; the XMSS-form
                         PRF schedule
pass counters            passes and paired passes per core, for the pairing-rate figures
=======================  =========================================================================

Chain step pipeline
-------------------

The next step's block holds this step's output, so a chain cannot collect its next block
during the compression as a bulk hash does; what the sequencer can prepare ahead it does: the
template image with its padding (once per job), the next counter value and its rotated bytes
(during the compression), and the midstate (a register). Per step (eclk cycles, plain form,
a one-block template, SHA-256 in both lanes or SHA-512 alone):

=====  =======================  ====================================================================
Cycle  Unit                     Work
=====  =======================  ====================================================================
0..    core                     rounds 0 to 63 (SHA-256) or 0 to 79 (SHA-512); chaining update
                                steps 1 to 3 in the last three rounds
+1     core                     chaining update step 4 (``ST_SHA_UPD``): the final state is complete
+2     core, sequencer          ``ST_PRESENT``: the sequencer captures both lanes' states
+3     sequencer                patch: the captured value, truncated to n, rotated to ``cv_off`` and
                                merged with the image and the counter bytes; block register
+4     sequencer, core          one-cycle midstate load and one-cycle block load (the pass
                                command with them)
+5     core                     block start (working variables from the midstate, round-0
                                precompute); round 0 in the next cycle
=====  =======================  ====================================================================

Overhead: 5 cycles per step above the rounds (69 per SHA-256 step pair, 85 per SHA-512 step);
the limit is 8 cycles of overhead per step above the compression. A two-block template (up to
119 bytes in SHA-256, 239 in SHA-512) is patched in both blocks at once; its second block
enters the block buffer during the first block's compression and follows with the core's usual
1-cycle block change.
SHAKE256: the block (prefix-less, one rate block) is absorbed into the all-zero state in round
0's cycle; 24 rounds plus capture and patch, about 27 cycles per step. The last step's value
goes to the output path instead of the patch path.

XMSS form: the PRF calls of a step do not depend on its chain value (only on the counter), so
they run ahead. In SHA-256 the job takes both lanes: lane 1 computes the key and the mask PRFs
of step k + 1 (one midstate block each) while lane 0 computes F of step k (two blocks from the
IV: toByte(0, 32) || KEY, then the masked value and the padding), two passes per step. In
SHA-512 and SHAKE256 the calls run one after another: two PRFs and F (two blocks in SHA-512, one
in SHAKE256) per step; a tree node takes three PRFs and H (three SHA-256 or SHA-512 blocks, one
SHAKE256 block).

Midstate reuse
--------------

``SEQ_PRE_MEM``: the prefix block arrives first on the lane stream and is compressed from the
IV once, in the job's first pass; the resulting chaining value (not truncated) goes to the
midstate register. ``SEQ_PRE_CTX``: the context store's chaining value of slot ``ctx`` goes
to the register at job start (checked for mode, a non-zero whole-block byte count and no
partial block; ``ST_CTX_INVALID`` otherwise, before the first hash). The padding of every step
counts the prefix bytes (the context's byte count for ``SEQ_PRE_CTX``), so the template image's
length field is fixed for the job. The register is loaded into the core at every step and node
(and every PRF call of the XMSS form); F and H of the XMSS form start from the IV.

Tree reduction order
--------------------

The tree is the one defined in :doc:`programming` (levels, an odd level's last node carried up
unchanged). The sequencer computes it in post-order with a stack, one *part* at a time per
lane:

* Unsplit job (one part, lane 0): the leaves [0, N), up to the root at height H.
* Split job (SHA-256 plain form without ``FLAG_NO_PAIR``): with K = 2^(H-1), part 0 (lane 0)
  the leaves [0, K) up to node (H - 1, 0) and part 1 (lane 1) the leaves [K, N) up to node
  (H - 1, 1); then the root in lane 0. K is the largest power of two below N, so part 0 is
  always a perfect subtree.

Per part, with c_z = ceil(N / 2^z) (an add and a shift of N)::

    for each input of the part: the next leaf pair (2q, 2q + 1), or a last single leaf
        pair:   v = hash of node (1, q) from the two leaves
        single: v = the leaf, taken as node (1, q) (carried, not hashed)
        (z, p) = (1, q)
        loop
            if z is the part's top height: the part's result is v; stop
            if p is odd:   pop the left sibling (z, p - 1); v = hash of node (z + 1, p >> 1)
            elif p + 1 < c_z: push (z, p, v); take the next input
            else:          (z, p) = (z + 1, p >> 1)   -- the last node of an odd level, carried

Only left children wait on the stack, at most one per height from 1 to the part's top height
minus 1: the stack of a part never holds more than D = top - 1 nodes (H - 1 unsplit, H - 2 per
part split). The (z, p) of every stack entry follows from the part's position in its input and
is not stored. The node's height field value (z or z - 1) and index value (B >> z) + p are
computed a pass ahead from (z, p).

Pairing: the two parts run in lockstep passes of the core, node i of part 0 with node i of
part 1. Two parts, rather than two nodes of one post-order (siblings, or a node and the next
leaf pair), because in one post-order the next node mostly needs the result of the one before,
and two results of one order finishing in the same pass would reach the stack out of order;
the two halves are independent by construction and each keeps a plain stack. When one part
has no node left the other runs alone, and the root runs alone. A power-of-two tree has
2^(H-1) - 1 nodes per part, so N - 2 of its N - 1 nodes run paired (4,094 of 4,095 for 4,096
leaves, 99.98 %). A tree whose right part is small runs paired only
for that part's node count: the model (``SeqResult.pairing_rate``) gives the figure per job.

Node stack
----------

Entry format
  One 64-bit word plus 8 SECDED check bits (the extended Hamming code of ``hce_secded_ram``).
  A node of n bytes takes W = ceil(n / 8) consecutive words (2 for n = 16, 4 for 32, 8 for 64),
  its bytes in memory order from the first word's byte 0, the unused bytes of its last word 0.
  No height, index or valid bit is stored.

Partitioning
  One RAM per core of S = tree stack entries / cores words: 64 in Datacenter-RoT (256 / 4) and
  64 in Secure-boot (64 / 1). A split job gives each lane half of it (words 0..31 to part 0,
  32..63 to part 1); an unsplit job uses all 64. A part holds C = floor(share / W) nodes in the
  RAM: C = 16, 8, 4 for n = 16, 32, 64 split, and twice that unsplit.

Window, spill and refill
  The RAM holds the top min(depth, C) nodes of a part's stack, logical position d in slot
  d mod C (words (d mod C) x W to + W - 1 of the part's share). A push at depth d >= C first
  moves the node at position d - C, which occupies the slot the push needs, to the spill area
  at offset (d - C) x 8W of the part's area (a spill write of 8W bytes through the write DMA),
  then writes the new node. A pop that leaves depth d' >= C requests the node at position
  d' - C back (a refill read of 8W bytes through the read DMA) into the slot the pop freed. The
  sequencer issues a refill of a position only after the write response of the spill of the
  same position (a per-part count of spill writes done), so a refill never overtakes the write
  that it reads. A refilled node is needed only after C more pops, that is after at least C
  passes (C >= 4): more than a memory round trip at the specified latencies; a late refill
  stalls its lane, nothing else.
  The area needed per part is R = max(0, D - C) x 8W bytes, the formula of :doc:`programming`.
  Spill and refill are reached by legal jobs in both configurations: 4,096 leaves of 32 bytes
  in SHA-256 (split, D = 10, C = 8: two nodes per part) and 1,024 to 4,096 leaves of 64 bytes
  in SHA-512 (D = 9 to 11, C = 8), among others.

Spill and refill interfaces (design; what is built is in "Built in this release")
  Window registers (``hce_seq_stack``): the depth d in nodes, the word address of slot d mod C
  (advanced by W, wrapped at C x W: no modulo), the offset (d - C) x 8W (advanced by 8W), and C
  from a table of W (64, 32, 21, 16, 12, 10, 9, 8 for W = 1 to 8). As built, a split tree's
  lane 0 keeps its nodes of height 2 and up on all 64 words ("Built in this release": C =
  floor(64 / W), at least 16 for n up to 32, against a depth of at most H - 2 = 10), so it never
  spills and does not use the area the programming model asks of it; an unsplit tree's stack
  is the part stack above, in all 64 words.
  Spill: a push at d >= C reads the W words of slot d mod C one at a time (a RAM read, the word
  then held in the RAM wrapper's output register until taken) and sends them on the stack's
  spill port (``hce_pkg::spill_beat_t``: the area offset, one word, ``last`` on word W - 1),
  then writes the new node. An uncorrectable word read by a spill ends the job with
  ``ST_ECC_STACK``, as a pop's does.
  Spill done: one status per spill write, in issue order (``spill_done_valid_i``,
  ``hce_pkg::status_e``: the write DMA's done of the spill's command); the stack counts the
  spills in flight, and the first failing done sets its error with that status (``ST_WR_*``).
  Refill: a pop that leaves d' >= C queues a refill of position d' - C (offset (d' - C) x 8W,
  into the slot the pop freed). The request (``hce_pkg::rf_req_t``: offset, bytes) goes out
  only while no spill is in flight: the spill of the same position has had its write response.
  The data (``hce_pkg::rf_beat_t``: a word, ``last``, ``poison``, ``status``) lands in request
  order, W words into the slot; a poisoned word sets the error with its status (``ST_RD_*``).
  Waits: a pop waits while its node has still to land; a push at d >= C waits until every
  refill has landed (its spill reads the slot of the lowest position). After an error or an
  abort no new spill or refill is started and refills not yet requested are dropped; a spill
  that has begun sends all its words. The stack's ``quiet_o`` (no spill in flight or running,
  no refill outstanding) holds the job's status back, so that no spill done or refill word of
  a job reaches the next.
  Crossings, per core (``hce_disp_spill``, beside the engine bridge, each an
  ``hce_fifo_async`` of 4 words, the cell's smallest depth): spill words (eclk to aclk), spill
  write responses (aclk to eclk, a status each), refill requests (eclk to aclk) and refill
  words (aclk to eclk). The spill words need no order with the bridge's returns: the job's
  status leaves the engine only after every spill write's response.
  Dispatcher, aclk: ``hce_disp_spill`` keeps the spill area's base (``spill_addr`` of the tree
  header that enters the core's bridge) and registers each spill word with its write address,
  base + offset. The retire path turns a node's first word into a write DMA command of 8W
  bytes on the core's write source (never inside an output's words, nor an output inside a
  spill's) and forwards the words; a FIFO of the kinds of the write commands (spill or
  output), in issue order, sorts the write DMA's dones (in command order per source): a
  spill's goes to the spill done crossing, an output's to the completion as before. The
  refill unit makes each request a read command of 8W bytes at base + offset, ``last`` set,
  and cuts the stream into 64-bit words with the read DMA's poison and status.
  Read client: the refill reads use the core's lane 1 read client, not a client of their own.
  One more client per core would make ``NumClients`` 13 at Datacenter-RoT and 4 at
  Secure-boot: the read DMA's parameter check allows 9, and its reservation keeps a slot for
  every client that holds none (:doc:`rdma`, "Reservation", "Response time-outs"), so its
  spare slots, which are also the quarantine's room (NumSlots - NumClients), would fall from 7
  to 3 at Datacenter-RoT (four busy lane clients then have 7 slots, below the 7.6 of
  "Bandwidth for the 75% target") and from 1 to 0 at Secure-boot (every response time-out
  would report AXI_STUCK, and a client that holds a slot could not take a second: one burst in
  flight per lane stream instead of two). A tree job that may spill (``spill_len`` needed
  above 0, ``disp_job_t.spill`` from the dispatcher's check) runs in lane 0 and does not use
  lane 1's stream; the dispatcher's window issues no other job to its core from its pick to
  its status (``hce_disp_win``, ``spill_hold``), so no other job's read is on that client
  meanwhile, and earlier jobs' lane 1 streams have ended before the sequencer takes the core.
  The refill unit (``hce_disp_spill``) drives the client's commands and takes its stream from a
  refill command to that read's last beat (``a_rd_mode_o``, which steers the client between
  the bridge and the refill unit in ``hce_top``); the words cross to the engine on a crossing
  of their own, so the bridge's lane 1 stream, its read-error FIFO and its reset accounting
  never see a refill. The cost is that such a tree's core takes no next job while the tree
  runs (its reads are not prefetched behind it); a tree that spills runs for hundreds of
  thousands of cycles, against a next job's read of a few hundred.

Bandwidth
  A pass needs at most one pop and one push per lane, W words each (16 words per pass at
  most: two lanes of W = 4, or one lane of W = 8) of a single-port RAM, within the 64 or 80
  rounds of the compression. The left child of the next node is read into a register during
  the compression (the next node's need is known at its start); the push of a result is
  written during the next compression.

ECC
  A single-bit error is corrected and counted (a RAS event); a double-bit error read by a pop
  ends the tree job with ``ST_ECC_STACK`` and no output, the completion record's detail naming
  the node stack (``RAS_SRC_STACK``), the core and the failing word; other jobs go on. The
  RAM's injection masks come from the RAS unit's injection registers and apply to node writes
  and pop reads only (not to scrub accesses), so that an armed injection reaches a job. The
  stack has no fill after reset (a pop reads only words its job pushed, the scrubber only live
  words), so a write injection is taken by the next push at any time after reset.
RAS ports (``hce_seq_stack``, passed through ``hce_seq`` to ``hce_engine``, eclk)
  ``ras_stk_inj_wr_i``/``ras_stk_inj_wmask_i`` and ``ras_stk_inj_rd_i``/``ras_stk_inj_rmask_i``
  (codeword-wide masks, levels held by the injector until ``stk_ras_inj_done_o``), the access
  strobes ``stk_ras_inj_wr_acc_o`` and ``stk_ras_inj_rd_acc_o`` (a node write, a pop read in
  this cycle: the accesses that take a mask, decoded from the operation state, so that the RAS
  unit enables only one core's stack in a cycle where several access), the scrub
  request ``ras_stk_scrub_valid_i``/``ras_stk_scrub_ready_o`` with ``ras_stk_scrub_addr_i``,
  and the error report ``stk_ras_err_valid_o`` with ``stk_ras_err_o`` (``hce_pkg::stk_err_t``:
  corrected, uncorrectable, found by the scrubber, word address), one registered pulse per
  read with an error, a pop's or the scrubber's.
Scrubbing
  A scrub request for a live word (below the stack pointer) is granted only in a cycle in
  which no push or pop runs, starts or waits; the scrubber then holds the RAM's one port for
  its read, its decode and, for a corrected word, its write-back (3 or 4 cycles). A push or
  pop that the step control issues meanwhile is held pending (``busy_o`` high) and starts
  when the scrubber lets go, so no node word is written between a scrub read and its
  write-back: the write-back never races a push or pop, and the delay of one node operation is
  at most 4 cycles per scrub (at most one scrub per SCRUB_CTRL.INTERVAL, 16 cycles or more). A
  request for a word that holds no node is granted in its cycle with no access. An
  uncorrectable word found by the scrubber is reported (``scrub`` = 1) and left as it is; the
  pop that reads it ends the job.

In-flight pairing
-----------------

Two chain jobs
  The dispatcher pairs two SHA-256 plain-form chain jobs (``FLAG_NO_PAIR`` clear; a chain job
  pairs only with another chain job) into one core as it pairs two SHA-224/256 hash jobs
  (:doc:`architecture`, "Engine job interface and dual-lane pairing"). The sequencer runs
  their steps in lockstep passes, each lane from its own midstate, template image and
  counter. A lane whose job has ended (its last step done, or an error) is masked; the other
  lane goes on alone to its end.
Two tree nodes
  The two parts of a split tree job, as above.
XMSS form in SHA-256
  The PRF calls of the next step or node in lane 1 beside F or H in lane 0, as above.

The pass counters count, per core, the passes of chain and tree jobs and those with both
lanes busy; the top-level tests print ``top_chain_pairing_rate`` and ``top_tree_pairing_rate``
from them (percent of step or node passes that ran paired).

Cycle budgets
-------------

Targets (Datacenter-RoT, eclk): ``top_chain_16x15_eclk`` at most 2,500 (16 SHA-256 chain jobs
of 15 steps with a cached midstate, submitted together, doorbell to the last completion
record) and ``top_tree_sha256_eclk_per_node`` at most 40 (one 4,096-leaf SHA-256 tree, n = 16,
one block per node with a cached midstate, one core, doorbell to completion record, divided by
4,095). The step allocation is at most 3 cycles above the 64 rounds of a SHA-256 step.

A paired SHA-256 step, from the core's pipeline (:doc:`core`, "Sequencer", "Second chaining
register set" and "Pass overlap") and the sequencer's (``hce_seq_ctl``, ``hce_seq_pair``).
Cycle 0 is round 0 of step k in both lanes; the next step's command and midstate are in the
core before its capture, so only the block waits for the result:

=======  ===========================  ===========================================================
Cycle    Core                         Sequencer, both lanes
=======  ===========================  ===========================================================
0..63    ``ST_SHA_RUN``, rounds 0-63  after step k's block load: step k + 1's command (lanes
         (chaining update steps 1-3   ``11``, ``CINIT_MIDSTATE``) into the core's waiting pass;
         in rounds 61-63)             then its midstate (lanes ``11``) into the second chaining
                                      register set, free from the round-0 cycle on
64       ``ST_SHA_UPD``: update       --
         step 4, final state done
65       ``ST_PRESENT``: both halves  capture, and in the same cycle the patch: each lane's
         offered and captured; the    offered half, truncated to n, rotated to ``cv_off`` and
         waiting pass is promoted     merged with the image and the next counter bytes into
                                      the image register
66       ``ST_LOAD``: the chaining    block load of both lanes in one cycle (lanes ``11``)
         registers take the set
67       ``ST_WAIT``: block start     --
68       round 0 of step k + 1
=======  ===========================  ===========================================================

So a paired step costs 68 cycles, 4 above the 64 rounds (the chaining update's last step,
the capture with the patch, the block load, the block start), for both lanes (34 per chain
step). The core starts a promoted ``CINIT_MIDSTATE`` or ``CINIT_RESTORE`` SHA-2 pass in
``ST_LOAD`` at once (it has nothing to do in ``ST_INIT``); the patch in the capture cycle runs
from the core's chaining registers through the truncation wiring, the byte rotator and the
merge into the image register (not timed). The allocation of 3 cycles above the rounds needs
one cycle less: the block loaded into the core in the capture cycle itself (the patch path
continued into the block buffer) and the block started in ``ST_LOAD`` with its working
variables from the second set, as an overlapped start takes them; neither is built (a known
issue).

16 chains of 15 steps on four cores (SLH-DSA F with n = 16, a 38-byte template, the prefix
block from memory, ``SEQ_PRE_MEM``), per core two pairs one after the other, each a prefix pass
and 15 steps:

================================================================  ==========
Work                                                                  eclk
================================================================  ==========
Two pairs per core: 2 x (1 prefix pass + 15 steps) x 68              2,176
Doorbell to the first pass, the second pair's image fill, the           250
last value to the last completion record (the rest of the
unpaired design's measurement, 4,634 - 64 x 70 = 154, and the
prefix pass's start and its template after it, per pair)
Total                                                                 2,426
================================================================  ==========

Measured (``make test``, Datacenter-RoT, seed 1): ``top_chain_16x15_eclk`` 2,355 in
``HceSeqChainPerfTest`` (one queue) and 2,430.8 in ``HceChainPerfTest`` (two jobs per queue,
``top_chain_pairing_rate`` 100 %), against the limit of 2,500: a margin of 6 % and 3 %.
Unpaired, each core ran 64 passes of 70 cycles (4,634 measured).

4,096-leaf SHA-256 tree (n = 16, SLH-DSA H, 54-byte template, one block per node), as built
(lane 1 the leaf pairs, lane 0 the nodes above them, "Built in this release"): 2,048 leaf-pair
nodes and 2,047 nodes above them; with a node FIFO of 8 nodes (its 16 words hold 8 nodes of
16 bytes) a schedule of one pass per cycle of work gives about 2,063 passes (a model of the
schedule, not of the RTL), and a split-tree pass costs about 76 cycles (no early command:
the capture, the stack's pop or push, two patch cycles, the command, the core's ``ST_INIT``
and ``ST_LOAD``, the block load and start), so
about 2,063 x 76 / 4,095 = 38 cycles a node against the limit of 40 (measured: 38.7, margin
3 %, with 98.88 % of the lane-blocks paired). Leaves: at most two per
pass (32 bytes, four stream beats) against 76 cycles; no spill (n = 16: D = 10 below the 64
stack words).

Errors and abort
----------------

* A read error on the prefix, template or source arrives as poison on the lane stream; the
  sequencer takes the stream to its end, stops issuing hashes and ends the job with the read
  status. Refill data with poison ends it likewise (``ST_RD_*``).
* A spill write error comes back as the write DMA's done status through the retire path,
  which merges it into the job's completion (``ST_WR_*``); the sequencer stops at the first
  failure it is told of, so later spills and refills are not issued.
* ``ST_CTX_INVALID`` and ``ST_ECC_CTX`` come before the first hash; ``ST_STATE_PARITY`` from the
  core and ``ST_ECC_STACK`` from the stack end the job where they occur. A parity error of a
  split tree's part 1 (lane 1) ends the tree in lane 0 (``split_job_o``, from lane 0's header to
  its status, tells the engine that lane 1's parity reports are the tree's).
* Abort (per lane, as for any job): the sequencer stops, drains the job's lane streams,
  discards the stack (its RAM words are overwritten by the next job), sends no output and ends
  the job with ``ST_ABORTED``. Spill writes already issued complete into the scratch area.
* Reset of the engine domain alone (the programming model's "Reset of one domain alone"): the
  stack is reset with the engine, and the job ends ``ST_ABORTED``, ``detail`` ERESET, no
  output, as every job in an engine. Spill writes already issued complete into the scratch
  area (a node whose words were part way across is completed with zero words), their
  responses and the data of refill reads in flight are dropped on the bus side and never
  reach the next job, and the record is written after the last of those responses
  (``hce_disp_spill``; :doc:`disp`, "Reset of one domain alone").
* In every error case nothing is written at ``dst`` and ``out_bytes`` is 0.

Descriptor settings per scheme
------------------------------

How each scheme's chain and tree node map onto the fields: what the prefix is, which bytes are
the template, which are patched. Offsets are template offsets. ``dv/model/test_seq_model.py``
runs each mapping against the scheme's algorithm written from its standard.

SLH-DSA with SHA-2 (FIPS 205, sections 4.2, 11.2.1 and 11.2.2, and the algorithms named)
  F, H and PRF hash PK.seed || toByte(0, 64 - n) (SHA-256) or PK.seed || toByte(0, 128 - n)
  (SHA-512), then the 22-byte compressed address ADRS^c = ADRS[3] || ADRS[8:16] || ADRS[19] ||
  ADRS[20:32] (layer, tree address, type, then the three type-specific words at offsets 10, 14
  and 18), then the message. The first part is exactly one block: the prefix
  (``SEQ_PRE_MEM``, or ``SEQ_PRE_CTX`` from a session that absorbed it).

  =============  ==========================================================================
  Chain          F in the WOTS+ chain (Algorithm 5), every n
  =============  ==========================================================================
  mode, prefix   SHA-256; PK.seed || toByte(0, 64 - n)
  template       ADRS^c (type WOTS_HASH) || X, 22 + n bytes, one block
  step counter   hash address: offset 18, 4 bytes; ``start_ctr`` = i, ``step_count`` = s
  chain index    chain address: offset 14, 4 bytes (or written in the template)
  chain value    offset 22
  =============  ==========================================================================

  =============  ==========================================================================
  Tree           H in xmss_node (Algorithm 9) and fors_node (Algorithm 15)
  =============  ==========================================================================
  mode, prefix   n = 16: SHA-256, PK.seed || toByte(0, 48); n = 24 or 32: SHA-512,
                 PK.seed || toByte(0, 128 - n)
  template       ADRS^c (type TREE, or FORS_TREE with its key pair address) || left ||
                 right, 22 + 2n bytes, one block
  height         tree height: offset 14, 4 bytes, the node's height (``hgt_child`` 0)
  node index     tree index: offset 18, 4 bytes; B = 0 (XMSS tree), B = t x 2^a (FORS
                 tree t, whose indices continue across the k trees)
  children       left at 22, right at 22 + n
  =============  ==========================================================================

  s = 0 (no hashing) is software's copy. T_l (the WOTS+ public key compressed by T_len, the
  FORS roots by T_k) hashes the same prefix, ADRS^c and l x n bytes in one call: a hash job
  (``OP_HASH``), not a chain or tree step, as the leaves that use it are; FORS leaves are
  F(PK.seed, ADRS, sk), one-step chain jobs or hash jobs.

SLH-DSA with SHAKE (FIPS 205, section 11.1)
  SHAKE256 of PK.seed || ADRS (32 bytes) || message: no prefix; the template is
  PK.seed || ADRS || X (2n + 32 bytes) or PK.seed || ADRS || left || right (3n + 32); the hash
  address or tree index at n + 28, the chain address or tree height at n + 24 (4 bytes each),
  X or the left child at n + 32, the right child at 2n + 32.

LMS and LM-OTS (RFC 8554, sections 4.3, 4.5, 4.6, 5.3 and Appendix A), SHA-256, n = 32
  RFC 8554 names the chain index i and the iteration counter j: here j is the step counter and
  i the chain index field. No prefix: the hashes start with I.

  =============  ==========================================================================
  Chain          LM-OTS chain (Algorithms 1, 3 and 4b)
  =============  ==========================================================================
  template       I || u32str(q) || u16str(i) || u8str(j) || tmp, 23 + n = 55 bytes, one
                 block
  step counter   j: offset 22, 1 byte; ``start_ctr`` = a (0 for key generation),
                 ``step_count`` = 2^w - 1 - a
  chain index    i: offset 20, 2 bytes
  chain value    offset 23
  =============  ==========================================================================

  =============  ==========================================================================
  Tree           LMS interior node T[r] (section 5.3)
  =============  ==========================================================================
  template       I || u32str(r) || u16str(D_INTR) || left || right, 22 + 2n = 86 bytes, two
                 blocks
  height         none (``ctr_bytes`` 0)
  node index     r: offset 16, 4 bytes; B = 2^h, plus the first leaf's index for a subtree
  children       left at 22, right at 54
  =============  ==========================================================================

  The leaves T[2^h + q] = H(I || u32str(2^h + q) || u16str(D_LEAF) || K) and the public key
  hash K are hash jobs. The model test computes the public key of RFC 8554, Appendix F, Test
  Case 2 (its second-level key) this way: 32 x 34 chain jobs of 255 steps and one 32-leaf tree
  job.

XMSS and WOTS+ (RFC 8391, sections 2.5, 3.1.2, 4.1.4, 4.1.5, 4.1.6 and 5.1), XMSS form
  SHA-256 with n = 32 or SHA-512 with n = 64. The prefix is toByte(3, n) || SEED (one block,
  ``SEQ_PRE_MEM`` or ``SEQ_PRE_CTX``); the template is the 32-byte ADRS, whose last word
  (keyAndMask, offset 28) the sequencer writes.

  =============  ==========================================================================
  Chain          WOTS+ chain (Algorithm 2)
  =============  ==========================================================================
  template       ADRS, type 0 (OTS hash address, OTS address at 16)
  step counter   hash address: offset 24, 4 bytes; ``start_ctr`` = i, ``step_count`` = s
  chain index    chain address: offset 20, 4 bytes (or written in the template)
  =============  ==========================================================================

  =============  ==========================================================================
  Tree           L-tree (Algorithm 8) and treeHash (Algorithm 9)
  =============  ==========================================================================
  template       ADRS, type 1 (L-tree address at 16) or type 2 (hash tree)
  height         tree height: offset 20, 4 bytes, ``hgt_child`` 1 (the children's height)
  node index     tree index: offset 24, 4 bytes; B = 0 (L-tree), B = s (treeHash from leaf
                 s, a multiple of the leaf count)
  =============  ==========================================================================

  The L-tree's odd levels (len = 67 for n = 32, 131 for n = 64) are the carry rule of the tree
  job. SHAKE256 with n up to 32: no prefix, the template is toByte(3, n) || SEED || ADRS
  (2n + 32 bytes), offsets + 2n. RFC 8391's own SHAKE parameter sets are not covered: those
  with n = 32 use SHAKE128, which is not a chain or tree mode, and those with n = 64 need F of
  192 bytes, more than one SHAKE256 rate block. The IANA registry of XMSS parameter sets lists
  SHAKE256 sets with n = 32 from NIST SP 800-208 (section 5), which was not read for this
  document; the 192-bit sets of that document pad with 4 bytes instead of n and are not
  covered either.

Built in this release
---------------------

RTL: ``rtl/seq`` (``hce_seq``, ``hce_seq_ctl``, ``hce_seq_img``, ``hce_seq_patch``,
``hce_seq_val``, ``hce_seq_leaf``, ``hce_seq_nfifo``, ``hce_seq_xmsg``, ``hce_seq_stack``,
``hce_seq_pair``, ``hce_seq_hold``, ``hce_seq_pkg``; file list ``rtl/seq/seq.f``), the
dispatcher's chain and tree check ``rtl/disp/hce_disp_seq_check.sv``, hooks in ``hce_disp``
(check, view, template read), ``hce_engine`` (the sequencer between the bridge and the core) and
the package (``eng_job_t.view``). Bound checkers: ``dv/assert/hce_seq_chk.sv`` on
``hce_seq_ctl``; ``dv/assert/hce_seq_pair_chk.sv`` on ``hce_seq`` (no block load names a lane's
second block of a dual-lane pass before the other lane's first block is loaded).

Built as specified above:

* Chain jobs in the plain form, SHA-256, SHA-512 and SHAKE256, every n of the plain form,
  one- and two-block templates, ``SEQ_PRE_NONE``, ``SEQ_PRE_MEM`` (the prefix block
  compressed once per job, its chaining value kept and loaded at every step) and
  ``SEQ_PRE_CTX`` (below).
* ``SEQ_PRE_CTX`` ("Midstate reuse"): at job start lane 0's step control sends the context
  store a prefix read of slot ``ctx`` (``CTX_OP_PREFIX``, on the engine's context store port,
  which the engine gives to the sequencer while the sequencer owns the core: the store's one
  reader per engine, its restore word port steered to the midstate register); the store
  checks the slot's mode, state, an unkeyed session of whole blocks, not at the IV
  (:doc:`ctx`, "Prefix read"), and a failure ends the job with the response's status
  (``ST_CTX_INVALID``, or ``ST_ECC_CTX``, also for an uncorrectable chaining word) before any
  pass, its stream taken to its end. The eight chaining words go into the midstate register;
  the padding's length field is the slot's byte count plus the template, in bits (128 bits,
  added one 32-bit chunk a cycle while the words arrive), written by the finalize into the
  last 8 or 16 bytes of the last block. The request is held until the store takes it, also
  after an abort, and the status waits for it. The dispatcher serializes such a job against
  the slot's parts in flight through the slot table (:doc:`ctx`, "Serialization against jobs
  in flight": it is a slot user, not a multi-part job for the affinity counters), and runs it
  in lane 0 alone: it is never paired (a departure, below).
* The XMSS form (programming model, "Forms"), chain and tree jobs of SHA-256 (n = 32),
  SHA-512 (n = 64) and SHAKE256 (n = 16 to 32), one call after another in lane 0 (a whole-core
  job): per step a PRF pass with the key-and-mask word 0 (KEY into the key register of
  ``hce_seq_xmsg``), one with word 1 (BM XORed into the value register, which holds X_k moved
  to byte 0 after the stream), then F from the IV; per node three PRF passes (KEY; BM0 XORed
  into the left-child register, which takes a leaf pair's left leaf or a popped node's words
  instead of the image; BM1 XORed into the value register, the right child) and H. The PRF
  passes hash the image (the template with its padding, from the midstate for SHA-2, from the
  all-zero state for SHAKE256), the key-and-mask word patched with the counter or the height
  and index for word 0 and alone (``S_KM``) for words 1 and 2. F and H take their blocks from
  ``hce_seq_xmsg``: SHA-2 toByte(t, n) || KEY, then the masked value with its padding (F) or
  the two masked children (H), then the padding block (H), fixed wiring because n is half a
  block; SHAKE256 one rate block with KEY, the masked inputs and the suffix at n, 2n, 3n (and
  4n) through byte shifters. No XMSS-form pass takes an early command.
* Tree jobs in the plain form, the same modes and prefixes, 2 to 4,096 leaves: the leaves
  streamed into a leaf buffer while nodes are hashed, the post-order reduction with the carry
  of an odd level's last node, the height (or the children's height) and the node index
  (B >> z) + p patched per node, the node stack in ``hce_secded_ram`` (64 words of 64 bits
  plus 8 check bits, single port) with a double-bit error ending the job with
  ``ST_ECC_STACK``.
* One template image per core in two shares, its padding written once per job; the patch of
  two number fields and one n-byte value per patch cycle through the share's byte rotator (a
  leaf pair's node takes two patch cycles, left leaf then right leaf; a parent node takes its
  left child word by word during the stack's pop and its right child in its patch cycles).
* Statuses: the chain and tree checks of :doc:`programming` (dispatcher checks 4, 5 and 8 for
  these modes, then S1 to S4, in that order); a read error (poison) ends the job with the read
  status; a parity error with ``ST_STATE_PARITY``; ``CTRL.ABORT`` with ``ST_ABORTED``. No job
  that fails writes anything at ``dst``.

Departures from the specification above, each a known issue:

* Where the checks run: S1 to S4 are checked in the dispatcher (aclk, ``hce_disp_seq_check``,
  ahead of its input register), not in a check stage of the sequencer, so that a failing job
  issues no read at all ("before it reads or writes anything"); the sequencer trusts the fields
  it gets. The check is combinational in that cycle and timed with the dispatcher
  (:doc:`disp`, "Check and pick timing").
* The XMSS form in SHA-256 runs in lane 0 alone, its calls one after another as in SHA-512
  (two PRF passes of one or two blocks and an F pass of two blocks per step; three PRF
  passes and an H pass of three blocks per node), not with the PRF calls of the next step or
  node in lane 1 beside F or H in lane 0 ("XMSS form", "In-flight pairing"): a step costs
  about four SHA-256 compressions of time instead of two dual-lane passes. No specified
  limit covers it and no test measures it.
* A SHA-256 plain-form chain job with ``SEQ_PRE_CTX`` is not paired (the dispatcher's
  ``seq_pair`` is clear for it) and a tree job of that form is not split: lane 1 has no
  prefix read of its own, and a paired header would reach a core that the slot table did not
  choose. Such a tree's stack is one part's (64 words), so its spill need is never above the
  check's.
* Pairing of chain jobs is built as specified: the dispatcher pairs two SHA-256 plain-form
  chain jobs without ``FLAG_NO_PAIR`` (``hce_disp_pkg::disp_job_t.seq_pair``: a chain job
  pairs only with another chain job, never as a lone lane job beside a framed job) and sends
  them as a pair of headers to one core; each lane has its own step control
  (``hce_seq_ctl``), share of the template image and value registers, and the pass pairing
  (``hce_seq_pair``) joins the two lanes' passes: one dual-lane command (lanes ``11``) when both
  lanes offer one with the same start, one midstate load and one block load for both lanes; a
  lane goes alone when the other has no command coming without a capture first (its job has
  ended, or has not begun), so a lane whose job ends first leaves the other to run alone. In a
  dual-lane pass a lane's second block (a template of two blocks) goes to the core only after
  the other lane's first block: the core starts the pass with both first blocks, and a lane
  whose next step's command joined the other lane's first command early, from its capture
  state, loads its first block only after that capture, when the other lane may already offer
  its second block, which the core cannot take before the start (held at the port, it would
  keep the first block out and stop the core). Output and status go one job at a time. The
  pairing rate is measured by the testbench from the core's block takes (``hce_pair_monitor``),
  not by pass counters in the RTL (not built).
* A tree job of that form (SHA-256 plain form, ``FLAG_NO_PAIR`` clear, 3 leaves or more;
  ``eng_job_t.split`` from the dispatcher) runs in both lanes, but not as the two parts above:
  lane 1 hashes the leaf pairs, nodes (1, q), in order, from the leaf buffer, into a node FIFO
  (``hce_seq_nfifo``: 8 nodes of 16 bytes, 4 of 32), and lane 0 runs the post-order reduction
  above with the FIFO's nodes as its inputs (a pair of them gives node (2, q), a last single
  one is carried) and the node stack for the nodes from height 2 up. Lane 1 starts when lane 0
  has finalized its share of the image and takes a copy of it into its own share and of the
  midstate register; its passes pair with lane 0's whenever both have work. The schedule needs no
  second stack and no second leaf stream (the leaves come in order on lane 0's stream, as
  unsplit), and gives about 2,063 passes for 4,096 leaves (98.88 % of the lane-blocks paired,
  measured). The model's two-part pairing rate
  is therefore not the RTL's; the result is the same. A lane whose pass is in flight counts
  as one with a command coming, so the other lane's command waits for it and the two lanes'
  passes stay together. A parity error in lane 1, lane 0's errors and
  aborts end both lanes; the status waits for lane 1 to end its part; lane 0's abort also
  ends lane 1's half in the core (``hce_engine``: ``split_o`` of ``hce_seq``).
* The core's one-cycle midstate and block loads are used: the sequencer presents its
  midstate register whole (``core_mid_t``) and the patched image's block whole
  (``core_blk_t``, wired from the image register: SHA-256 words in the lower halves of
  entries 0 to 15 for lane 0 and in the upper halves for lane 1, SHA-512 words in entries 0 to
  15, SHAKE256 lanes in entries 0 to 16). A two-block template's second block is loaded when
  the core's block buffer empties at the first block's start. The sequencer does not use the
  word port. A chain step follows "Cycle budgets" below: the next step's command and midstate
  go to the core during the compression, the capture cycle patches the next block from the
  core's offered state (``SRC_CAP``), and the block is loaded in the next cycle. A tree node
  takes its command in its last patch cycle, one patch cycle per child and the stack's pop or
  push between its passes.
* Spill and refill are built as "Spill and refill interfaces" above says: the window in
  ``hce_seq_stack``, the crossings and the refill unit in ``hce_disp_spill``, the spill writes
  in ``hce_disp_retire``, and the refill reads on the core's lane 1 read client under the
  window's hold of a spilling tree's core (``hce_disp_win``), not on a client of their own. A
  split tree's lane 0, as built, never spills (its stack needs at most 10 of the 16 or more
  nodes the 64 words hold); the programming model's area for it is not used. At a reset of
  the engine domain alone the spill paths complete a node sent in part with zero words, drop
  the responses of the lost job's spill writes and the streams of its refill reads, and hold
  its record until they have (:doc:`disp`, "Reset of one domain alone").
* The stack's RAS ports (injection masks and access strobes, scrub requests, error reports;
  "Node stack", RAS ports and Scrubbing above) are built on ``hce_engine``, and
  ``ST_ECC_STACK`` carries the failing word into the completion record's detail
  (``eng_sts_t.err_addr``). At the top level INJ_STACK crosses to every core's stack through
  one ``hce_ras_ram_cdc`` (the lowest-numbered core of those making a node write or pop read
  in a cycle takes it), the stack scrubber's walk runs in ``hce_ras_escrub``, and each core's
  reports reach CNT_STACK and the error log as STACK events with the core and the job in its
  lane 0 (:doc:`ras`, "Not built yet").
* A core runs either framed jobs or sequencer jobs: the sequencer takes the core only when the
  framing unit, the core and the squeeze unit are idle and every framed job's stream has been
  taken to its last beat (headers handed to the framing side counted against last beats, per
  lane), and gives it back when it is idle; a chain or tree job never overlaps a framed job on
  one core. A beat on a lane with no open framed stream belongs to a later header and is not
  shown to the framing side, so a chain or tree job's first beat is never offered to the
  framing unit and then withdrawn at the ownership change.
* Abort: an abort ends a job that has not begun its output; one that arrives during the output
  beats has no effect (the job has finished computing and completes).

Storage and area
----------------

The sequencer is the same in both configurations (one per core, 64 stack words per core), so
one synthesis of ``hce_seq`` alone stands for both. Storage as built, with the flops of each
block (``make synth-seq``: ``build/syn_seq/modules.txt``, the sources mapped to Yosys's generic
cells with the hierarchy kept; the node stack's array is a memory there and RAM macros in the
flow):

=====================================  ==========================================  ======
Block                                  Storage                                     Flops
=====================================  ==========================================  ======
template image (``hce_seq_img``)       256 bytes: two shares, or one whole image    2,048
value and midstate, lane 0             64 bytes and 8 x 64 bits                     1,024
value and midstate, lane 1             32 bytes and 8 x 32 bits (SHA-256)             512
leaf buffer (``hce_seq_leaf``)         136 bytes and the fill                       1,096
node FIFO (``hce_seq_nfifo``)          16 x 64 bits, pointers and counts            1,042
node stack (``hce_seq_stack``)         64 x 72 bits in RAM macros (three              278
                                       ``fakeram7_64x25``); control, the
                                       window's depth, slot pointers, offsets
                                       and spill and refill counts, and the
                                       SECDED RAM's read and injection registers
XMSS form (``hce_seq_xmsg``)           key and left-child registers, 64 bytes        1,024
                                       each
step controls (``hce_seq_ctl``)        job record, state, counters, the             772
                                       padding's length (128 bits), the prefix
                                       read and XMSS pass state, two lanes
pass pairing and ownership             hold, midstate-queue and owed-block             24
                                       registers, owner
total                                                                               7,820
=====================================  ==========================================  ======

The flow's flat netlist (``make synth-seq``, ASAP7, slow corner, eclk 400 MHz, ports at 20 % of
the period): 7,864 flops, 189,097 cells, 20,885 um2 with the three macros; worst setup slack
+876.2 ps (from the core's squeeze valid, an input with its 20 % delay, into the template
image), then +886.7 ps (lane 0's job record to the core's command port); hold +86.7 ps. Before
the spill and refill window the stack had 197 flops and the flow's netlist 151,922 cells and
16,948 um2, worst setup slack +883.7 ps (from lane 0's height register ``z_q`` to the stack's
scrub ready output). The flow's netlist of the revision before
this storage (two 256-byte images, a 64-byte value register and midstate per lane, a 64-byte
popped-node register and a node FIFO of 8 x 32 bytes) had 9,815 flops, 173,040 cells and
19,748 um2, worst setup slack +818.3 ps (the core's offered halves into lane 1's image); its
generic count per module was 10,525 flops. The core it drives has 4,510 flops (``make
synth-core`` on an earlier revision): the sequencer has 1.7 times the core's flops, not at
most half of them. The template image and the midstate registers feed
the core's one-cycle block and midstate loads, on which the chain step's budget rests
("Cycle budgets"); the leaf buffer, the node FIFO and the value registers are registers
because the patch reads them in place in one cycle (a RAM behind the wrappers would need
word-serial reads prefetched during the compression, and a SECDED error path and RAS
injection for each new RAM, none of which is built).

The node FIFO holds floor(16 / W) nodes of W = ceil(n / 8) words: 8 of 16 bytes (the tree of
"Cycle budgets"), 5 of 24 bytes and 4 of 32 bytes (LMS), so a split tree of n above 16 bytes
waits for FIFO room more often than with 8 nodes; no limit is specified for those. Measured
(``HceTreeRandomTest``, random trees of n up to 32 among other jobs, Datacenter-RoT, seed 1):
99,647 aclk cycles, against 96,849 with the FIFO of 8 entries of 32 bytes, the same records.

Verification of the specification
---------------------------------

``dv/model/hce_seq_model.py`` models both job types from this specification and
:doc:`programming`: the checks in order, the context prefix, the step and node values, the
tree order with its parts, the node stack window with every spill and refill transfer in issue
order, the bus-error order, the hash and block counts and the pairing rate of a tree job.
``dv/model/test_seq_model.py`` (pytest, a few seconds) checks it:

* against hashlib driven by a loop written in the test from the step and node rules: random
  templates, offsets, widths, counters, prefixes (none, memory, context of one to three
  blocks), step counts 1 to 255 and tree sizes 2 to 300 and 4,096, for SHA-256, SHA-512 and
  SHAKE256, plain and XMSS form, both configurations for the largest trees;
* against the standards' algorithms written in the test: FIPS 205 Algorithms 5, 9 and 15 with
  SHA-2 (n = 16, 24, 32) and SHAKE; RFC 8391 Algorithms 2, 8 and 9 for SHA-256, SHA-512 and
  SHAKE256;
* against RFC 8554, Appendix F, Test Case 2: the second-level LMS key's SEED, I and T[1]
  (typed into ``dv/tests/fixtures/rfc8554_test_case_2_level2.json``), computed from chain and
  tree jobs. FIPS 205 and RFC 8391 print no test vectors, so no SLH-DSA or XMSS known answer
  is used;
* the descriptor views and the new status against the package text; every bad-input status
  with no output and no spill; the context prefix's invalid cases; spill and refill in both
  configurations with the area exactly the needed size (one byte less is ``ST_BAD_SPILL``); a
  bus error on each kind of traffic.

Top-level tests of the RTL (``dv/top``, groups ``seq`` and ``seq_abort`` in both
configurations and group ``seq_perf`` in Datacenter-RoT; expected values from
``dv/model/hce_seq_model.py``):

* ``tc_seq_smoke.py``: random plain-form chain jobs (SHA-256, SHA-512, SHAKE256; random n,
  template lengths of one and two blocks, field widths, offsets and counter starts; 1 to 12
  steps and one job of 255 steps; no prefix or a prefix block) and tree jobs (2 to 40 leaves
  and one of 300; random height and index widths, node index base, ``hgt_child``, offsets,
  prefix) mixed on every queue with bad descriptors of S1 to S4 (step count 0, a reserved
  byte, a prefix with SHAKE256, n out of range, ``slen`` and ``olen`` wrong, a field past the
  template, overlapping fields, a counter that does not fit, a leaf count of 1, a reserved
  ``ctl`` bit of a tree, a short spill area).
* ``tc_seq_errors.py``: SLVERR and DECERR on the prefix block, the template, the first chain
  value, a leaf and the output write of chain and tree jobs, each among good jobs, with random
  memory latency and backpressure.
* ``tc_seq_abort.py`` (group ``seq_abort``, a simulation of its own): ``CTRL.ABORT`` while
  chains of 100 to 255 steps and trees of 200 to 600 leaves run on every queue: every aborted
  job writes nothing, the others and the jobs after the abort complete as the model says.
* ``tc_seq_chain_perf.py`` (``top_chain_16x15_eclk``) and ``tc_seq_tree_perf.py``
  (``top_tree_sha256_eclk_per_node``): both miss their limits; the group is an expected
  failure in ``dv/top/test_top.py``. Measured (seeds 1 to 3): ``top_chain_16x15_eclk`` 5,141
  to 5,162 eclk cycles against the limit of 2,500 (unpaired, about 78 cycles a step, four
  jobs one after another on each core). The tree figure is estimated at about 85 eclk cycles
  a node from the step pipeline (no run of the 4,096-leaf test finished within the
  simulation's wall-clock limit on the loaded machine; see the branch report).

Runs on the sequencer with the one-cycle block load and the open-stream count of the
ownership change (Datacenter-RoT, seed 1, a machine loaded to a load average of 30 to 47 on 8
cores): ``make lint-verilator`` passed for Datacenter-RoT (Secure-boot was stopped unfinished
at a time limit); ``tc_seq_chain_perf`` (group ``seq_perf``) completed every chain as the
model says and measured ``top_chain_16x15_eclk`` 4,634 eclk cycles (limit 2,500; 5,082 with
the block words on the word port), about 70 cycles a SHA-256 pass, four jobs of 15 steps and
one prefix pass one after another on each core, unpaired. ``tc_seq_abort`` was run alone on
the branch's RTL before these changes: it ran 600 s (the simulation's wall-clock limit)
without finishing its first round on the loaded machine, so whether it hangs in the design or
is only slow was not settled. ``tc_seq_smoke`` alone passed (38 records, every one as the
model says, 82,749 aclk cycles); ``tc_tree_random`` alone (group ``tree``) passed with no
checker firing (24 tree jobs, 2,590 nodes, 8 hash jobs among them, 32 records, 161,615 aclk
cycles). Not run on this RTL: the other tests of groups ``tree``, ``seq`` and ``chain``, any
Secure-boot group, seeds 2 and 3. Synthesis of ``hce_seq`` alone (``make synth-seq``): worst
setup slack +1,119 ps at eclk 400 MHz (a stream beat into the leaf buffer; the block load is
not among the worst paths), 89,978 cells, 10,401 um2.

Results of the runs on this branch (every completion, output and status as the model
predicts): group ``seq`` with ``tc_seq_smoke`` and ``tc_seq_errors`` passed on seeds 1 and 2
in Datacenter-RoT on the RTL before the leaf buffer's eighth shifter stage; on the final RTL the
whole group (``tc_seq_smoke``, ``tc_seq_errors``, ``tc_seq_abort``) passed on seed 1 in both
configurations (seeds 2 and 3 not run on it). The first Secure-boot run found the two faults fixed since: trees of n = 64 (the
leaf buffer popped at most 127 bytes) and the core checker's midstate handshake rule in an
abort cycle. Groups ``basic`` and ``errors`` (the malformed-descriptor test sends chain and
tree opcodes) passed on seed 1 in Datacenter-RoT before that fix.

Synthesis of ``hce_seq`` alone (``bash syn/seq/run.sh``: the stock OpenROAD flow, ASAP7, the
node stack in RAM macros, OpenSTA at the slow corner, eclk 400 MHz, ports 20 % of the period
into the cycle): worst setup slack +1,000 ps (a stream beat's keep and skip arithmetic into the
leaf buffer; the patch path is not among the worst paths), 89,533 cells, 10,380 um2. It was run
on the leaf buffer with seven shifter stages, before the eighth (pops of two 64-byte leaves)
was added; run again with the block load (above).

Runs on the sequencer with the one-cycle midstate load (after the merge with the unified
core's one-cycle ports): ``make lint`` (Verilator -Wall and slang, both configurations, and the
format check) and ``make elab`` (both configurations) passed; the engine testbench
(``dv/engine``, seed 1, 39 tests) passed after its bad-opcode test stopped counting
``OP_CHAIN`` and ``OP_TREE`` as opcodes the engine does not run; at the top level, seed 1,
Datacenter-RoT: group ``pairing`` passed and group ``seq_perf`` missed its limit with
``top_chain_16x15_eclk`` 5,082 eclk cycles (limit 2,500; 5,141 with the word-serial
midstate); group ``basic`` passed; in group ``seq`` ``tc_seq_smoke`` and ``tc_seq_errors``
passed and ``tc_seq_abort`` was stopped unfinished at the deadline. Group ``tree`` failed: in
``tc_tree_random`` and ``tc_tree_errors`` the framing unit's checker (``a_valid_held`` on
lane 0's data) fires, because the owner multiplexer of ``hce_seq`` shows the framing unit the
bridge's lane-0 valid while the framing unit owns the core and withdraws it when the core
passes to the sequencer (the first beat of a tree job offered before the change); a known
issue, not fixed (its other tests were stopped unfinished). Not run: groups ``chain``, ``xmss``,
``chain_perf`` and ``tree_perf``, and every Secure-boot group.

Runs on the spill and refill (this revision; seed 1 unless named): the node stack's unit test
(``dv/seq``, seeds 1 to 3) passed; ``make lint`` (Verilator and slang, both configurations, the
format check) and ``make elab`` (both configurations) passed; the engine testbench
(``dv/engine/test_engine.py``, 36 tests) passed. Secure-boot: groups ``tree``, ``seq`` and
``chain`` passed but for their expected failures (12 passed, 3 expected failures:
``HceTreeSpillTest``, ``HceTreeAbortTest``, ``HceChainAbortTest``), ``tree`` also on seed 2;
``HceTreeErrorsTest`` gave every spill and refill error's status (11 records, 209,815 aclk
cycles); groups ``basic``, ``errors``, ``pairing``, ``memory`` and ``rdma_status`` passed.
Datacenter-RoT (``make test-full``'s runs): group ``tree`` passed but for its expected failures
(``HceTreeErrorsTest`` 23 records in 69,839 aclk cycles), and groups ``basic``, ``errors`` and
``pairing`` passed. ``HceTreeSpillTest``'s SHA-512 and SHAKE256 trees of 1,024 leaves of 64
bytes, run alone at Secure-boot (the case without its SHA-256 tree, with larger budgets; not a
case of the suite), completed as the model says, their spill writes the model's bytes and
their refill reads covering them. Not run: the other groups, seed 3, the flat synthesis.

Runs on the pass pairing's block order (this revision: a lane's second block of a dual-lane
pass waits for the other lane's first, "Built in this release"), seed 1 unless named:
Datacenter-RoT: groups ``chain`` (with ``HceChainLaneJoinTest``: two-block chain jobs
started beside a running chain in each lane, 9,706 aclk cycles; also on seed 2 in both
configurations), ``tree_ecc`` (``HceTreeEccTest``: 31 records, 30 ``ST_OK`` and one
``ST_ECC_STACK``, in 15,877 aclk cycles; also on seed 2), ``tree``, ``seq`` and ``chain_perf``
(``top_chain_16x15_eclk`` 2,425.2, ``top_chain_pairing_rate`` 100 %) passed but for their
expected failures (``HceTreeErrorsTest``, ``HceTreeSpillTest``, ``HceTreeAbortTest``,
``HceChainLmsTest``, ``HceSeqAbortTest``); ``HceTreeRandomTest`` took 99,647 aclk cycles, as
before. Secure-boot: groups ``chain``, ``tree_ecc`` and ``seq`` passed but for
``HceChainAbortTest``. The node stack's unit test (``dv/seq``) passed. On the revision before
it, seed 1, ``HceChainLaneJoinTest`` ran out of its 60,000 aclk cycles with 12 of its 16
jobs without a record at Datacenter-RoT and 3 of 4 at Secure-boot, and ``hce_seq_pair_chk``
fired in it and in ``HceTreeEccTest`` (Datacenter-RoT). ``make lint``, ``make elab``, the
engine testbench (``dv/engine/test_engine.py``, 36 tests) and ``make synth-seq`` ("Storage and
area") were run on it and passed. Not run on it: the other groups, seed 3.

Runs on the storage of "Storage and area" (seed 1): ``make lint`` (Verilator
-Wall and slang, both configurations, and the format check) and ``make elab`` (both
configurations) passed; the node stack's unit test (``dv/seq``, with the popped words taken
from the new word port) passed. Secure-boot: groups ``seq``, ``chain``, ``tree``,
``chain_fields``, ``tree_ecc`` and ``xmss``, and ``rdma_status``'s chain case, passed but for
their expected failures (12 passed, 6 expected failures). Datacenter-RoT: ``seq_perf``
(``top_chain_16x15_eclk`` 2,363, ``top_tree_sha256_eclk_per_node`` 38.7), ``chain_perf``
(2,425.2, ``top_chain_pairing_rate`` 100 %) and ``tree_perf`` (38.69,
``top_tree_pairing_rate`` 98.88 %) passed with the figures of the revision before; groups
``seq``, ``chain``, ``chain_fields`` and ``xmss`` passed but for their expected failures;
in ``tree`` and ``tree_ecc`` the cases ``HceTreeErrorsTest``, ``HceTreeAbortTest``,
``HceChainLmsTest`` and ``HceTreeEccTest`` failed, as they did on the revision before this
storage (the same records; README, known issue ``tree-spill``; ``HceTreeEccTest``: the block
order of the pass pairing, below). Not run on it: the other groups, seeds 2 and 3, the engine
testbench.

Runs on the pairing sequencer (the revision before the storage of "Storage and area", seed 1):
the model tests (``dv/model/test_seq_model.py``, 104) and the node stack's unit test
(``dv/seq``) passed;
Verilator and slang lint (both configurations) and ``make elab-CONFIG_SECURE_BOOT`` passed;
the core's unit groups (``dv/engine/test_core.py``, 5) passed with the core's start through
``ST_LOAD``. Secure-boot: groups ``seq``, ``chain``, ``tree``, ``chain_fields`` and
``tree_ecc`` passed but for their expected failures (``HceChainAbortTest``,
``HceTreeAbortTest``, ``HceTreeErrorsTest``, ``HceTreeSpillTest``), all on the final RTL;
group ``pairing`` passed on the final RTL, groups ``basic`` and ``ctx_smoke`` on the RTL
before the last change (a lane with a pass in flight counts as one with a command
coming, so that the other lane waits for it: without it the two lanes of a split tree fell
into passes one after the other, and the 4,096-leaf tree did not finish within 230,000 aclk
cycles). Datacenter-RoT: ``HceSeqChainPerfTest`` (``top_chain_16x15_eclk`` 2,355) and
``HceChainPerfTest`` (2,430.8, pairing rate 100 %) passed on the final RTL; with ``HCE_SIM_CYCLES=420000``
``HceSeqTreePerfTest`` and ``HceTreePerfTest`` passed (``top_tree_sha256_eclk_per_node``
38.7 and 38.69, limit 40; ``top_tree_pairing_rate`` 98.88 %; the root as the model says,
197,963 aclk cycles); with the groups' simulation budget of 230,000 aclk cycles
(``dv/top/test_top.py``) the two groups ``seq_perf`` and ``tree_perf`` passed as they run in
``make test`` (Datacenter-RoT, seed 1, the same figures). Not run: the other groups, the other seeds, Datacenter-RoT's ``seq``,
``chain`` and ``tree`` groups, ``make synth-seq`` (measured since, "Storage and area").

Runs on the node stack's RAS ports (the revision before the pairing): the node stack's unit test
(``dv/seq/test_seq_stack.py``) passed on seeds 1, 2 and 3; the engine testbench
(``dv/engine/test_engine.py``, seed 1, 34 tests) and the session bench (``dv/ctx``,
``test_sess``, seed 1) passed; ``make lint-verilator``, ``lint-slang`` and ``lint-format``
passed. At the top level, Datacenter-RoT: ``tc_seq_smoke`` (seed 1) and ``tc_seq_errors``
(seeds 1 and 2) passed, each run alone in group ``seq``; in group ``tree``, run alone,
``tc_tree_random`` (seed 1: 24 tree jobs, 2,590 nodes, every record as the model says; the
framing unit's checker did not fire) and ``tc_tree_bad`` (seed 2) passed; group ``basic``
passed (seed 1). ``tc_seq_abort``, ``tc_tree_errors``, ``tc_tree_spill``, group ``tree_ecc``,
the other groups and every Secure-boot group were not run on it.

Runs on the node stack's injection access strobes (this revision, both configurations):
groups ``ras`` (with ``HceRasFloorTest``) and ``tree_ecc`` passed on seeds 1, 2 and 3,
``scrub`` and ``ras_arm_reset`` on seed 1, and ``indep_ras`` (seed 1) failed only as its
expected failure; the node stack's unit test (``dv/seq``) and the crossing cell's
(``dv/ras``) passed on seeds 1, 2 and 3, the engine testbench (``dv/engine``) on seed 1;
``make lint-verilator``, ``lint-slang``, ``lint-format`` and ``make elab`` passed, and ``make
synth-seq`` gave the figures of "Storage and area". Not run on it: the other groups.

Runs on the prefix read and the XMSS form (this revision, seed 1): ``make lint`` (Verilator
-Wall and slang, both configurations, and the format check), ``make elab`` (both
configurations) and the node stack's unit test (``dv/seq``) passed; ``make synth-seq`` gave the
figures of "Storage and area". Secure-boot: groups ``seq``, ``chain``, ``chain_fields`` (slice 0),
``tree`` and ``ctx_smoke`` passed; group ``ctx`` (its six cases, ``HceCtxPrefixTest`` included) passed; in group ``xmss`` both cases stop at
their idle watchdog (README, known issue ``xmss-test-budget``), after records that matched the
model: chains of 4 SHA-256, 4 SHA-512 and 3 SHAKE256 jobs, trees of 2, 2 and 3. Datacenter-RoT: ``chain_perf`` (``top_chain_16x15_eclk`` 2,420.4,
``top_chain_pairing_rate`` 100 %), ``seq`` and ``ctx_smoke`` passed, ``seq_perf``'s
``HceSeqChainPerfTest`` gave 2,371; ``xmss``'s ``HceChainXmssTest`` passed (40 chain jobs of 383
steps in all, 48 records, every one as the model says) and ``HceTreeXmssTest`` stopped at its
watchdog as on Secure-boot; ``chain``, ``tree``, ``chain_fields`` (slice 0), ``ctx`` (its six
cases) and ``tree_perf`` (``top_tree_sha256_eclk_per_node`` 38.69, ``top_tree_pairing_rate``
98.88 %) passed, and ``seq_perf`` passed in a run of its own (``top_chain_16x15_eclk`` 2,371,
``top_tree_sha256_eclk_per_node`` 38.7). The simulations ran on a machine loaded to a load average
of 25 on 8 cores, about a quarter of their CPU time in wall-clock time, so groups were run with
``HCE_SIM_TIMEOUT`` raised (the wall-clock limit, not a cycle budget); ``seq_perf``'s
``HceSeqTreePerfTest`` and the later cases of ``chain`` and ``tree`` reached the default limit
of 600 s in a first run. Not run on this revision: seeds 2 and 3, the other groups, the engine
testbench.

Not run: the pairing rates (not built), and a unit testbench of
the sequencer. The node stack alone has one (``dv/seq/test_seq_stack.py``: pushes and pops of
every W under random scrub requests, single- and double-bit write injections, double-bit read
injections, the error reports and the failing word; spill and refill past the capacity for W = 3 to 8 against a spill area
model with random backpressure and latencies, every spill's offset and words, every refill's
offset and the order of requests after responses, and failing spill responses and poisoned
refill words, each ending with its status and no later refill request). INJ_STACK at the top level:
``HceTreeEccTest`` (group ``tree_ecc``: read injections of one and two bits into a tree job),
``HceRasFloorTest`` (group ``ras``: one and two bits on the next node write and the next pop
read, with the RAS unit's acceptance per injection), ``HceScrubEclkRamsTest`` (group
``scrub``: a pushed word fixed by the stack's walk) and ``HceRasArmResetRamTest`` (group
``ras_arm_reset``: INJ_STACK armed across a bus-domain reset).
