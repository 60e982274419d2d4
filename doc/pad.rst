Padding and framing unit (hce_pad)
==================================

The framing unit is the first stage of each engine (``hce_engine``: framing unit, unified hash
core, squeeze unit). It takes the engine's job headers and message streams, checks each job,
fetches the key of a MAC job from the key store, and turns every pass of the job into a core
command followed by padded block words in the core's word order. It issues one squeeze command
per job lane and pass, and takes the HMAC inner digest back from the squeeze unit. It runs on
``eclk`` (400 MHz) and is byte-oriented: any message length from 0 and any byte count per
input beat.

Standards: FIPS 180-4 section 5.1 (SHA-2 padding with the 64- or 128-bit length), FIPS 202
sections 5.1 and 6 (pad10*1 and the domain suffixes of SHA-3 and SHAKE), NIST SP 800-185
sections 2.3 and 3 to 4 (left_encode, right_encode, encode_string, bytepad, cSHAKE, KMAC,
KMACXOF), FIPS 198-1 section 4 (HMAC key blocks).

Files (``rtl/pad``, list ``rtl/pad/pad.f``; it needs ``rtl/pkg/hce_pkg.sv`` and the common cells
first):

=====================  =========================================================================
File                   Contents
=====================  =========================================================================
hce_pad_pkg.sv         Segment and marker encodings, the chunk and pass configuration structs,
                       padding constants, left_encode and right_encode.
hce_pad.sv             Top: the job sequencer, two lanes, the inner digest's register slice,
                       a two-word output buffer per lane and the lane choice by the core's
                       registered word ready of each lane.
hce_pad_seq.sv         Job sequencer: headers, passes, core commands, abort and zeroization.
hce_pad_key.sv         Lane 0's key request and key register with the SEG_KHDR bytes (in the
                       sequencer).
hce_pad_sqz_cmd.sv     The squeeze command port: lane choice, held lane and command fields (in
                       the sequencer).
hce_pad_core_cmd.sv    The core command port: lanes of the command (shared, held), its fields
                       and a session part's start (in the sequencer).
hce_pad_dec.sv         Header checks and the pass configuration of one lane (combinational,
                       two instances in the sequencer).
hce_pad_sess.sv        The engine's session control (:doc:`ctx`, "Framing unit"); the commit's
                       byte count in hce_pad_sess_cnt.sv.
hce_pad_lane.sv        One lane: segment sequencer, byte sources (stream, key, headers, inner
                       digest), stream tracking, lane status.
hce_pad_pack.sv        Byte packer: chunks of 0 to 8 bytes in, 64-bit words out (two stages).
hce_pad_frame.sv       Block framer: word index, fill, padding byte, length field or final bit
                       (the word count in a 6-bit low chunk and 29-bit chunks, four in
                       lane 0 and one in lane 1, exact every cycle), SHA-2 byte order.
=====================  =========================================================================

Block diagram
-------------

