Context store microarchitecture (rtl/ctx)
=========================================

This document specifies the context store (``hce_ctx``, eclk, one per block) and the parts of
the dispatcher, the framing unit, the unified core and the squeeze unit that multi-part sessions
need. What is built, how it is verified and what is not built are at the end ("Built",
"Verification", "Not built yet"): the context store, the engine's session control and the
dispatcher's slot table are built;
sessions run in every shipped configuration (there is no parameter that turns them off):
``OP_INIT``, ``OP_UPDATE``, ``OP_FINAL`` and ``OP_CLEAR`` of every mode run, cSHAKE sessions
and the keyed sessions (HMAC, KMAC, KMACXOF) included, and so do ``OP_SQUEEZE`` and
``FLAG_KEEP_CTX`` of XOF sessions (KMACXOF included); what is not built is listed in "Not
built yet".
The software view (opcodes, fields, the checks
M1 to M3 and C1 to C4, the session state per slot, the ordering rules, the statuses and reset)
is in :doc:`programming`, "Multi-part sessions";
this document does not repeat it. The reference model of sessions is
``dv/model/hce_ctx_model.py``; it models the slot format below word for word.

Standards: FIPS 180-4 (Secure Hash Standard), FIPS 202 (SHA-3 Standard), NIST SP 800-185
(SHA-3 Derived Functions), FIPS 198-1 (The Keyed-Hash Message Authentication Code).

Files (list ``rtl/ctx/ctx.f`` after ``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and the core's
``hce_core_pkg``, whose ``core_state_word_t`` the restore words use; ``rtl/top/top.f`` lists it
after ``rtl/core/engine.f``):

==============================  ===============================================================
File                            Content
==============================  ===============================================================
``hce_ctx.sv``                  top: slot valid flags, port arbiter, SECDED RAM, zero fill,
                                scrub port, error reports
``hce_ctx_eng.sv``              one engine's transfer sequencer: restore, commit, clear, prefix
                                read, release (one instance per engine)
``hce_ctx_check.sv``            one engine's checks C1 to C3, the state-word skip and the
                                restore's word counts (in ``hce_ctx_eng``, combinational)
``hce_ctx_order.sv``            one engine's word order: the next read of a restore, the next
                                write of a commit and its data (in ``hce_ctx_eng``,
                                combinational)
``hce_ctx_out.sv``              one engine's restore word buffer (in ``hce_ctx_eng``): numbers
                                the state and partial words read back and streams them to the
                                core and the framing unit
``hce_ctx_sbuf.sv``             one engine's save buffer (in ``hce_ctx_eng``)
``hce_ctx_chk.sv``              checker (``dv/assert/hce_ctx_bind.sv``): no slot held by two
                                engines, one RAM operation per cycle, the port used only by
                                its holder, requests held until granted, one engine's flag
                                event at a time; the bind file adds the valid/ready checker on
                                each engine's request, response, restore and partial-block
                                streams
``hce_disp_slots_chk.sv``       checker of the dispatcher's slot table
                                (``dv/assert/hce_disp_slots_bind.sv``): its own count of the
                                jobs in flight per slot against the table's (with its pending
                                increment), one queue and one core per held slot, each
                                dispatched slot job released exactly once, no slot decision
                                while an increment is pending, park registers set only while
                                empty
``rtl/pad/hce_pad_sess.sv``     the engine's session control (see "Changes in the framing,
                                core and squeeze units"), with ``hce_pad_sess_cnt.sv`` (the
                                commit's byte count, in chunks)
``rtl/disp/hce_disp_slots.sv``  the dispatcher's slot table, park registers and affinity
                                counters (see "Serialization against jobs in flight")
``syn/ctx/``                    synthesis of ``hce_ctx`` alone (``bash syn/ctx/run.sh``)
==============================  ===============================================================

Place in the design
-------------------

::

      aclk                               |  eclk
                                         |
  dispatcher ── slot table, affinity     |   engine n (n = 0 .. cores - 1)
  (hce_disp)    (per slot: holder queue, |   ┌──────────────────────────────────────────────┐
      │          core, parts in flight;  |   │ framing unit ◄─ header fields, byte count,   │
      │          per core: resident slot)|   │   (hce_pad)     partial block (restore)      │
      ▼                                  |   │      │  └──── tail bytes, counts ─► save     │
  engine bridge n ═══════════════════════╪══►│      ▼                             buffer    │
                                         |   │ unified core ◄─ state words (ctx_core_*)     │
                                         |   │   (hce_core) ── state read (core_ctx_rd_*)   │
                                         |   │      ▼                                       │
                                         |   │ squeeze unit ◄─ start offset; end offset ─►  │
                                         |   └────────────────────┬─────────────────────────┘
                                         |                        │ request, words, status
                                         |                        ▼
                                         |   hce_ctx: hce_ctx_eng x cores ─► arbiter ─►
                                         |            hce_secded_ram (one port) ◄─ scrub port,
                                         |            slot valid flags, zero fill     RAS unit
                                         |            key generation read ◄─ key store

The context store sits in eclk beside the key store, so that a restore never crosses a clock
domain: a pass whose context is restored starts as soon as its state words are loaded, with no
round trip through the bus side. The dispatcher's slot table in aclk decides only which core a
part goes to and whether it must wait or end with ``ST_CTX_BUSY``; the slot's contents never
leave eclk.

Slot format
-----------

A slot is 64 words of 64 data bits (``CTX_SLOT_WORDS``), each stored with its 8 SECDED check
bits (72-bit codewords, ``hce_secded_ram``); word ``w`` of slot ``s`` is at RAM address
``{s, w}`` (``CTX_ADDR_W`` = 12 bits at 64 slots), so no address needs a multiply. A session
uses at most 49 words; words 49 to 63 are never written by a session (the zero fill writes
them) and never read by a restore.

=========  =======================  ===========================================================
Words      Field                    Content
=========  =======================  ===========================================================
0          header (``ctx_hdr_t``)   see below
1, 2       byte count               bits 63:0 and 127:64 of the 128-bit count of bytes entered
                                    into the hash function: the message bytes of every part,
                                    HMAC's inner key block, the bytepad prefixes of cSHAKE and
                                    KMAC, and the bytes of the partial block
3 .. 10    SHA-2 chaining value     H0 .. H7 (FIPS 180-4, section 6); SHA-224/256 words in bits
                                    31:0 with bits 63:32 zero, SHA-384/512 words in all 64 bits
3 .. 27    Keccak state             lane x + 5y of A[x, y] in word 3 + x + 5y (FIPS 202,
                                    section 3.1.4), as the core's state bank holds it
28 .. 48   partial block            bytes not yet absorbed, byte j in word 28 + j / 8 at bits
                                    8(j mod 8) + 7 .. 8(j mod 8), little-endian, bytes past the
                                    count zero; at most block size - 1 bytes: 16 words for
                                    SHA-384/512, 21 for SHAKE128 (167 bytes)
=========  =======================  ===========================================================

Header word (``hce_pkg::ctx_hdr_t``, bit 0 first):

=========  ==============  ===================================================================
Bits       Field           Meaning
=========  ==============  ===================================================================
1:0        ``state``       ``ctx_state_e``: ``CTX_ST_EMPTY`` 0, ``CTX_ST_ABSORB`` 1,
                           ``CTX_ST_SQUEEZE`` 2; 3 is never written and reads as invalid
