Squeeze and output unit (rtl/squeeze)
=====================================

The squeeze unit ``hce_squeeze`` turns the final state of each hash pass into bytes: it
truncates SHA-2 digests, squeezes Keccak output of any length (asking the core for another
permutation after each rate block), converts byte order, and sends the bytes as 8-byte beats
with a byte count and backpressure, either as the job's output or as the digest fed back to the
framing unit (HMAC inner hash, hashed long key). After a job lane's last output byte it sends
that lane's completion status. It runs on ``eclk``, one per engine (``hce_engine``), beside the
unified core (:doc:`core`) and the framing unit (:doc:`pad`). Files
``rtl/squeeze/hce_squeeze.sv`` (request queues, output sequencing, status, abort and key
notice) and ``rtl/squeeze/hce_squeeze_cap.sv`` (the capture register, its parity and the beat
read: byte order and the position shift), list ``rtl/squeeze/squeeze.f``, after
``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and ``rtl/core/core.f``. Handshake checkers on its four stream ports: ``dv/assert/hce_core_bind.sv``.

Parameters: ``CoreIndex`` (reported in ``eng_sts_t.core``, below ``MAX_CORES``) and
``CmdDepth`` (output requests held, at least 2; 4 in the engine), both checked at elaboration.

Interfaces
----------

``pad_sqz_cmd_*`` (``sqz_cmd_t``, from the framing unit)
  One request per pass that produces bytes, in pass order: algorithm, job lane, output length
  (0: the digest size), ``start`` (Keccak: the byte of the first captured rate block where the
  output begins; 0 except for ``OP_SQUEEZE``, see "Squeeze position"), ``feedback``, ``suppress`` (the job lane failed: produce nothing),
  ``no_state`` (the job lane was aborted by ``abort_i`` before its pass ended: no state to
  take), identity and status. A suppressed request without ``no_state`` takes its pass's state
  and sends only its status (a failed or queue-aborted lane, whose pass the core ran to its
  end). Held in one ``hce_fifo_sync`` of ``CmdDepth`` entries per job lane (see "Request
  queues").
``core_sqz_*`` (from the core)
  The final state of a pass, one valid/ready per job lane (``core_sqz_valid_i[l]``,
  ``core_sqz_ready_o[l]``), captured in the handshake cycle; see "Capture". ``core_sqz_w32_i``
  tells whose halves the state holds (SHA-224/256: half l is job lane l's, and each lane's
  offer is its own; otherwise the state is lane 0's, offered and taken by bit 0, both
  halves). ``core_sqz_more_o`` asks, with lane 0's ready, for another permutation of a Keccak
  state.
``out_*`` (``ebeat_t``)
  Output bytes of one job lane after another, never interleaved; ``keep`` is the byte count
  of the beat, ``last`` ends the lane's output, ``lane`` names it. The stream is packed:
  every beat but a lane's last carries 8 bytes (the dispatcher's retire path counts the
  bytes of a write as 8 per beat, :doc:`disp`); ``dv/assert/hce_sqz_pack_chk.sv`` asserts
  it at the engine's output port and on the feedback stream.
``sqz_pad_fb_*`` (``ebeat_t``)
  Digest feedback to the framing unit, same format.
``sts_*`` (``eng_sts_t``)
  One status per job lane after its last output beat: identity, lane, status and the number of
  bytes sent. ``sts_pos_o`` (``SQZ_POS_W`` bits), valid with it: a Keccak request's end
  offset, the bytes of its last rate block that are written (1 to the rate), which the
  session control writes into the slot's header for ``FLAG_KEEP_CTX`` (:doc:`ctx`).
``abort_i[1:0]``, ``idle_o``
  See "Abort". ``idle_o``: no request held, capture register empty.

Every valid/ready port follows the rule of :doc:`common`: an offered beat or status stays
offered, unchanged, until taken, also across an abort.

Capture
-------