::

                  key store                          squeeze unit (inner digest)
                   ▲      │                                   │
           key_req │      │ key_rsp, key_zeroize          fb slice
                   │      ▼                                   ▼
  job headers ──► hce_pad_seq ── cfg, key, pass_start ──► lanes (digest to lane 0 only)
                  (hce_pad_dec x2)
  lane l stream ──► lane l: sources ─► packer ─► framer ─┐  (l = 0, 1)
                                                         ▼
  core command ◄── hce_pad_seq          output buffer per lane (2 words, fall-through)
  squeeze command ◄── hce_pad_seq                        │
                          lane choice (core's word ready per lane) ──► core words

Interfaces and handshakes
-------------------------

Every port is valid/ready unless noted; the types are in ``hce_pkg``.

=======================  =====================================================================
Port group               Contract
=======================  =====================================================================
``job_*``                One ``eng_job_t`` per job lane; for a dual-lane pair lane 0's header
                         first, both with ``paired`` = 1; a paired header without a partner
                         runs alone in its lane. Each lane has a one-entry header register
                         (a whole-core header is lane 0's); ``job_ready_o`` is the empty
                         flag of the register of the offered header's lane: the next header
                         of a lane is taken while that lane's job runs and waits there (a
                         header that its lane takes in the cycle it arrives passes the
                         register by).
``dat_*[l]``             Lane l's stream: N, S and the message for the customization modes,
                         the message otherwise; ``keep`` 1 to 8 on any beat, 0 only on an
                         empty last beat. Taken straight from the port: ``dat_ready_o`` is
                         the lane's pop, from the beat, registers and the output buffer's
                         not-full flag. The whole stream up to ``last`` is always consumed,
                         also when the job fails.
``key_req_*``            One request per OP_MAC job (slot, mode, lane 0, the job's identity
                         ``id`` with its queue for the policy, ``kind`` FETCH, ``sess`` 0,
                         ``gen`` 0) and per part of a keyed session (a FETCH for OP_INIT and
                         an HMAC OP_FINAL, a HOLD otherwise; after OP_INIT with ``sess`` 1
                         and the session's load count, :doc:`ctx`, "Keyed sessions");
                         held until taken. The key store matches the job's release (its final
                         squeeze command, ``hce_engine`` ``key_release_o``) and end (its
                         status) by ``id`` (:doc:`keys`, "As built").
``key_rsp_*``            One pulse per request (no ready): key (byte 0 in bits 7:0), length,
                         status. Taken in the cycle it is high.
``key_zeroize_i``        Level or pulse: the slot of the running MAC job was zeroized. The key
                         store holds it as a level from the zeroization's start until the
                         job's release (its final squeeze command is taken).
``pad_core_cmd_*``       One ``core_cmd_t`` per pass (function, job lanes not aborted, Keccak
                         rate, CINIT_IV), before the pass's first word. The core takes it into
                         its waiting configuration while the previous pass still runs.
``pad_core_word_*``      ``blk_word_t`` words of the pass in the core's order (see below),
                         ``blk_last`` on each block's last word, ``msg_last`` on the last word
                         of the pass's final block, ``lane`` in dual-lane mode. Each lane's
                         words go through its own two-word fall-through buffer: while it is
                         empty the word comes from the lane's registers through the framer
                         and enters the buffer only if the core does not take it; the lanes
                         see only their buffer's not-full flag. A word of lane l is offered
                         only while ``core_pad_word_rdy_i[l]`` (a core register: a word of
                         lane l offered in this cycle is taken) is high, so an offered word
                         is always taken (``hce_pad_chk`` asserts it) and the word valid and
                         the lane choice depend on registers only; when both lanes can go,
                         the lane that did not go last goes.
``pad_sqz_cmd_*``        One ``sqz_cmd_t`` per lane and pass, after the pass's final word has
                         left the lane: output length (the digest for a feedback request),
                         ``feedback`` for the HMAC inner pass, ``suppress`` and the lane's
                         status for a failed lane. From the sequencer's state register.
``sqz_pad_fb_*``         The inner digest, ``ebeat_t`` beats with ``last``; through a register
                         slice.
``abort_i[1:0]``         Pulse per job lane: end lane l's job (see "Abort").
``qabort_i``             Pulse per queue: end that queue's jobs only (see "Abort").
``idle_o``               No job, nothing held in a lane, the feedback slice or the output buffer.
=======================  =====================================================================

Word order to the core (``blk_word_t``): SHA-224/256 words carry {W[2i], W[2i+1]}, eight per
block; SHA-384/512 words carry W[i], sixteen per block; both big-endian (the framer reverses
the bytes of each 64-bit word of the stream). Keccak words are rate lanes in stream order
(little-endian), ``rate_lanes`` per block.

Job sequencer
-------------

``hce_pad_seq`` has one state machine per lane. Lane 0 runs whole-core jobs (any mode, MAC
jobs with their key request, HMAC's two passes) and the lane-0 jobs of dual-lane pairs; lane
1 runs lane-1 jobs (SHA-224/256 ``OP_HASH`` only; anything else fails its checks).

=========  ==========================================================================
State      Work
=========  ==========================================================================
LS_IDLE    Take the lane's header (from its register or the port). Lane 0: a paired
           header goes to LS_PAIR while lane 1 is free (without ``LaneJobs``), else to
           LS_DEC; a whole-core
           header goes to LS_DEC once lane 1 is free and no older lane-1 header waits.
           Lane 1: the partner of a waiting lane 0 goes to LS_DEC with it; otherwise,
           with ``LaneJobs``, a header goes to LS_DEC while lane 0 runs no whole-core
           job and no older whole-core header waits; without ``LaneJobs`` only while
           lane 0 is free.
LS_PAIR    Lane 0 only: its partner's header within ``PairWaitCycles`` (3) cycles
           starts with it; the end of the wait, another lane-0 header or an abort of
           lane 0 starts lane 0 alone.
LS_DEC     The header is registered; ``hce_pad_dec`` checks it and builds the lane's
           pass configuration, registered here (``job_start`` to the lane). A healthy
           OP_MAC job goes to LS_KREQ.
LS_KREQ    Lane 0: key request out until taken.
LS_KRSP    Lane 0: wait for the response: a good key is loaded into the key register
           with the bytes above its length cleared; an error status ends lane 0.
LS_PASS    ``pass_start`` to the lane.
LS_CMD     Core command out until taken. Lanes in LS_CMD in the same cycle, before any
           command is offered, share one command (``lanes`` = 11); an offered command
           keeps its lanes until taken (an abort may drop one). With ``LaneJobs`` a lane
           job whose partner lane is in LS_DEC or LS_PASS (it has just taken its header)
           waits for it, at most two cycles, so that the two share their first block.
LS_RUN     The lane sends the pass's words; ends when it has sent its final word.
LS_SQZ     The lane's squeeze command (lane 0 first when both wait; an offered command
           keeps its lane). An HMAC inner pass sends a feedback command, reloads the
           configuration for the outer pass and goes back to LS_PASS.
LS_END     Wait until the lane's stream has been consumed up to ``last`` (lane 0: and
           no inner digest is owed), then back to LS_IDLE.