2          ``keyed``       HMAC (a SHA-2 mode) or KMAC/KMACXOF session
3          ``no_cust``     cSHAKE session with N and S both empty: padded as SHAKE (NIST SP
                           800-185, section 3.3)
4          ``at_iv``       the session has absorbed no whole block: its state is the initial
                           value (SHA-2 IV, Keccak all-zero state), the state words are not
                           stored, and a restore starts the core with ``CINIT_IV``
7:5        —               zero
15:8       ``mode``        ``mode_e`` of the session
23:16      ``part_bytes``  bytes in the partial block, 0 to block size - 1 (the byte count
                           modulo the rate is not computed in hardware: SHAKE128's 168 and the
                           other rates are not powers of two)
31:24      ``sqz_off``     squeeze state: bytes of the present output block already written,
                           1 to the rate; the rate means the next byte needs a permutation
35:32      ``key_slot``    key slot a keyed session is bound to
47:36      —               zero
63:48      ``key_gen``     the key slot's load count (``key_gen_t``) when ``OP_INIT`` ran
=========  ==============  ===================================================================

Besides the array, the context store keeps one valid flag per slot in flops (``NumCtx`` bits,
reset to 0). A slot whose flag is 0 is EMPTY whatever the array holds, so reset empties every
slot in one cycle and an unwritten word is never decoded by a restore. The flag is set by the
header write of a commit (which leaves the session in ABSORB or SQUEEZE) and cleared by a
clear transfer (below).

RAM and macro
-------------

One ``hce_secded_ram`` with ``TwoPort`` = 0 (one port: a read or a write per cycle),
``DataWidth`` = 64, ``Depth`` = ``NumCtx`` x 64; responses two cycles after the read, one per
cycle. The port moves one 64-bit word per eclk cycle (3.2 GB/s), which is the width of the
core's restore port (``core_state_word_t``, one lane or chaining word per cycle) and of its
state read port, so a transfer never waits on either side.

=================  ==================  ==================================================
Configuration      Array               Mapping under ``HCE_ASAP7_MACROS``
=================  ==================  ==================================================
Datacenter-RoT     4,096 x 72 bits     four ``fakeram7_2048x39`` (two rows of two, 78 bits
                   (294,912 bits)      a row, 6 padded); 13,548 um2 of macro
Secure-boot        256 x 72 bits       one ``fakeram_256x128`` (56 bits padded);
                   (18,432 bits)       1,404 um2 of macro
=================  ==================  ==================================================

Both arrays are above 4,096 bits, so both map to macros through ``hce_ram_1p_tiles``; the
mapping above is what its rule (least area with the per-tile allowance, :doc:`common`) picks
for these sizes from the platform's macro list. One port is enough: a 1 KiB SHA-256 part uses
the port for 29 cycles (restore and commit, below) against about 1,040 cycles of compression,
so four cores with short parts load it to about 10 %; the worst case, four SHAKE128 sessions
taking 0-byte parts back to back, is one restore and one commit of 49 words each per part and
the arbiter's round-robin bounds a transfer's wait to three others (at most 3 x 50 cycles).
A second port (the ``fakeregfile`` macros) would need 64 tiles of ``fakeregfile_128x64`` at
Datacenter-RoT.

Interfaces
----------

All on ``eclk``/``rst_ni``; valid/ready unless noted, the rule of :doc:`common`.

==========================  ==================================================================
Port group (per engine n)   Contract
==========================  ==================================================================
``eng_ctx_req_*``           ``ctx_req_t`` from the framing unit (the chain and tree sequencer
                            for ``SEQ_PRE_CTX``): operation (``ctx_op_e``: restore, commit,
                            clear, prefix read, release), slot, the part's opcode, mode and
                            message length, and ``state_kept`` (the core has run no pass since
                            this engine's last commit). Taken in order. A restore answered with
                            ``ST_OK`` opens a part, which the engine's next request ends: a
                            commit, a clear or a release (the part's pass failed; nothing is
                            written, no RAM cycle). A restore answered with another status
                            opens no part.
``ctx_eng_rsp_*``           ``ctx_rsp_t`` to the framing unit, one per request: the check
                            result (``ST_OK``, ``ST_ECC_CTX``, ``ST_CTX_INVALID``,
                            ``ST_KEY_CHANGED``), the header fields and the byte count, and
                            whether the state words were skipped. For a restore it comes after
                            the header and count words and before the state words. A C4 error
                            in a state or partial-block word is a pulse on ``ctx_eng_ecc_err``
                            with the word's address (and ``poison`` on a partial-block word);
                            an uncorrectable count word is the response's ``ST_ECC_CTX``. A
                            request for a slot at or past ``NumCtx`` (which the dispatcher's
                            check M1 keeps from the engines) is answered ``ST_CTX_INVALID``
                            with no RAM operation, so that it never aliases another slot.
``ctx_core_*``              Restore words to the core's ``CINIT_RESTORE`` load
                            (``core_state_word_t``: chaining word or lane ``idx``, ``last``);
                            the chaining words of a prefix read leave on the same port (the
                            engine steers them to the sequencer).
``ctx_core_rd_idx``,        The core's state read port (combinational, valid while the core is
``core_ctx_rd_*``           idle), read one word per cycle by a commit.
``ctx_pad_part_*``          Partial-block words to the framing unit (``ebeat_t``: 8 bytes,
                            ``keep`` the byte count of the word, ``last``), after the
                            response.
``pad_ctx_tail_*``          Tail words from the framing unit into this engine's save buffer
                            (same type): the bytes of the part past its last whole block.
``sqz_off`` (no port)       The squeeze unit's end offset for a FINAL or SQUEEZE with
                            ``FLAG_KEEP_CTX`` reaches the store in the commit request's
                            header (``ctx_req_t.hdr.sqz_off``), which the framing unit fills
                            in: the store needs no port of its own for it.
``ctx_key_gen_slot``,       The key store's load count of one key slot (combinational read of a
``key_ctx_gen``             register per key slot in the key store), for C3 and for the
                            header of a keyed ``OP_INIT``.
``ras_ctx_scrub_*``         Scrub requests from the RAS unit (``ctx_scrub_req_t``: word
                            address), lowest priority.
``ctx_ras_err_*``           ``ctx_err_t`` pulses to the RAS unit: corrected or uncorrectable,
                            RAM word address, and whether a job or the scrubber read it.
``ras_ctx_inj_*``           Injection levels and codeword masks of the RAS unit's injector
                            (next functional write, next read; :doc:`common`, :doc:`ras`),
                            and the done pulse ``ctx_ras_inj_done_o``.
==========================  ==================================================================

The types are in ``hce_pkg`` ("Context store"). The core ports exist (:doc:`core`); the others
are built with the unit. ``ctx_eng_idle_o`` per engine (no transfer, no open part, nothing
buffered) and ``ctx_zero_done_o`` (the zero fill after reset has finished) are status outputs.
In ``hce_engine`` the ports are named ``ctx_req_*``, ``ctx_rsp_*``, ``ctx_ecc_i``,
``ctx_core_*``, ``ctx_rd_idx_i``, ``ctx_rd_data_o``, ``ctx_rd_ok_o``, ``ctx_part_*``,
``ctx_tail_*`` and ``ctx_abort_o``.

Transfers
---------

``hce_ctx_eng`` turns each request into one transfer on the RAM port; the port arbiter
(``hce_arb_rr`` over the engines, then the zero fill and the scrub port at fixed lower
priority) grants a whole transfer, which keeps the port until its last word, so that a restore
streams to its core one word per cycle. Cycle counts are eclk cycles from the request's
handshake, with an idle port.