The capture register holds 21 words of 64 bits (the largest rate) with a write enable per
32-bit half and a full flag per half. Lane l's ready for a SHA-224/256 state is "half l is
empty" (it does not depend on the offer), so that the lane of a dual pair that finishes first
is captured while the squeeze unit still sends the other lane's previous output; a
SHA-384/512 state (H0..H7 in words 0..7, lane 0's) is captured when both halves are empty.
A Keccak state (the rate lanes) is captured only for the current Keccak request waiting
for it, into an empty register, and not in the first cycle of a request (see below). The core
may start its next pass, or the next permutation, in the capture cycle; a SHA-2 state is
offered from the core's chaining registers while the core already runs the next pass, and is
captured as soon as its halves are free, so the capture overlaps the next pass's rounds.

Re-permutation: ``core_sqz_more_o`` is a register (``more_q``) holding "the bytes still wanted
exceed one rate block" for the current request; the core runs round 0 of the next permutation
in the capture cycle, so a squeeze block costs 24 cycles. The request is computed from this
unit's registers and the core's rate register only. No path runs from the core's parity check
(``core_sqz_err_i``) or from the capture handshake through this unit back into the core's
sequencer; ``core_sqz_err_i`` only enters the capture register's error flags. Its inputs change
at a new request (``more_ok_q`` holds off that request's capture for one cycle), at a capture
(the next capture is a block of beats later) and with the core's rate at a pass command (a
whole block before the pass's first capture).

Request queues
--------------

Each job lane has its own queue of requests, in that lane's pass order (a whole-core job is
lane 0's). With per-lane jobs the two lanes' passes end in any order, and a lane's captured
half must be freed whatever the other lane does: with one queue in arrival order, a lane-0
request waiting for its state at the head would keep a finished lane-1 state in its half,
the core would then offer the next lane-1 state to a full half and stop, and lane 0's state
would never come. So the output side takes, in ``S_IDLE``, a request that may go now:

* one with ``no_state``, or queued behind an abort of its lane (no state to take);
* a SHA-224/256 request whose lane's half is captured, or is being captured in this cycle
  (so the first beat still leaves two cycles after the capture);
* any other request (Keccak or SHA-384/512: lane 0, both halves) once every lane-1 request
  queued before it has gone: each lane-0 entry carries the count of lane-1 requests pushed
  before it (``stamp``, one bit wider than the queue level) and goes when the count of lane-1
  requests taken out equals it. Those lane-1 states come from the core before it, and a
  Keccak state is captured only into an empty register for the current request.

Lane 0 goes first when both may. A SHA-224/256 request thus becomes current only with its
state at hand, so it never holds the output side while the other lane's state waits.

Output
------

=============  ====================================================================
State          Work
=============  ====================================================================
``S_IDLE``     takes a request that may go (see "Request queues"); one with
               ``no_state`` (its lane was aborted before its pass ended) or queued
               behind an abort goes to ``S_STS`` without a pass
``S_WAIT``     waits for the halves of its lane (SHA-2) or the next Keccak capture;
               a discarded request goes to ``S_STS`` (or ``S_CLOSE`` if its stream
               is open)
``S_OUT``      one beat per cycle while the consumer takes it; back to ``S_WAIT``
               after the last lane of a Keccak rate block while bytes remain
``S_CLOSE``    abort or parity error with the output stream open: one one-byte
               beat with ``last``
``S_STS``      the status (not for feedback requests)
=============  ====================================================================

Byte order: SHA-2 words are sent big-endian (FIPS 180-4, section 3.1): a SHA-384/512 beat is
one chaining word byte-swapped, a SHA-224/256 beat is H[2i] then H[2i+1] of the lane's half,
each byte-swapped. Keccak lanes are sent as they are, little-endian (FIPS 202, section B.1).
Truncation: a SHA-2 request sends ``out_len`` bytes (0 or more than the digest: the digest
size of FIPS 180-4); SHA-512/224, SHA-512/256, SHA-224 and SHA-384 are truncations of the
chaining words. A Keccak request sends ``out_len`` bytes, or, for 0, the SHA-3 digest of
c/2 bits (100 - 4 x rate lanes bytes, FIPS 202, section 6.1). Every beat carries 8 bytes but
the last, which carries the bytes left (1 to 8). Latency: first beat two cycles after the
capture, then one beat per cycle; a Keccak request that started at a byte offset that is not
a multiple of 8 spends, at each rate block end before its last byte, one cycle with no beat
(the carry, see "Squeeze position") in place of the short beat it would otherwise send.

Status: ``ST_ABORTED`` after an abort, else ``ST_STATE_PARITY`` after a parity error of the
lane's passes, else the request's status.

Parity errors
-------------

A capture with ``core_sqz_err_i`` marks the halves it filled. A request that finds a mark sends
no bytes (an output stream already open is closed with the one-byte last beat, sent poisoned)
and ``ST_STATE_PARITY``; the core ends a Keccak pass with an error at the capture. A feedback
request with a mark still sends its beats, poisoned, so that the framing unit's HMAC pass
completes; the mark is held for the job lane, the lane's later requests send nothing, and its
status reports ``ST_STATE_PARITY``.

Abort
-----

``abort_i`` has one bit per job lane. Bit l blocks new requests and captures in its cycle (any
bit does), ends the current request if it is lane l's and every queued request of lane l with
``ST_ABORTED`` (the queue keeps a count of its requests per lane, so the number of queued lane-l
requests is known without a search), closes an open output stream of lane l with the one-byte
last beat, and zeroizes the capture halves that belong to lane l (half l of a SHA-224/256
state, both halves of any other state for bit 0) at once, or, while a beat read from them is
offered, as soon as that beat is taken. Requests and captured halves of the other lane go on.

Squeeze position
----------------

A Keccak request keeps its position in the captured rate block in bytes (``pos_q``, 8 bits):
``start`` when it becomes current, advanced by each beat's count. So beats need not be
lane-aligned: a beat carries the 8 bytes from the position on (two capture words shifted by
the position's byte offset, one byte shifter). A beat that reaches the end of the rate block
with exactly 8 bytes left there is a full beat, and the next block's beats start at its byte
0. Where fewer than 8 bytes are left at the block end (the offset is not a multiple of 8) and
the request wants more, no beat is sent in that cycle: the last rate word moves, with its two
stored parity bits, into the carry word of the capture module, the block is released for the
next capture, and the position keeps its byte offset (below 8). The next block's first beat
is read with the carry word as its low word and word 0 of the new block as its high word,
through the same byte shifter (a 2:1 word select ahead of it, no second shifter): the bytes
left from the previous block followed by the first bytes of the new one, 8 in all. After it
the position is the same byte offset of the new block; rates are whole 8-byte words, so
every block of the request keeps that offset, and every beat but the request's last carries
8 bytes. The carry word's parity is checked with the new capture's words before the block's
first beat (a failure ends the request as any capture parity error does, reported at the
address of the last rate word); it is zeroized when its beat is sent, when the request ends
and with any zeroization of the capture halves. After the last beat the position is the end
offset on ``sts_pos_o``: from 1 to the rate, the rate meaning that the next byte needs a
permutation. Positions are compared with the rate and added to, never divided.

A capture gives ``rate - position`` bytes; the re-permutation request (``more_q``) is "the
bytes still wanted exceed that". ``OP_SQUEEZE`` of a saved session restores the state whose
rate block the previous part ended in (its core pass has no block, :doc:`core`) and starts at
the saved offset: below the rate, its first bytes come from that block; at the rate, the first
capture holds none of its bytes, is released at once (``skip_blk``) and permuted again, and the
output starts at byte 0 of the next block. A start past the rate (never written by a commit)
counts as the rate. The first output beat is still the key store's release point.

Verification
------------

Every test below runs in ``make test`` (seed 1; the top-level groups on Secure-boot) with the
squeeze unit's checkers (``hce_sqz_pack_chk``, the core checker's per-lane ``a_sqz_held`` and
``a_sqz_stable``) bound, and every case passes. ``make test-full`` has not been
run on this design.

* Engine testbench (``dv/engine``): fixed modes, SHA-2 and Keccak boundaries, XOF lengths,
  KMAC, HMAC, random jobs, dual lanes, poison, key errors, aborts (``test_eng_abort``,
  ``test_eng_abort_output``, ``test_eng_abort_stalled``, ``test_eng_lane_abort``, and
  ``test_eng_lane_abort_output``: one lane of a pair aborted while its output is sent, the
  other lane completing), backpressure, long messages, reset, bad jobs, parity, and the
  performance groups.
* Session bench (``dv/ctx/test_ctx.py``): ``test_sess`` (squeeze parts from start offsets
  inside a block and at the rate, cSHAKE sessions) and ``test_sess_sqz_pos`` (every start
  position of a SHAKE128 and a SHAKE256 rate block, every beat but a part's last carrying 8
  bytes, every output against hashlib).
* Top level: ``ctx_sqz_pos`` (``HceCtxSqzPosTest``: SHAKE128 and SHAKE256 sessions from 14
  start positions each against one hashlib squeeze), ``ctx`` (``HceCtxSqueezeTest``,
  ``HceCtxRandomTest``), ``ctx_squeeze_keyed``, ``pairing``, ``pair_reuse``, and for the key
  store's notice ``keys`` (``HceKeyZeroizeTest``), ``key_points`` and
  ``key_zeroize_window``.

Not covered: the carry word's parity failure path (no injection reaches the carry word; an
injected capture word fails at its own capture), so that path is reviewed, not run; a test
that makes a lane-1 state wait behind a lane-0 request on purpose (the order case of "Request
queues" is reasoned, and reached only by the pairing traffic). The squeeze unit has no
synthesis of its own in ``make synth-eng`` (see "Sizing"), which times the two-word byte shift
and the carry word select on the path to ``out_o`` with the rest of the unit; the flat
synthesis of the block has not been run since they were built.

Sizing
------

The unit's registers as ``make synth-eng`` maps them (``hce_squeeze`` alone, stock OpenROAD flow
synthesis, ASAP7 RVT, slow corner, no wire load, 2.5 ns with 20 % port delays, ``syn/eng``;
flops counted by register in the flow's netlist); the engine sets the same parameters in both
configurations:

==========================================  =======  =======================================
Register                                     Flops    What sets its size
==========================================  =======  =======================================
Capture words, parity, carry word            1,452    21 words of 64 bits (the SHAKE128 and
                                                      cSHAKE128 rate, 168 bytes), a parity
                                                      bit per half, the carry word
Request queues (``CmdDepth`` = 4 per lane)   608      ``sqz_cmd_t`` entries, 78 bits in lane
                                                      0 (with the stamp), 74 in lane 1
Current request, byte counts, positions      162      ``out_len`` of any XOF length (32
                                                      bits) three times: still to send, not
                                                      yet captured, sent
Key store notice and release                 40       two job identities
States, flags, queue pointers and counts     54
==========================================  =======  =======================================

In all 2,316 flops, 25,844 cells and 3,265 um2; worst slacks 1,609 ps register to register,
853 ps from a port, 78 ps hold.

The capture register is what lets the core permute again, or start its next pass, in the
capture cycle (24 cycles per squeeze block); it is not cut. The request queues are deeper than
the rate of requests needs without output backpressure: a lane's request arrives once per pass
that produces bytes (one per 24 cycles or more), after the pass's last word has left the
framing lane, and the current request ends within 10 cycles of its capture (at most 8 beats of
a fixed digest and its status), so a lane queue then holds the request of the pass that the
core runs and that of the block the core has buffered. Two entries per lane (302 flops, 2,000
flops and 3,021 um2 for the unit) were tried: the engine's perf groups gave the same cycle
figures, but ``test_eng_abort_stalled`` failed, whose stall cases rely on the queues holding
every request that a stalled output backs up, so that the pipeline backs up to the core
command port; with two entries the framing unit stops at its squeeze command port first. The
queues stay at 4 entries.

Not built yet
-------------

* Nothing of this unit's specification is missing.

Key store
---------

``key_zero_i`` (a level) and ``key_zero_id_i`` come from the key store's user register of this
engine: the slot that the job ``key_zero_id_i`` holds is being zeroized and the job has not
reached its release point. Both are registered here, so no path runs from the key store into
the core's capture handshake. A request of that job (not a feedback request, not already
suppressed or failed) ends with ``ST_KEY_ZEROIZED``, sends no byte and has its capture halves
cleared when the notice names it as it becomes current or while it waits for its first
capture; a Keccak capture is held back in the cycle the notice is taken, so that no
re-permutation is asked for a request that ends. A notice in the cycle the request's state is
captured comes too late: the request sends its whole output. ``key_release_o`` pulses, with the
job's identity, in the cycle the first output beat of a job's request is about to be offered
(the job's release point for the key store, :doc:`keys`, "As built"). A request that the
framing unit cut short for a zeroization (``ST_KEY_ZEROIZED``, suppressed) has its capture
halves cleared as it discards them. The capture register has no reset: the reset leaves every
half's zeroization pending, so it is cleared in the first cycle after reset (tests: see
"Verification").