=========  ==========================================================================

Order of headers: the two lanes' jobs are independent, except that a whole-core job needs
both lanes: it starts when lane 1 is free, and a lane-1 header that arrived after it waits
for it (a flag records which of two held headers came first). Without ``LaneJobs`` a job, or
a pair, starts only when both lanes are free, as the engine ran before the per-lane core
(``LaneJobs`` = 1 is the engine's default and the top level's setting).

Checks in ``hce_pad_dec`` (the dispatcher checks descriptors first; these checks make the
engine safe on its own and are what the engine testbench exercises): an opcode other than
OP_NOP, OP_HASH and OP_MAC is ``ST_BAD_OPCODE``; a mode not defined, a KMAC mode with OP_HASH,
a mode other than SHA-2 and KMAC with OP_MAC, a dual-lane pair with a mode other than
SHA-224/256 or with OP_MAC is ``ST_BAD_MODE``; an output length above the digest size of a
SHA-2 or SHA-3 mode (hash or HMAC) is ``ST_BAD_LENGTH``. KMAC and the XOFs take any output
length (NIST SP 800-185 section 4.3); KMAC's L is 8 times the output length, KMACXOF's L is 0.
cSHAKE with N and S both empty is SHAKE (NIST SP 800-185 section 3.3).

A job lane that fails before its pass (a check, OP_NOP, a key error) still runs one pass of
the empty message with SHA-256 framing (one block) and gets a squeeze command with
``suppress`` = 1 and its status, so that every job lane ends with exactly one non-feedback
squeeze command and one engine status. An aborted job lane has no pass at all (see "Abort").

Segment sequence of a pass
--------------------------

Each lane runs the enabled segments of its pass in the fixed order of ``seg_e``. Each segment
gives the packer one chunk of up to 8 bytes per cycle:

=========  ================================================================================
Segment    Bytes
=========  ================================================================================
HKEY       K0 XOR ipad (inner pass) or K0 XOR opad (outer pass), one whole block, 8 bytes a
           cycle from the key register (K0 is the key zero-padded to the block).
HDR        left_encode(rate) || left_encode(8 * len(N)); for KMAC with N not on the stream,
           left_encode(rate) || left_encode(32) || "KMAC" (8 bytes, one chunk).
N          len(N) bytes from the stream.
HDR2       left_encode(8 * len(S)).
S          len(S) bytes from the stream.
FILL1      Fill marker: zeros to the end of the block (bytepad of encode_string(N) ||
           encode_string(S)).
KHDR       left_encode(rate) || left_encode(8 * len(K)).
KEY        len(K) key bytes, 8 a cycle.
FILL2      Fill marker: zeros to the end of the block (bytepad of encode_string(K)).
MSG        The message from the stream.
FB         The inner digest from the squeeze unit (HMAC outer pass).
RENC       right_encode(L).
PAD        Pad marker: the framer adds the padding (below).
TAIL       Wait until the framer has sent the final block.
=========  ================================================================================

Segments per job:

=================================  ==========================================================
Job                                Segments (padding byte)
=================================  ==========================================================
SHA-224/256/384/512, /224, /256    MSG, PAD (0x80, zeros, 64- or 128-bit length)
SHA3-224/256/384/512               MSG, PAD (0x06 ... 0x80)
SHAKE128/256; cSHAKE, N = S = ""   MSG, PAD (0x1F ... 0x80)
cSHAKE128/256                      HDR, N, HDR2, S, FILL1, MSG, PAD (0x04 ... 0x80)
KMAC, KMACXOF (128, 256)           HDR, HDR2, S, FILL1, KHDR, KEY, FILL2, MSG, RENC, PAD
                                   (0x04 ... 0x80); "KMAC" is part of HDR when ``n_len`` = 0
                                   (the programming model's form), else N from the stream
HMAC inner pass                    HKEY (ipad), MSG, PAD (0x80, zeros, length)
HMAC outer pass                    HKEY (opad), FB, PAD (0x80, zeros, length)
Failed or OP_NOP lane              PAD with SHA-256 framing, output suppressed
Session OP_INIT, OP_UPDATE         the segments above up to MSG (HMAC OP_INIT: HKEY with
                                   ipad, MSG; OP_UPDATE: MSG), no padding, the bytes past
                                   the last whole block to the save buffer
Session OP_FINAL                   MSG (partial block replayed ahead of it), then the
                                   segments above after MSG (KMAC: RENC, PAD; HMAC: PAD,
                                   then the outer pass with the key fetched again)
=================================  ==========================================================

A segment of length 0 is skipped (empty N, S, message or key). The stream segments N, S and
MSG are cut out of the stream at any byte position: a beat that holds the end of one segment
and the start of the next gives two chunks in two cycles. The lane tracks the bytes left in
the segment and the offset in the present beat; the 32-bit subtraction is split into a 5-bit
difference and a borrow into a decrement of the upper bits computed from the register, so the
byte-count path does not hold a 32-bit carry chain.

Byte packer and framer
----------------------

``hce_pad_pack`` has two stages. The chunk register holds one chunk (data, byte count, marker).
The holding stage keeps up to 16 bytes: it appends the registered chunk's bytes at the first
free byte in the cycle where the oldest 8 bytes leave, if they do, and offers the oldest 8
bytes as a word once 8 are held. The byte shift is by the registered held count; the two
placements (after the held bytes, or after the bytes left by this cycle's word) are both built
from registers and the output handshake selects one at the end of the cycle. A marker flushes
the held bytes: the word that carries it has 0 to 8 bytes. Bytes above the held count are
always zero. The packer takes 8 bytes a cycle at any alignment.

``hce_pad_frame`` counts the words of the block and forwards the packer's words. After a fill
marker it adds zero words to the block end (a fill at a block start adds nothing). After the
pad marker it places the padding byte right after the last byte, then zeros, and either:

* SHA-2: the length field in the last one (SHA-224/256) or two (SHA-384/512) words of the
  block, or of one more block when the padding byte leaves no room (the length spill);
* Keccak: bit 7 of the last byte of the rate (the final 1 of pad10*1; it shares the byte with
  the padding byte when the message ends one byte before the rate).

The length field is the pass's bit count: a count of full words (``BASE_W`` = 122 bits, all
that reaches the 128-bit field; a session's ``OP_FINAL`` loads it with the words before the
pass) and the byte count of the final word, zero-extended to 64 or 128 bits.

The word count is a 6-bit low chunk and 29-bit chunks above it (``CountChunks``: four in lane
0, 122 bits; one in lane 1, 35 bits, see "Sizing"), so that no single-cycle
path runs through more than one chunk: a counted full word increments the low chunk, and
chunk k takes a carry in the same cycle when the low chunk and every chunk below k are all
ones. The chunks' all-ones flags are registers, one cycle behind the count, and exact where
a carry uses them: a carry needs the low chunk all ones, and after a carry it is zero, so no
carry follows a change of a chunk in the next cycle; a pass start's load sets the flags from
the loaded value. The count is therefore exact in every cycle. The low chunk is small so that
every pass of more than 64 words (512 bytes) makes carries in simulation; carries out of the
29-bit chunks need 2^35 words and are covered by the checker's rules only
(``hce_pad_wcnt_chk``, bound in ``dv/assert/hce_pad_bind.sv``: a counted word adds exactly one
to the whole count; the flags equal the chunks wherever a carry uses them; the count never
wraps; a pass start never loads a length base with bits above the count).

Per-lane jobs and dual-lane mode
--------------------------------

Each lane has its own job state machine, header register, stream, segment sequencer, packer,
framer, stream counters, length field and status. A job is a whole-core job (lane 0) or a lane
job (``paired`` = 1): one SHA-224/256 job in one 32-bit half of the core. Two lane jobs that
start together (a pair's two headers, the lane-1 header within ``PairWaitCycles`` of lane
0's; the dispatcher writes them in consecutive cycles and the wait covers the crossing's
skew) share one core command (``lanes`` = 11, ``alg`` and ``alg_hi``). With ``LaneJobs`` a
lane takes its next header as soon as its job has ended (squeeze command out, stream
consumed), also while the other lane's job runs, and its command (``lanes`` = 01 or 10) joins
the core's running SHA-224/256 pass at the next block boundary (unified core, "Per-lane
jobs"); so a late partner, a lane freed by an abort, poison, an error or a shorter message,
and a lane whose length field spills into an extra block while the other lane has finished
all need no special case: the lane mask of the core's compressions changes from block to
block. Without ``LaneJobs`` a late partner runs after the job in the other lane, alone, with
the same results. With ``LaneJobs`` no lane waits for a partner: a partner header taken within two cycles
of the lane-0 header shares the first core command (LS_CMD waits for it); a later one joins
the running pass at its next block boundary, however late it arrives, so the pairing window
has no bound in the engine (the dispatcher's ``PAIR_WAIT_CYCLES`` is the only wait).
Without ``LaneJobs`` a lone paired lane-0 header waits ``PairWaitCycles`` (3) cycles: the
dispatcher writes the lane-1 header of a pair in the next aclk cycle into the same header FIFO,
so it reaches the engine within the wait.

Each lane's words flow on their own: a lane's word enters its output buffer once its pass's
command was taken, and leaves whenever the core's registered ready of that lane is high
(``core_pad_word_rdy_i``). Each lane fills its own half of the core's block buffer; while a
lane's half is full (its block waits for the next block start) its words wait in its output
buffer and the other lane's words still reach the core. So a lane whose pass joins the
other lane's running pass, a lane that has finished and a lane whose length field spills
into an extra block never hold the other lane's words. Each lane gets its
own squeeze command with its own status. A lane that fails (poison, short stream) is cut short
and padded while the other lane completes normally.

Overlap with the core: a lane's next header waits in its header register; the lane takes it
as soon as its previous job's squeeze command is out and its stream consumed, and offers its
core command (3 cycles after the header) while the core still computes the previous pass.
The core takes the command into its waiting configuration (or, for a lane job beside a
running SHA-224/256 pass, joins it) and the block words as soon as the lane's half of the
buffer is free, so the framing unit's per-job steps overlap the core's rounds.

Error handling
--------------

Lane status: the first error wins; an abort overrides every other status.

=================================  ==========================================================
Event                              Effect
=================================  ==========================================================
Header check fails                 Status from the check; empty pass, output suppressed;
                                   stream consumed.
Key response with an error         ``ST_KEY_POLICY``, ``ST_KEY_EMPTY`` or ``ST_ECC_KEY`` in
                                   lane 0; empty pass, output suppressed.
Zeroization during a MAC job       Key register cleared at once. From the key request to the
                                   last word of the last pass, lane 0 ends with
                                   ``ST_KEY_ZEROIZED``: the pass is cut short (packer
                                   cleared, padding block), output suppressed. Later, the
                                   key is no longer used and the job is not changed (a
                                   squeeze command already offered is never changed).
Poisoned beat in N, S or MSG       ``ST_RD_SLVERR`` (the dispatcher replaces it with the
                                   job's first read error); pass cut short, output
                                   suppressed, rest of the stream dropped.
Stream ends before its length      ``ST_BAD_LENGTH``; pass cut short, output suppressed.
Stream longer than its length      The extra bytes are dropped up to ``last``.
``abort_i``                        See "Abort".
=================================  ==========================================================

A cut pass still sends whole blocks and a final block, so that the core ends the pass
normally and the squeeze unit pairs the suppressed command with its state.

From the error to the cut the lane's packer takes no chunk. The cut (packer cleared, pad
marker next) waits while the lane's word is offered to the output buffer and the buffer is
full: clearing the packer then would withdraw a word from the buffer's valid/ready write port.
The buffer drains at the core's pace, so the wait ends; the word is taken in the cycle of the
cut, and the padding follows it. Only the error path waits; a healthy pass is not changed.

Abort
  ``abort_i[l]`` ends job lane l with ``ST_ABORTED``; a whole-core job is lane 0's, so bit 0
  ends it and bit 1 leaves it alone. A header of lane l held in the header register is marked
  and its job ends as aborted when it starts. When the abort leaves no lane of the running job
  alive, it is a synchronous flush of the whole engine: the core and the squeeze unit see it in
  the same cycle (the core drops its command ready in that cycle, takes and drops a word
  offered then, and clears its buffer). The framing unit, in the same cycle, clears the output buffers, the lanes' packers
  and framers, and sets ``ST_ABORTED`` in the running job lanes. From the next cycle it sends
  no core command and no word for the aborted job: a core command offered in the abort cycle
  is withdrawn, and a word offered in it is taken and dropped by the core. When the other lane of a pair goes on, only lane l and its
  output buffer are cleared, in the first cycle its word is not held at a full output buffer
  (clearing it then would withdraw a word from the buffer's write port); until then the core
  takes and drops lane l's words, and a core command not yet taken loses lane l. Each aborted lane that has not yet had its final
  squeeze command gets one with ``ST_ABORTED`` (the squeeze unit does not pair such a command
  with a pass); a command offered in the abort cycle is changed to ``ST_ABORTED``. An inner
  digest still owed is no longer waited for and its beats are dropped. A key request already
  out is held until taken and its response awaited (the key port is not flushed). The streams
  are consumed up to ``last``, then the unit is idle.

  A session part that the session control hands over as aborted (CTRL.ABORT came while the
  part waited, or while its restore was asked for or ran: ``sess_cfg_t.err`` =
  ``ST_ABORTED``, decoded as the lane's status) ends exactly as a held header whose lane was
  aborted: the decoded ``ST_ABORTED`` sets the lane's abort flag, so the lane sends no key
  request, no core command and no word, and its squeeze command carries ``ST_ABORTED`` and
  ``no_state`` = 1. Before this rule such a part sent a core command for a pass that no lane
  fed, and the core waited for its block forever (the next part then waited for an idle
  engine, and a later one-shot job ran with the waiting pass's configuration).

  An aborted job lane gets no pass start, whatever its status. This matters for a header
  taken in its abort's own cycle (a session part handed over in the cycle CTRL.ABORT comes,
  or a header taken from the port then): the lane had no job in that cycle, so it is not
  cleared, and where the job's checks failed its status is that error (``ST_CTX_INVALID``
  for a part whose restore failed), not ``ST_ABORTED``. The job still ends as an
  aborted one, with no core command and no word, its squeeze command (or, for a session part,
  the session control's status) carrying that status, and the unit idle once the stream is
  drained. A pass started there would put its pad block into an output buffer that no core
  command opens, and the unit would never be idle again.

  A session part with no core pass (``sess_cfg_t.nocore``: it absorbs no whole block) has no
  core command and no squeeze command, aborted or not: an aborted one, like a finished one,
  goes from its pass to LS_END, drains its stream up to ``last`` and ends; the session
  control, which decides the part's end once the framing unit is idle, sends its status
  (:doc:`ctx`, "Abort of a part").

Queue abort
  ``qabort_i[q]`` ends the jobs of queue ``q`` only (the job header's ``id.queue``): the running
  job of a lane, and a header of that queue held in a header register (marked, it ends when it
  starts), provided the lane's squeeze command has not been offered; a later queue abort leaves
  the job alone, and it completes normally. The lane's pass is cut short through the lane's
  error path (the same cut as poison: the packer takes no more bytes, the padding follows, the
  pass ends with whole blocks), so the core computes the cut pass to its end and the squeeze
  unit pairs the command with its state: neither sees an abort, and no other job's pass, state
  or squeeze request is touched. The lane's error path treats ``ST_ABORTED`` as its own abort
  (no cut), so the cut sets a placeholder status the framing unit never produces otherwise
  (``ST_BAD_FIELD``); the squeeze command of that lane carries ``ST_ABORTED``, ``suppress`` = 1
  and ``no_state`` = 0; the lane status that the session control takes for a session part
  with no core pass (``sess_status_o``) reads ``ST_ABORTED`` too (the cut flag, like the lane
  status, is kept until the lane's next header). A lane whose status already holds an error keeps it (first error
  wins). Squeeze commands of lanes ended by ``abort_i`` carry ``no_state`` = 1: the squeeze unit
  takes no state for them.

Secrets
  The key register is cleared at the job's end, on zeroization and on abort; the packer's
  registers reset to zero, are cleared on every cut (a zeroization cuts the pass) and abort and
  shift zeros in behind the bytes that leave. The core and the squeeze unit are cleared after
  a job cut by a zeroization (:doc:`core`, "Abort and zeroization").

Latency and throughput
----------------------

* Job header to core command: 3 cycles (OP_MAC: 5 plus the key store's latency; a lone
  paired lane-0 header ``PairWaitCycles`` more).
* A stream byte reaches the core word port 2 cycles after its beat is presented (chunk
  register and holding register; the framer and the empty output buffer pass it through).
* One block word per cycle while the stream supplies 8 bytes per cycle, at any alignment of the
  beats and of the segment boundaries; header, fill, key and length words are generated at one
  word per cycle.
* The squeeze command of a pass is offered two cycles after the pass's final word has left
  the lane (one cycle more for lane 1 of a pair).

Words per block against the core's cycles per block (the framing unit is never the limit when
the stream keeps up):

=====================  =====  ====================  =================
Mode                   Words  Core cycles (budget)  Specification
=====================  =====  ====================  =================
SHA-512 family         16     81 (88)               88 per block
SHA-224/256 dual pair  16     65 (72)               72 per pair
SHA-224/256            8      65
SHAKE128, cSHAKE128    21     24 (28)
SHA3-224               18     24
SHAKE256, SHA3-256     17     24 (28)               28 per block
SHA3-384               13     24
SHA3-512               9      24
=====================  =====  ====================  =================

Measured by the engine testbench (``dv/engine``, performance groups, no input gaps, 4 KiB
messages): SHA-512 81.0 cycles per block, dual SHA-256 65.0 cycles per pair of blocks,
SHAKE256 24.0 cycles per rate block; the core sets each figure, the framing unit keeps up.
The core's registered word readies cost no cycle: a lane's ready is high in every cycle its
half of the block buffer has room (the core decides it a cycle ahead; ``hce_core_chk``
asserts the equality), so a lane's words still go at one per cycle from the block start that
empties its half.
The testbench does not measure KMAC or HMAC throughput.

Timing
------

The commands, the key request and the feedback ready come from flops. The stream path has two
register stages inside a lane: the byte shift by the beat offset and the segment byte count
take the beat from the port (the bridge's FIFO output) into the chunk register; the byte mask
and the shift by the held count fill the holding register; the padding byte, the length
field and the byte reversal then drive the lane's output buffer (or, through it, the core's
word port). The core's lane readies, which are core registers, choose the lane whose word is
offered (a 2:1 select of the two buffers' oldest words) and pop that buffer, so the word valid,
the lane choice and the offered word come from registers of the two units and no path runs
from the core's word take (its abort, zeroization and block-load inputs) back into them; no
path runs from the readies into the lanes, which see only their buffer's not-full flag.

The framer's SHA-2 word count (122 bits in lane 0) is a 6-bit low chunk and 29-bit chunks with
registered all-ones flags ("Byte packer and framer"): the longest count path is one 29-bit
increment and its enable (the flat synthesis may map a wide incrementer as a chain of OR
gates, so no increment spans more than one chunk).

The lanes' pass configuration comes from the two header decoders, not from a register (see
"Sizing"): the decoders' checks and encoders lie ahead of the lanes' segment, count and packer
registers. ``make synth-eng`` synthesizes ``hce_pad`` alone (stock OpenROAD flow synthesis,
ASAP7 RVT, slow corner, no wire load, timed with OpenSTA at 2.5 ns with 20 % port delays,
``syn/eng``): worst register-to-register slack 1,336 ps, worst setup slack from a port 906 ps,
worst hold slack 77 ps (figures of "Sizing").

Sizing
------

The unit's registers as ``make synth-eng`` maps them (``hce_pad`` alone; flops counted by
register in the flow's netlist), for the one engine of Secure-boot and each engine of
Datacenter-RoT (the engine has the same parameters in both):

=======================================  =======  ==========================================
Register                                  Flops    What sets its size
=======================================  =======  ==========================================
Key register, SEG_KHDR bytes, length      538      one key slot (``KEY_W`` = 512 bits), used
                                                   by both HMAC passes and by KMAC
Header registers (two lanes)              272      the fields of ``eng_job_t`` that the unit
                                                   reads, 136 bits (the chain and tree view
                                                   is not read and synthesis removes it)
Job registers (two lanes)                 272      the same fields, for the running job
Session register (lane 0)                 197      ``sess_cfg_t`` of the running part
Packers (two lanes)                       396      16 held bytes and one chunk each: 8 bytes
                                                   per cycle at any alignment
Output buffers (two lanes)                264      two 66-bit words each: one word per cycle
                                                   with the core's registered ready
Inner digest slice                        138      a full register slice of one beat
Word counts (lane 0, lane 1)              157      122 and 35 bits (below)
Stream and session counters, states       277
=======================================  =======  ==========================================

In all 2,511 flops, 18,091 cells and 2,433 um2. Two registers of the unit as first built were
not needed, and are gone; each was cut with no change of any cycle count, and the engine's
perf groups measure the same figures (see "Verification"):

* The pass configuration register (``lane_cfg_t`` per lane, 487 flops): it held the decoders'
  output, whose inputs (the lane's job register, lane 0's session register and the HMAC
  outer-pass flag ``sq_outer_q``) do not change from the lane's first pass start to its job's
  end. The job and session registers load when the lane takes its header, in ``LS_IDLE``; the
  register was loaded in ``LS_DEC`` and again in the cycle the inner pass's feedback command is
  taken, which is the cycle ``sq_outer_q`` is set. The lanes read the configuration from their
  pass start on (a job start, in ``LS_DEC``, only clears a lane's segment, counters and
  status), and the core command reads the block size in ``LS_CMD``, so the decoders' output is
  the register's value wherever it is read. Cost: the decoders ahead of the lanes' registers,
  register-to-register slack 1,488 ps before, 1,361 ps after.
* Lane 1's word count, 122 bits wide like lane 0's (87 flops and three 29-bit incrementers):
  lane 1 runs only one-shot SHA-224/256 jobs of a dual pair, with no session length base and
  no HMAC key block, so a pass has fewer than 2^32 message bytes (``LEN_W``) and fewer than
  2^29 full words, which a 35-bit count (the low chunk and one chunk) holds with 6 bits to
  spare; lane 0 keeps all 122 bits, which a session's ``OP_FINAL`` loads with the words of its
  earlier parts (FIPS 180-4 section 5.1.2: a 128-bit length). ``hce_pad_wcnt_chk`` asserts
  both bounds in every lane: no count wraps, and no pass start loads a length base with bits
  above its count.

Before these cuts the same run gave 3,088 flops, 19,829 cells and 2,774 um2, worst slacks
1,488 ps (register to register) and 928 ps (from a port). Left as they are: the key register
(a job reads its key in both HMAC passes and in the KMAC key block, and it is cleared at the
job's end), the header registers (a lane takes its next header while its job runs, so a
lane-0 header does not hold a lane-1 header at the shared port), the output buffers and the
packers (their depth is what one word per cycle at any byte alignment needs).

Verification
------------

The engine testbench's ``test_eng_random`` and ``test_eng_long`` hash messages over 512
bytes, so their word counts carry out of the low chunk, with ``hce_pad_wcnt_chk`` bound; no
mutant of the chunked count was run.

The unit has no testbench of its own; it is verified in the engine testbench (``dv/engine``,
DUT ``hce_engine``, see :doc:`testplan`), whose groups cover every mode, every length within 9
bytes of a block or rate boundary, random beat sizes, HMAC and KMAC keys of 0 to 64 bytes,
XOF lengths, dual-lane pairs with a spilling lane, poison, key errors and zeroization, abort,
reset and unbuilt opcodes, with expected values from the reference model and independent
libraries, KMAC with the function name implied (``n_len`` = 0), and an abort while a core
command or block word is stalled (``test_eng_abort_stalled``). The unit's ports carry the bound
checker ``hce_pad_chk`` (``dv/assert/hce_pad_bind.sv``) in that testbench. The stalled-command
cases of that test place one-block jobs (or an XOF and a one-block pair) after the first job, so
that the backed-up pipeline reaches the command port behind the core's waiting configuration.
A probe outside the suite ran lone paired headers of either lane, lone lane 0 before a
whole-core job, and lane aborts of pairs (digests from the reference model); the suite has no
test of a lone paired header or of a one-lane abort. Not covered there: an abort while a
squeeze command is stalled, and the throughput of KMAC and HMAC.

The sequencer's internal checker ``hce_pad_seq_chk`` (bound by the same file) checks the
header registers (never loaded while full), that a lane takes a header only while idle (a lane
never holds two jobs), that a whole-core job never runs beside a lane-1 job, and the command
ports' lane rules; ``hce_pad_chk`` checks that every squeeze command names its lane's oldest
open job (a lane's result never mixes with the other lane's), that a queue abort input is
known, that a squeeze command with ``ST_ABORTED`` is suppressed, and that ``idle_o`` is high
within 64 cycles once the sequencer holds no job and no header and no pass's final word is
owed (``a_idle_when_empty``).

The session bench (``dv/ctx``, ``sess_abort_invalid_tests``) sweeps CTRL.ABORT over every
cycle of an OP_UPDATE and of an OP_FINAL on an empty slot, from the header handshake to past
the part's status, the hand-over cycle included; the part must end ``ST_CTX_INVALID`` or
``ST_ABORTED``, and the next parts on the slot, a new session and a one-shot job of another
mode must complete with hashlib's digests.

Per-lane output buffers and ``LaneJobs`` = 1 (seed 1, before the core's word readies became
registers): the engine testbench,
all groups (``HCE_JOBS=2 ... pytest -n 2 dv/engine``, the core-level groups included), passed
with every PERF line as before (81.0, 65.0, 24.0; back to back 65, 65, 81, 26), and
``test_eng_lane_reuse`` (new) passed: 213 job lanes, every short lane job of its eight reuse
rounds ending before the long job in the other lane. ``test_eng_abort_stalled`` now waits
for a lane's words held in the framing unit while the core takes none of that lane (the
framing unit no longer offers a word the core does not take); it aborted there three times
and at a stalled command five times. At the top level, Secure-boot seed 1: ``pair_reuse``
(formerly an expected failure), ``pairing``, ``traffic``, ``basic``, ``mac`` and ``ctx_smoke``
passed, with ``c_lone_lane1`` of ``hce_pad_chk`` and of ``hce_core_chk`` hit; Datacenter-RoT seed
1: ``pairing``, ``pair_perf`` (``top_pairing_rate`` 100 %, ``top_pairing_rate_mixed`` 61.98 %,
``top_sha256x2_cycles_per_block_pair`` 65.00), ``traffic``, ``basic``, ``mac`` and ``ctx_smoke``
passed. Not run: seeds 2 and 3, a synthesis of the changed framing unit.

The pass configuration without a register and lane 1's 35-bit word count (seed 1, on the
design with both): the engine testbench, all 41 groups (``HCE_JOBS=2 ... pytest -n 2
dv/engine``, the core-level groups included), passed with every PERF line as before (81.0,
65.0, 24.0; back to back 65, 65, 81, 26); at the top level, Secure-boot seed 1, ``basic``,
``boundary``, ``sweep``, ``mac``, ``ctx_smoke``, ``ctx_sqz_pos``, ``keys``, ``traffic`` and
``memory`` passed (18 cases; ``top_ctx_update_cycles`` 1,448 as before). The session
bench (``dv/ctx/test_ctx.py``, its 9 cases: sessions, squeeze positions, aborts) passed.
Not run: seeds 2 and 3, Datacenter-RoT at the top level, the flat synthesis, the mutants.

What is not built
-----------------

* (Built: multi-part sessions: OP_INIT, OP_UPDATE, OP_FINAL, OP_SQUEEZE and OP_CLEAR of
  every mode, cSHAKE and the keyed sessions (HMAC, KMAC, KMACXOF) included, run through the
  session control (``hce_pad_sess``, the context store microarchitecture, "Keyed sessions"),
  which restores the byte count and replays the partial block, with ``FLAG_KEEP_CTX``.) Chain
  and tree jobs do not pass through this unit: the chain and tree sequencer runs them.
* HMAC keys longer than the block: a key slot holds at most 64 bytes, which is never longer
  than a SHA-2 block (64 or 128 bytes), so the hash-the-key step of FIPS 198-1 section 4 never
  applies and is not built (``sqz_cmd_t.feedback`` is used only for the inner digest).
* (Built: the squeeze position of multi-part sessions, loaded by OP_SQUEEZE as the squeeze
  command's ``start``; the length field's base, loaded from the session's restored byte count;
  the bytepad prefix of a session's OP_INIT, counted apart by the framer: context store
  microarchitecture, "Changes in the framing, core and squeeze units".)
* The unit's internal handshakes (between sequencer, lanes and packer) have no checker; its
  ports are checked by ``hce_pad_chk``, the core checker and the engine port checker.