Restore (``CTX_OP_RESTORE``: ``OP_UPDATE``, ``OP_FINAL``, ``OP_SQUEEZE``)
  1. Grant (1 cycle), header read (2 cycles of RAM and decode latency), check C1 to C3 in one
     registered stage (1 cycle): the valid flag, ``state`` and ``mode`` against the request,
     ``key_gen`` against the key store's count of ``key_slot`` for a keyed session. A failure
     ends the transfer with its status in the response; nothing else is read.
  2. Words 1 and 2 (byte count), then the state words (8 for SHA-2, 25 for Keccak) unless skipped
     (see "Context affinity"; they are also skipped for an ``at_iv`` session and for an
     ``OP_UPDATE`` with ``part_bytes`` + ``msg_len`` below the block size, which absorbs no block),
     then the partial-block words (``ceil(part_bytes / 8)``), one read per cycle. State words go to
     the core as restore words, ``last`` on the final one; the count and partial words go to the
     framing unit.
  3. An uncorrectable word (C4) is passed on with ``ctx_eng_ecc_err``: the framing unit cuts the
     part and ends it with ``ST_ECC_CTX`` (the core's loaded state is then never used or saved),
     and the context store clears the slot's valid flag at once and zero-fills the slot's 49
     session words before it gives up the port. It does the same after a failed C1 or C3 and
     after an uncorrectable count word, so a restore that ends the session empties the slot by
     itself; the engine's later release (or clear) only ends the part. A corrected word is used
     as corrected and reported to the RAS unit.

  Words read: R = 3 + S + P (S = 0, 8 or 25; P = 0 to 21). Measured by the unit bench on an idle
  port, from the request's handshake: the response after 11 cycles (grant, header read and
  decode, check, the two count words), the last of 8 SHA-256 state words leaves after 19, with
  two partial words after 21; with the state skipped, two partial words after 13; an empty slot
  answers after 6 (``ST_CTX_INVALID`` from the valid flag, nothing read).

Commit (``CTX_OP_COMMIT``)
  At the end of a successful ``OP_INIT`` or ``OP_UPDATE``, and of an ``OP_FINAL`` or ``OP_SQUEEZE``
  with ``FLAG_KEEP_CTX``. The framing unit asks for the commit after the pass has ended without an
  error (and, for a FINAL or SQUEEZE, after the last output byte has left the squeeze unit and its
  end offset has arrived); until then nothing of the part is in the slot. The commit writes the
  state words (read from the idle core's state read port, one per cycle), the count words, the
  partial-block words (from the save buffer) and the header last, then sets the valid flag. A part
  that absorbed no whole block does not write the state words (``state_wr`` = 0): the slot's are
  still right, or, for an ``OP_INIT``, the header says ``at_iv``. An ``OP_INIT`` commit writes
  all 49 session words, zero where the part has no data (state words at the IV, partial words
  past ``part_bytes``), so that every word of a valid slot is a codeword written since reset
  whatever the zero fill has reached (see "Reset"); it takes 51 cycles from the request to the
  response. For a keyed ``OP_INIT`` the
  header takes the key store's load count of ``key_slot`` read at the commit; it equals the count
  of the key the part used, because a load or zeroization of a key slot waits for, or ends, the
  slot's users. Words written: 3 + S + P; the response 2 cycles after the last of them is
  issued (grant, header write). The core takes no pass
  command until the commit's last state read (the framing unit holds the next job's core command).
  A commit that has been asked for is not stopped by an abort (see "Abort of a part"): from
  the cycle after the part's end is decided until the commit's response the engine keeps lane
  0's abort from the context store's engine port (whose save buffer it would zeroize) and from
  the core (whose state the commit reads), and the context store answers the commit, clear or
  release even if an abort came; only a restore's or prefix read's response is dropped by an
  abort.

Abort of a part
  One rule, for CTRL.ABORT (the engine's lane 0 abort) and a queue disable (the framing unit's
  queue abort) alike: the session control decides a part's end in one cycle, and the record's
  status and the slot always agree (:doc:`programming`, "What a failed part does to the
  slot"). The decision cycle is

  * for ``OP_CLEAR``, the cycle its clear request is loaded (the request is then offered until
    taken and the clear takes effect);
  * for a part whose restore fails (C1 to C3, an uncorrectable count word), the cycle its
    response is taken (the part opens nothing; the store has emptied the slot where the check
    says so);
  * for every other part, the end of its pass (``pass_end`` in ``hce_pad_sess``): the cycle
    the squeeze unit's status of a part with a core pass arrives, or the first cycle the
    framing unit is idle again after a part with no core pass (which has no core command and
    no squeeze command, aborted or not: :doc:`pad`, "Abort").

  An abort up to and including the decision cycle ends the part ``ST_ABORTED`` and leaves the
  slot as it was: the part ends with a release (no RAM cycle) or, before its request, with
  none. In that cycle the abort still reaches the core and the context store's engine port,
  which zeroize the core's state and the save buffer, so no commit may follow it. From the
  cycle after the decision the decided end takes effect (the commit, clear or release runs;
  the engine keeps the abort from the core and the store's port until its response) and the
  part reports the status decided (``ST_OK`` for a committed part and for a clear). A queue
  abort ends a part only while its lane's squeeze command is not yet offered (:doc:`pad`,
  "Queue abort"): its cut placeholder status is reported as ``ST_ABORTED`` both in the squeeze
  command and in the lane status the session control takes for a part with no core pass. How
  the phases before the decision end:

  * waiting for the engine: no request is sent; the header is handed over as aborted
    (``sess_cfg_t.err`` = ``ST_ABORTED``: no core pass, :doc:`pad`, "Abort");
  * restore request offered and not yet taken, or taken in the abort cycle: the request is
    not withdrawn; the context store applies the abort to it (its transfer runs without a
    response or a word for the engine, and opens no part) and the session control takes no
    response for it;
  * restore running (header, count, state and partial reads): the response and every word
    not yet offered are dropped; a partial word offered and not taken in the abort cycle is
    kept in a register of the restore word buffer and offered until taken (valid holds until
    ready on ``ctx_pad_part_*``); a state word offered to the core in the abort cycle is
    dropped, as the core's abort rule states for its restore port (:doc:`core`, "Abort and
    zeroization": no handshake is taken in the abort cycle, and the pass is gone after it);
    the context store's checker counts the restore's words afresh after an abort;
  * header handed over (an abort in the hand-over cycle reaches the framing unit with the
    header it takes), pass running or no pass: the framing unit ends the lane as aborted
    and the session control ends the part ``ST_ABORTED`` with a release at its decision
    cycle.

Bounded port hold
  A restore streams its words at the consumers' pace: the core takes the state words once
  its pass command is taken, the framing unit the partial words once the header is handed
  over. A restore whose buffer is full with no read in flight for ``PauseCycles`` (8) cycles
  gives up the port (an ``E_DONE`` cycle, then ``E_PAUSE``) and asks for it again once its
  buffer has room or an abort came, resuming at the next word (no header read, no second
  response). An engine that does not take its words therefore holds the port for at most
  ``PauseCycles`` cycles at a time, and the other engines' transfers go on; the slot stays
  held by the engine. On the usual path (the core's command taken a few cycles after the
  response) the buffer never stalls that long, so the restore's timing is unchanged. The
  checker ``hce_ctx_eng_chk`` (bound to every ``hce_ctx_eng`` in ``hce_ctx_bind.sv``) asserts
  the bound (``a_restore_stall_bound``) and covers a pause (``c_restore_paused``).

Clear (``CTX_OP_CLEAR``)
  For ``OP_CLEAR``, at the end of an ``OP_FINAL`` or ``OP_SQUEEZE`` without ``FLAG_KEEP_CTX``, and
  after ``ST_ECC_CTX``, ``ST_KEY_CHANGED`` or ``ST_KEY_ZEROIZED`` of an ``OP_UPDATE``, ``OP_FINAL``
  or ``OP_SQUEEZE``. The valid flag is cleared in the grant cycle; then the 49 words the session
  may use are written with the codeword of zero, one per cycle. The response comes 2 cycles after
  the request (the flag is cleared in the grant cycle); the zero writes keep the port (a later
  transfer of any slot waits for them), so that the slot's old words are overwritten before
  anything else reads the array. From the response on the engine no longer holds the slot: a
  transfer of the slot from another engine waits for the port and then finds it empty.

Prefix read (``CTX_OP_PREFIX``)
  For ``OP_CHAIN`` or ``OP_TREE`` with ``SEQ_PRE_CTX``. Header and count words, checked as for
  a restore of an ``OP_UPDATE`` of the job's mode, plus the sequencer's own rule (a whole,
  non-zero number of blocks, no partial block) and an unkeyed session (the inner state of an
  HMAC session would let chain steps compute with a key outside its policy):
  ``ST_CTX_INVALID`` otherwise; then the 8 chaining words to the sequencer's midstate register
  (:doc:`seq`, "Midstate reuse"). The slot is not changed, except that an uncorrectable word
  (``ST_ECC_CTX``) clears it as for a restore.

Save buffer
  Per engine, 21 words of 64 bits in flops (1,344 bits), written by the framing unit's tail
  words during the pass and read by the commit. It decouples the part's tail from the slot:
  writing the tail straight into the slot would destroy the old partial block before the part
  is known to succeed. The buffer is zeroized after each commit and on abort.

Serialization against jobs in flight
------------------------------------

Two engines never hold one slot: the dispatcher's slot table (below) dispatches a part whose
slot is held only to the core of the holding job, and the context store serves one engine's
requests in order. The checker asserts that no two ``hce_ctx_eng`` instances have a transfer
or an open part (restore taken, commit or clear not yet done) on the same slot, with one
comparison per pair of engines (at most six), no search of the slot table.

Slot table (dispatcher, aclk, one entry per slot in flops: 64 x 7 bits at Datacenter-RoT)
  ``held`` (parts and ``SEQ_PRE_CTX`` jobs in flight, 0 to ``MaxJobs``), ``queue`` and
  ``core`` of the holders. A job that uses slot s (multi-part, or chain and tree with
  ``SEQ_PRE_CTX``) is decided in the check and pick stage, from the entry of s alone:

  * ``held`` = 0: dispatched by the affinity rule below; the entry takes the job's queue and
    core, ``held`` = 1.
  * ``held`` > 0 and another queue: the job completes at once with ``ST_CTX_BUSY`` through
    the direct completion FIFO (no core, no read).
  * ``held`` > 0 and the same queue: if the holder's core has room (fewer than ``MaxJobs``
    jobs) and the holding job is the youngest job on that core, the job goes right behind it
    on that core (``held`` + 1); the engine runs it after the holder's commit, with its state
    still in the core. Otherwise it waits in the queue's park register (one per queue) until
    ``held`` returns to 0, and is then dispatched by the affinity rule.
  * ``held`` is decremented when the engine status of a holding job arrives in the retire
    path (the engine sends a part's status only after its commit or clear has finished).

``hce_disp_slots`` (rtl/disp) holds the slot table, the park registers' slots, per core the
lane-0 jobs in flight in order (``MaxJobs`` deep: the retire of a core's oldest job names the
slot to decrement, and the youngest one says whether a part may follow its holder) and the
resident slots with the two counters of "Context affinity". It decides ``NumCand`` pick
candidates at once (``ctx_slot_act_e``: run on a core, ``ST_CTX_BUSY``, park, stall), each from
its slot's entry, its queue's park register and four compares with the resident slots; a
dispatch, a park and a retire per core update it on the next edge (a retire and a dispatch of
the same cycle act in that order), except the dispatch's increment of the held count, which is
registered and applied one edge later (:doc:`disp`, "Slot table entries in the window").

As built, ``hce_disp_win`` instantiates ``hce_disp_slots`` and decides every part (a core job
of ``OP_INIT``, ``OP_UPDATE``, ``OP_FINAL``, ``OP_SQUEEZE`` or ``OP_CLEAR``) from it, all pick
candidates at once: the window's entries, the incoming job and one parked job:

* RUN: the part goes to the table's core (behind its slot's holder on the holder's core, to
  the idle resident core, or to the usual core, which is the window's round-robin choice of
  an idle core, else a core with room); the window's other rules (queue order, fences, room on
  the core) apply as to any whole-core job.
* BUSY (the slot is held by a job in flight of another queue): the part leaves through the
  window's direct completions with ``ST_CTX_BUSY`` and no core.
* PARK: the part, the oldest job of its queue in the window, moves from the window into its
  queue's park register (``hce_disp_win`` holds the job's fields, one ``disp_job_t`` without
  the chain and tree view per queue; ``hce_disp_slots`` its slot and valid bit). It takes one
  pick cycle and leaves the issue stage free. The queue's later jobs then go on, except those
  that use the parked job's slot (STALL) and fenced ones (a fenced job also waits for its
  queue's park register to empty).
* The parked candidate: each park register whose slot's held count is 0 may leave (one table
  read per queue); the lowest such queue's job is the extra candidate, decided as a parked
  job (the same-slot STALL rule does not apply to it) and picked by the usual rules; its pick
  empties the park register, whether it goes to a core or (not possible while its held count
  is 0) completes directly.
* STALL: the part waits where it is and holds the later jobs of its queue: a part that uses
  its queue's parked job's slot, or a second part that must park while its queue's park
  register is full (the programming model's limit).
* A dispatch of a lane-0 or whole-core job updates the table; the retire path's release of a
  core's lane 0 is the table's retire, with ``ST_OK`` taken from the engine status and the
  lane's read-error status and "ends its session" taken as an engine status with output bytes
  (an ``OP_FINAL``; an ``OP_CLEAR`` leaves the dispatcher's residency set, which only makes a
  later ``OP_INIT`` of the slot prefer that core). The residency is a hint; the engine's own
  resident slot decides the skip of the state words.
* The two counters leave ``hce_disp_win`` and ``hce_disp`` (``ctx_multi_o``,
  ``ctx_resident_o``) for the CSR block, which reads them as ``PERF_CTX_MULTI`` (0x330) and
  ``PERF_CTX_RESIDENT`` (0x338) in the performance counter range; ``PERF_CTRL`` neither
  stops nor clears them (they are the dispatcher's, 32 bits, saturating). The session
  performance test reads them there.

The descriptor
check (``hce_desc_check``) runs the checks M1 and M2. Parts run in every configuration: no
parameter of ``hce_top``, the dispatcher or the engine turns them off. The top-level
environment's queue model (``dv/top/hce_sess_queue_model.py``) predicts them with the context
model (``dv/model/hce_ctx_model.py``).

Park register (per queue, one job)
  A parked job holds only the later jobs of its queue that use the same slot or are fenced;
  other jobs of its queue pass it, and other queues never see it. One comparison per queue
  (the slot of the parked job against the slot of the queue's next job). A second job of the
  same queue that must park while the register is full holds its queue until the register
  empties: the programming model states this limit.

Context affinity
----------------

Dispatcher (aclk)
  Per core a resident slot register and its valid bit: set when a multi-part job of slot s is
  dispatched to the core (and cleared in any other core whose register holds s: four
  compares); cleared when any other job is dispatched to the core, and when a job of the core
  completes with a status other than ``ST_OK`` or ends its session. A job with ``held`` = 0
  goes to the core whose resident slot is s if that core is idle (no job in flight); it never
  waits for that core: if it is busy, the job takes the usual choice (an idle core, else one
  with room) and its state is restored there. Two counters (32 bits, saturating, read
  through the CSR block as ``PERF_CTX_MULTI`` and ``PERF_CTX_RESIDENT``): multi-part jobs
  dispatched, and jobs dispatched to their resident core. The top-level test reports both.

Engine (eclk)
  The hint is not trusted for correctness. ``hce_ctx_eng`` keeps its own resident slot and
  valid bit: set by this engine's commit of slot s, cleared by a commit or clear of s from
  another engine, by this engine's clear of s, by any restore or prefix read of another slot
  and by any request whose ``state_kept`` is 0 (the core has run a pass since the last commit:
  the session control clears its kept state at every pass command the core takes, including
  the chain and tree sequencer's, whose jobs do not pass the session control). A restore
  skips the state words only when the engine's register holds s and the request's
  ``state_kept`` is 1 (no pass since the commit, no abort, no zeroization); the header,
  count and partial words are still read, because the framing unit keeps none of them across
  jobs. The core then starts with ``CINIT_KEEP``.

Gain: 8 restore words for a SHA-2 part, 25 for a Keccak part, per part that follows its
predecessor on the same core. On an idle engine the restore overlaps the read of the part's
first bytes (below), so affinity shortens a part's latency little; it shortens each part's
core time, which counts when parts of several sessions queue for the cores.

Changes in the framing, core and squeeze units
----------------------------------------------

Framing unit (:doc:`pad`)
  The session control is a module of its own, ``hce_pad_sess``, between the engine's job port
  and ``hce_pad``, with small hooks in ``hce_pad_seq`` (the pass control ``sess_cfg_t`` taken
  with the header), ``hce_pad_dec`` (the parts' checks and message length), ``hce_pad_frame``
  and ``hce_pad_lane`` (below). As built, it takes one part at a time: a part waits until the
  engine is idle (the jobs ahead of it and their statuses have left), and the next header
  waits until the part's status has left. This gives up the overlap of a part with the jobs
  around it on its engine, and is what the cycle figures below measure.

  * The partial block is replayed on lane 0's stream ahead of the message (the session
    control multiplexes ``ctx_pad_part_*`` and the bridge's stream; the part's message length
    is ``part_bytes`` + ``msg_len``), rather than from a byte source of its own inside the
    lane: the packer places the new bytes right after the old ones at any alignment, as it
    does within a stream. The bridge's beats are shown to the framing unit only once the
    header they belong to has been handed over (headers handed against last beats passed),
    so that a beat of a waiting part is never offered and then withdrawn; the replayed words
    likewise only from the cycle after the header's hand-over. An abort during the replay
    ends it, except a replayed word offered and not taken in the abort cycle: it stays offered
    (the context store's restore word buffer keeps it, see "Abort of a part") and the lane,
    whose aborted job drains its stream up to ``last``, takes it. A partial word that the
    store holds with no replay to take it is taken and dropped by the session control.
  * The context store requests leave a register of the session control (``ctx_req_t`` and
    its valid), loaded as the state machine enters the request state, so that the request
    reaches the store's request register from a flop. The commit's byte count (``cnt`` +
    ``msg_len``) has its carry split at bit 32: the low word's add, and the increment (the
    common cells' parallel-prefix incrementer) and all-ones flag of each 32-bit chunk of the
    upper 96 bits, are registered while the header is handed over; after the registers the
    carry into each chunk (the flags of the chunks below it) selects the incremented chunk or
    the count's own, and the commit takes the incremented or the plain upper word. No path
    crosses more than 32 bits of the count in one cycle (the flat synthesis may map a wide
    incrementer as a chain).
  * The restore response leaves the context store's register, and no carry from it runs
    wider than a byte and a bit in its cycle. The pass's message length (``part_bytes`` +
    ``msg_len``) is the low byte's add, whose carry selects the upper 24 bits of ``msg_len``
    incremented (from the part's header register) or its own; the test for no core pass
    compares ``msg_len`` with the block size less ``part_bytes`` (a 10-bit subtract). The
    length base (the restored count less ``part_bytes``) registers, with the count, the low
    byte's subtract and its borrow and the all-zero flags of the 30-bit chunks of the upper
    120 bits; at the header's hand-over, the next cycle, the borrow into each chunk (the
    borrow and the flags below it) selects the chunk's decrement (the same incrementer on its
    complement) or the chunk, and the framing unit takes the result into its register. No
    path crosses more than one chunk in a cycle, and the hand-over is the cycle after the
    response. No 128-bit carry chain is left in the session control; the framer's 122-bit
    word count is chunked too (a 6-bit low chunk whose registered carry the upper bits take a
    cycle later: :doc:`pad`, "Byte packer and framer").
  * The framer's SHA-2 word count (``BASE_W`` = 122 bits, all that reaches the 128-bit length
    field) is loaded at the pass start with the restored byte count minus ``part_bytes``,
    over 8, and counts the pass's words (replayed ones included) on top.
  * An ``OP_INIT`` or ``OP_UPDATE`` pass has no padding (``frame_cfg_t.nopad``): the framer
    counts the pass's bytes down from ``part_bytes`` + ``msg_len`` and decides at each block
    start, from that count alone (no division by the block size): fewer than a block left, the
    rest of the pass goes to the tail port (``tail_*``, to the save buffer); fewer than two,
    this block is the last one sent to the core and carries ``msg_last``. The pad marker that
    ends the message ends the pass. A part with no whole block (``sess_cfg_t.nocore``) has no
    core command and no squeeze command; its commit writes the header, count and partial
    words only, and the session control sends the part's status itself. The framing unit's
    port checker (``hce_pad_chk``) expects no squeeze command for such a part.
  * The part's squeeze command captures the state and produces no bytes for ``OP_INIT`` and
    ``OP_UPDATE``; the engine status of every multi-part job is held until its commit or
    clear has been answered, so that the dispatcher frees the slot only after the slot is
    written.
  * ``OP_FINAL`` segments: the replayed partial block and ``MSG``, then those of the one-shot
    job after its message (``RENC`` and ``PAD`` for KMAC; ``PAD``; the HMAC outer pass with
    the key fetched again). ``OP_INIT`` segments: those of the one-shot job up to and
    including ``MSG`` (keyed sessions: "Keyed sessions" below). A cSHAKE ``OP_INIT`` with N or S
    frames bytepad(encode_string(N) || encode_string(S), rate) as the one-shot job does; the
    framer counts the prefix's bytes apart (``pre_bytes_i``, the segments' byte counts, no
    division) and takes its tail decisions from the message's first byte on, and when the
    message has less than a block the prefix's last block carries ``msg_last``. Such a part
    always has a core pass. The header's ``no_cust`` records N and S both empty (NIST SP
    800-185, section 3.3); later parts carry no N or S, and the ``OP_FINAL`` pads with the
    cSHAKE byte (0x04) unless ``no_cust`` is set (SHAKE's 0x1F). The byte count in the slot
    does not include the prefix (it is read only for the SHA-2 length field).
  * Checks C1 to C4 come back in the restore response; the framing unit ends a failed part as
    it ends a job whose header check failed (empty pass from the IV, output suppressed, stream
    consumed): the session control hands the header over with the status in
    ``sess_cfg_t.err``. An uncorrectable state or partial word found after the response
    (``ctx_eng_ecc_err``) ends lane 0 with ``ST_ECC_CTX`` through the lane's error path
    (``sess_ecc``). A clear runs as an ``OP_NOP`` of the framing unit after the clear's
    response, so that its stream is consumed and its status comes the usual way.
  * ``OP_FINAL`` with ``FLAG_KEEP_CTX`` runs as an ``OP_FINAL``, and then commits instead of
    clearing: the state words (read from the idle core: the state whose rate block the last
    output byte came from), the header with ``state`` = ``CTX_ST_SQUEEZE``, ``part_bytes`` 0
    and ``sqz_off`` the squeeze unit's end offset (``sts_pos_o``, taken with the held status).
    ``OP_SQUEEZE`` restores the slot (C2: the squeeze state) and hands the framing unit a pass
    with no padding, no message byte and no block (``sess_cfg_t.sqz``): its core command has
    ``noblk`` (the core offers the restored or kept state at once) and its squeeze command
    ``start`` = ``sqz_off``; then a commit as above (with ``FLAG_KEEP_CTX``) or a clear.
  * The engine always has its session control; the engine bench (``dv/engine``), which has
    no context store, sends no parts.

Unified core (:doc:`core`)
  * ``CINIT_RESTORE`` and ``CINIT_KEEP`` are used as specified; an update pass ends in
    ``ST_PRESENT`` with the chaining value (SHA-2) or state (Keccak) in the bank and
    registers, which the commit reads while the core is idle.
  * For ``OP_SQUEEZE`` a pass with no blocks (``core_cmd_t.noblk``): restore (or keep), then
    ``ST_PRESENT`` at once. When ``sqz_off`` equals the rate the squeeze unit releases that
    first capture with a request for a permutation, so the core needs no case of its own.

Squeeze unit (:doc:`squeeze`)
  * A request of ``OP_SQUEEZE`` starts at byte ``sqz_off`` of the restored rate block (the
    start offset ``sqz_cmd_t.start``); its position counter within the rate block (reset at
    each permutation, a compare with the rate and no modulo) gives the end offset, sent on
    ``sts_pos_o`` with the request's status to the session control, which puts it in the
    commit's header (the first text named a port ``sqz_ctx_pos_*`` to the context store).

Keyed sessions
--------------

HMAC (FIPS 198-1, section 4)
  ``OP_INIT`` fetches the key, runs the inner pass on (K0 XOR ipad) || message and commits the
  inner state; the byte count includes the key block. ``OP_UPDATE`` continues the inner hash
  without the key. ``OP_FINAL`` checks C3, pads the inner hash, fetches the key again and
  runs the outer pass on (K0 XOR opad) || inner digest from the IV. The key never enters the
  slot; the inner state is key-dependent and is treated as secret (never readable, zeroized
  at the session's end).
KMAC and KMACXOF (NIST SP 800-185, section 4.3)
  ``OP_INIT`` absorbs bytepad(encode_string("KMAC") || encode_string(S), rate),
  bytepad(encode_string(K), rate) and the message; ``OP_FINAL`` absorbs its message,
  right_encode(L) with L = 8 x ``olen`` (KMACXOF: 0) and the padding. The key is not used
  after ``OP_INIT``; C3 still ends the session at its next part if the key slot changed.
Key load count
  The key store counts every load and zeroization of each key slot (``key_gen_t``, 16 bits,
  reset to 0, wrapping). ``OP_INIT`` stores the count; C3 compares it. From its C3 check to its
  commit a keyed part is a user of its key slot for the key store: a zeroization then waits
  for it or ends it with ``ST_KEY_ZEROIZED``, as for ``OP_MAC``.
As built
  * The dispatcher carries ``FLAG_HMAC`` of an ``OP_INIT`` to the engine as ``eng_job_t.hmac``
    (the descriptor check takes keyed parts); a later part learns that its session
    is keyed, and its key slot and load count, from the restore response's header, and the
    session control hands the framing unit the part's key slot in the header
    (``eng_job_t.key_slot``) and the key request in ``sess_cfg_t`` (``key``, ``key_hold``,
    ``key_sess``, ``key_gen``, ``hmac``).
  * The framing unit sends the part's key request after the hand-over, so after C3, from the
    same states as an ``OP_MAC`` job (``LS_KREQ``, ``LS_KRSP``): a FETCH for a keyed
    ``OP_INIT`` and for an HMAC ``OP_FINAL`` (its outer key block), a HOLD for every other part
    of a keyed session. Every request of a part after its ``OP_INIT`` carries
    ``key_req_t.sess`` and the session's load count: the key store answers ``ST_KEY_CHANGED``
    if the slot was loaded or zeroized since the ``OP_INIT`` (a change after the context
    store's C3) and ``ST_KEY_ZEROIZED`` while a zeroization of the slot is under way, so that
    the key is never taken from a slot that has changed. A ``ST_OK`` answer makes the engine
    a user of the key slot until the part's status leaves the engine, after its commit or
    clear. The framing unit and the squeeze unit apply a zeroization notice to the part as to
    an ``OP_MAC`` job (:doc:`keys`, "As built"): one that reaches the part before its release
    point cuts it with ``ST_KEY_ZEROIZED`` and no output; a later one (a part with no core pass:
    after the end of its pass) waits for the part's end, its commit or clear included.
  * An ``OP_UPDATE``, ``OP_FINAL`` or ``OP_SQUEEZE`` that ends with ``ST_KEY_CHANGED`` or
    ``ST_KEY_ZEROIZED`` after a restore that passed asks for a clear: the session ends and its
    slot is zeroized. The same statuses of an ``OP_INIT`` end it with a release (the slot as it
    was); any other key status of the part's own request (``ST_KEY_EMPTY``,
    ``ST_KEY_POLICY``, ``ST_ECC_KEY``) too.
  * HMAC ``OP_INIT``: the pass frames the key block HKEY (K0 XOR ipad, one whole block) and
    the message with no padding; the framer counts the key block's bytes with the message's
    for its tail decisions, so that the tail (to the save buffer) holds message bytes only and
    the key never enters the slot; the session's byte count starts at the block size. Such a
    part always has a core pass. HMAC ``OP_FINAL``: its first pass continues the inner hash
    (restored state, replayed partial block, the padding's length from the count with the key
    block) and feeds its digest back as the ``OP_MAC`` inner pass does; the outer pass (HKEY
    with opad, the digest, its own length) starts from the IV.
  * KMAC and KMACXOF ``OP_INIT``: HDR, HDR2, S, FILL1, KHDR, KEY, FILL2 and the message with no
    padding and no right_encode(L) (``lane_cfg_t.renc_en``), the two bytepad prefixes counted
    apart by the framer (``pre_bytes_i``); ``OP_UPDATE`` and ``OP_SQUEEZE`` add no key or
    encoding segment, ``OP_FINAL`` adds RENC and PAD (0x04).
  * The key register of the framing unit is cleared at the end of each part; a HOLD's
    response carries no key byte.

Reliability and scrubbing
-------------------------

* A single-bit error is corrected on every read (restore, prefix read, scrub) and reported
  on ``ctx_ras_err_*``; the RAS unit counts it. A restore does not write the corrected word
  back (the commit of the same part rewrites the slot).
* A double-bit error read by a restore ends that part only (``ST_ECC_CTX``), clears the
  slot's valid flag and zero-fills the slot; the RAS unit logs it with the word address,
  which the completion's ``detail`` field also carries. Other engines' transfers, jobs and
  queues are not affected: the transfer ends normally on the port.
* Scrub hook: the RAS unit's scrubber sends one word address at a time on
  ``ras_ctx_scrub_*``; the context store reads it when no transfer holds the port and the
  word's slot is valid and not held by an engine (one compare per engine), decodes it and
  reports the result. A corrected word is written back in the next free cycle, unless a
  transfer of that slot has been granted meanwhile. An uncorrectable word found by the
  scrubber is reported and left as it is: the slot's owner learns of it as ``ST_ECC_CTX`` at
  its next part. The scrubber walks slots that are not valid too once the zero fill after
  reset has finished (their words are then codewords of zero).
* Injection: while ``ras_ctx_inj_wr_i`` is high the next functional write (an engine's commit
  or slot clear, or a scrub write-back) stores its codeword XOR ``ras_ctx_inj_wmask_i``; while
  ``ras_ctx_inj_rd_i`` is high the next read is decoded XOR ``ras_ctx_inj_rmask_i``; either
  pulses ``ctx_ras_inj_done_o``, which ends the RAS unit's command. The zero fill after reset
  never takes a write injection ("Reset"): the store holds the RAM's write level low in every
  cycle where the fill runs and the port is free (the only cycles in which the fill writes; an
  engine's RAM operations start the cycle after its grant), a qualifier of three registers, so
  a command armed during the fill stays armed until a session or the scrubber writes.

Reset
-----

``rst_ni`` clears the valid flags (every slot EMPTY at once), the engines' resident
registers, the save buffers and the port arbiter. The zero fill then writes the codeword of
zero to every word of the array, one per free cycle at the lowest priority but the scrub port
(4,096 cycles at Datacenter-RoT on an idle port, 10.2 us; 256 at Secure-boot); requests are
served meanwhile. The fill skips the 49 session words of a slot whose valid flag is set: a
commit wrote them after the reset, and writing zeros over them would destroy that session
(the first text of this section missed this). It still writes words 49 to 63 of such a slot,
and an ``OP_INIT`` commit writes all 49 session words (see "Commit"), so the scrubber, which
starts after the fill, only ever reads codewords. The fill is the RAM's initialization, not a
functional write: it takes no injection ("Reliability and scrubbing"). The
dispatcher's slot table and resident registers are reset with ``arst_ni``. The context store
is reset with the engines, by either domain's reset (``rst_ni`` is the engines' reset, the AND
of the synchronized ``erst_ni`` and ``arst_ni``), so each domain may be reset alone
(:doc:`integration`): an engine-domain reset alone empties every slot, and the jobs it ends
reach the dispatcher as ``ST_ABORTED`` statuses that release their slot table entries; a
bus-domain reset alone, which forgets the slot table, resets the store's engine ports with the
engines whose transfers they serve and empties every slot too, so no session outlives the
dispatcher's record of it. Parts submitted after either reset find their slot empty
(``ST_CTX_INVALID``); a new ``OP_INIT`` opens a new session. Run: groups ``reset_mixed_eclk``
and ``reset_mixed_aclk`` (``tc_reset_mixed_*.py``: sessions, chain jobs and MAC jobs in flight
at the reset, every later job checked).

Cycle budget: ``top_ctx_update_cycles``
---------------------------------------

The figure: aclk cycles from the doorbell's AXI4-Lite W handshake to the write response of the
completion record of a 1 KiB ``OP_UPDATE`` of a SHA-256 session whose slot holds no partial
block, on an idle engine with 20-cycle memory, as the 64-byte latency is counted
(:doc:`architecture`, "Cycle budgets"). The specification sets no limit for it; the budget
below is the design's allocation, to be checked against the measured figure when the unit is
built. Engine cycles count 1.25 aclk each.

=====================================================================  ===========  ===========
Step (unit)                                                            Without      With
                                                                       affinity     affinity
=====================================================================  ===========  ===========
Doorbell to the job at the dispatcher (as the 64-byte job)                  37           37
Slot table and core choice in the check and pick stage, issue                2            2
Data read to the first message bytes at the engine, crossing              32.75        32.75
Restore: 16 eclk (8 with the state skipped) from the header's arrival    (20)         (10)
at the engine; overlapped with the data read above, so not counted
Framing unit to the first block word                                      11.25        11.25
16 SHA-256 compressions of 65 eclk plus 2; the stream supplies a         1,302.5      1,302.5
block every 8 eclk
Commit: 1 + 11 words (SHA-256 state, count, header) + 1 eclk               16.25        16.25
Status crossing to aclk                                                     3.5          3.5
Completion record: command, beats, AW, write response (no output           30           30
write to wait for)
Total                                                                    1,435.25     1,435.25
=====================================================================  ===========  ===========

Measured (README, "Measured results"; ``make test``, group ``ctx_perf``, ``HceCtxPerfTest``,
Datacenter-RoT, seed 1): 1,442 aclk cycles with affinity, 7 cycles (0.5 %) above the budget,
and 1,469 without (1,441 before the dispatcher's input stage, cause not analysed). The read model serves the four bursts of the 1 KiB read one after the
other, so the later bursts come later than the specification's 20-cycle memory would bring
them, and the figure is an upper bound. Figures within a cycle of each other with and without
affinity are what the budget predicts: on an idle engine the restore overlaps the read of the
message.

The restore starts when the part's header reaches the engine, about 25 aclk cycles before the
first message word does, so on an idle engine both cases give the same figure: affinity is
worth 8 eclk of core time per SHA-256 part (25 per Keccak part), which shows in the
throughput of many sessions, not in this latency. A part's latency is 133 aclk cycles above
its compressions; a FINAL adds the padding block, the output and its write response.

Responses and resident slots
----------------------------

* ``ctx_op_e`` is 3 bits wide and has ``CTX_OP_RELEASE``: a part whose restore was answered
  ``ST_OK`` but whose pass failed (read error, poison, parity, abort) ends without writing
  the slot, and no other request does that.
* A restore that fails C1, C3 or an uncorrectable count or later word empties the slot itself
  (valid flag at once, zero writes before the port is released); a failed restore opens no
  part, so the engine sends nothing after it. Every request is answered, a clear and a
  release included.
* The zero fill after reset skips the session words of valid slots (it would otherwise
  overwrite sessions committed before it reached them), and an ``OP_INIT`` commit writes all
  49 session words, so that the scrubber never reads a word no one wrote.
* A commit that writes no state words (the part absorbed no block) leaves the engine's
  resident slot as it is: setting it would let the next part skip the state words while the
  core holds another session's state (a one-byte ``OP_UPDATE`` between parts of two sessions
  on one engine).
* From the response of a clear (and the zero writes after C1, C3, C4) the engine does not
  hold the slot; the zero writes still keep the port.
* The squeeze unit's end offset reaches the store in the commit's header, not on a port of
  its own; a prefix read's chaining words leave on the restore word port.
* A slot at or past ``NumCtx`` is refused (``ST_CTX_INVALID``, no RAM operation).
* The other engines' resident slots are cleared from the pulses of the engine that sets or
  clears a valid flag, not from the port holder's: a clear clears its flag in its grant
  cycle, before the store's holder register names the engine.
* A chain or tree pass clears the session control's kept state (it sees every pass command
  the core takes), so a part after a chain or tree job on the engine restores its state words
  (see "Context affinity").
* Any request with ``state_kept`` = 0 clears the engine's resident slot, and the session
  control reports the state kept again after every commit. Otherwise a part of another slot
  that ran a pass between a commit of slot s and a part of s that absorbed no block (an
  ``OP_SQUEEZE`` of an XOF session, which runs as a failed empty pass) would leave the engine
  claiming s while the core holds that pass's state.
* The partial block is replayed on the lane's stream rather than from a byte source inside
  the lane; the framer decides the tail at each block start from a byte count, and a part
  with no whole block has no squeeze command (the framing unit's port checker allows it).

Built
-----

``rtl/ctx`` (``hce_ctx``, ``hce_ctx_eng``, ``hce_ctx_check``, ``hce_ctx_order``,
``hce_ctx_out``, ``hce_ctx_sbuf``),
``rtl/pad/hce_pad_sess.sv`` and the hooks in the framing unit, ``rtl/disp/hce_disp_slots.sv``
with the park registers and the affinity counters (read as ``PERF_CTX_MULTI`` and
``PERF_CTX_RESIDENT``), the descriptor checks M1 and M2 and the spreading of parts over the
cores in the dispatcher, the prefix read of chain and tree jobs with ``SEQ_PRE_CTX`` (sent by
the chain and tree sequencer on its engine's port, which ``hce_engine`` gives to the sequencer
while it owns the core, the chaining words steered to its midstate register; such a job is a
slot user of the dispatcher's slot table, not a multi-part job for the affinity counters:
:doc:`seq`, "Built in this release"), one ``hce_ctx`` in eclk at the top level attached to
every engine, the checkers ``dv/assert/hce_ctx_chk.sv`` and ``dv/assert/hce_disp_slots_chk.sv`` and their
bind files (listed in ``dv/assert/all.f``). Keyed sessions: the session control's key
request fields, the framing unit's keyed parts (``hce_pad_seq``, ``hce_pad_dec``,
``hce_pad_key``, ``hce_pad_lane``), the key store's session checks (``hce_keys_use``) and the
dispatcher's ``eng_job_t.hmac``; the engine port checker allows one key request per session
part.

Synthesis (README, "Measured results"; ``make synth-ctx``, ``hce_ctx`` alone at
Datacenter-RoT, eclk 400 MHz, ASAP7 slow corner, ports at 20 % of the period): worst setup
slack on data paths +849.1 ps (port to port), hold +67.2 ps, 62,068 cells, 22,100 um2 with
four ``fakeram7_2048x39`` macros.

Verification
------------

Status: ``make test`` runs every group below at seed 1 (the top-level groups on Secure-boot,
``ctx_perf`` on Datacenter-RoT); every case passes, ``HceCtxPrefixTest`` (the prefix read of
chain and tree jobs) included. Of ``make test-full`` (both configurations, seeds 1 to 3),
group ``ctx`` was run at seed 1 with the prefix read built (:doc:`seq`, "Verification of the
specification"); the rest of it has not been run on this design.

* Reference model (``dv/model/test_ctx_model.py``): the model of sessions against one-shot
  results of hashlib (SHA-2, SHA-3, SHAKE), pycryptodome (cSHAKE, KMAC), cryptography (HMAC)
  and the openssl command line (KMACXOF): every mode and HMAC with every SHA-2 mode on random
  chunkings, a two-part session cut at every byte of two blocks, 64 interleaved sessions at
  Datacenter-RoT and 4 at Secure-boot, the squeeze continuation after ``FLAG_KEEP_CTX``,
  every descriptor and session check with the slot compared word for word, failed parts
  that change nothing, double-bit errors in every word kind, single-bit correction, the key
  load count, clear, reset, the prefix read, the slot table rules, two queues on one session,
  and the slot format against ``hce_pkg`` and this document.
* Unit benches (``dv/ctx/test_ctx.py``): ``test_ctx`` (``hce_ctx`` at 4 engines and 64
  slots and at 1 engine and 4 slots, against a slot model: directed transfers, the affinity
  skip, random parts on every engine with backpressure, key reloads, double-bit errors in
  each word kind, scrub correction, reset with sessions open, a slot past the count, and
  ``ctx_slow_consumer``, which makes a restore give up the port); ``test_disp_slots``
  (``hce_disp_slots`` against the model's ``HceSlotTable``); ``test_sess`` (``hce_engine``
  with ``hce_ctx`` at 4 and 64 slots: interleaved sessions of every mode, bad parts, squeeze
  parts, cSHAKE sessions); ``test_sess_sqz_pos``; ``test_sess_abort`` (aborts of parts in
  every cycle of their restore, ``dv/ctx/sess_abort_tests.py``, and queue aborts,
  ``dv/ctx/sess_qabort_tests.py``).
* Top level (``dv/top``): ``ctx_smoke``, ``ctx`` (``HceCtxRandomTest``: 64 interleaved
  sessions; ``HceCtxSqueezeTest``, ``HceCtxTwoQueuesTest``, ``HceCtxBadTest``,
  ``HceCtxPrefixTest``, ``HceCtxResetTest``), ``ctx_perf``, ``ctx_ecc``, ``ctx_rderr``,
  ``ctx_sqz_pos``, ``ctx_keyed``, ``ctx_keyed_race`` (zeroization, key reload and CTRL.ABORT
  racing keyed parts at 2 or 3 delays per part at Secure-boot and 1 or 2 at Datacenter-RoT),
  ``ctx_squeeze_keyed``, and the abort groups ``ctx_abort_restore``, ``ctx_abort_commit``,
  ``ctx_abort_keep``, ``ctx_abort_parts``, ``ctx_abort_phases``, ``ctx_abort_noblock``,
  ``ctx_abort_noblock_init``, ``ctx_abort_noblock_squeeze``, ``ctx_qdisable_noblock`` and
  ``ctx_abort_clear``.

Not covered: KMAC keys under 4 bytes (no independent implementation takes them; the model is
the reference); byte counts past 2^32 (the padding's length field modulo 2^64 is checked
against no library); no top-level test makes a restore stall long enough to give up the port
(``c_restore_paused`` is hit by ``test_ctx`` only); the keyed races are not swept cycle by
cycle.

Not built yet
-------------

* After the commit of a keyed ``OP_INIT`` or ``OP_UPDATE`` the core still holds the
  session's inner state until its next pass (there is no path that reads it out); the save
  buffer is zeroized after the commit and the slot after the session's end.
* The state words of a restore aborted in the cycle they are offered to the core are
  dropped (the core's abort rule); the session bench's abort sweeps
  (``dv/ctx/sess_abort_tests.py``) abort parts in every cycle of their restore, the cycles
  in which the core takes restore words included.
* No top-level test makes a restore stall long enough to give the port up
  (``c_restore_paused`` not hit at the top level); the unit bench's ``ctx_slow_consumer``
  does, and the bound is asserted on every run.
* One part at a time per engine (see "Framing unit" above).
* The park registers are built for all eight queues in every configuration (``hce_disp``
  passes no queue count to ``hce_disp_win``): at Secure-boot six of them are never used.
