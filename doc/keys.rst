Key store microarchitecture (rtl/keys)
======================================

This document specifies the key store (``hce_keys``, eclk, one per block), its load port and
CSR path in aclk, the key path into the engines and zeroization, and what the other units owe
it. The unit is built and runs HMAC and KMAC jobs at the top level. "As built" gives the
details of the RTL and their reasons, and holds where the text below is less exact; the
parts not built are listed under "Not built yet". The software view of the statuses is in
:doc:`programming`; the registers of the key range are listed in "CSR path" below and in
:doc:`periphery`. The reference model is ``dv/model/hce_key_model.py`` ("Reference model"
below).

Standards: FIPS 198-1 (The Keyed-Hash Message Authentication Code, section 4: K0, ipad, opad),
NIST SP 800-185 (SHA-3 Derived Functions, sections 2.3 and 4: encode_string, bytepad, KMAC
and KMACXOF), AMBA AXI and ACE Protocol Specification (AxPROT, section "Access permissions").

Files (``rtl/keys/keys.f``, listed after ``rtl/pkg/pkg.f`` and ``rtl/common/common.f``;
the checker is ``dv/assert/hce_keys_chk.sv``, bound by ``dv/assert/hce_keys_bind.sv``). As
built, the slot state flops live in ``hce_keys_op`` (their only writer) and the user registers
in ``hce_keys_use``; ``hce_keys`` holds the crossing's engine side, the zero fill, the RAM and
its port arbiter:

======================  ====================================================================
File                    Content
======================  ====================================================================
``hce_keys.sv``         top: slot state flops, RAM port arbiter, user registers, outputs
``hce_keys_intake.sv``  aclk: intake register, port and CSR path arbiter, the request
                        crossing and the done report back
``hce_keys_use.sv``     key requests: engine arbiter, policy check, word reads, response
                        register; the user and retiring registers
``hce_keys_op.sv``      operations: close, zero writes, drain of the users, slot update,
                        the zero fill after reset
``hce_keys_chk.sv``     checker (``dv/assert/hce_keys_bind.sv``): handshakes, one operation
                        at a time, no RAM read for a refused request, a closing slot
                        answers ``ST_KEY_EMPTY``, a user's notice held until its end, the
                        response register zero outside its pulse, no completion accepted
                        without room in the acceptance crossing and every acceptance read
                        in eclk in order, no accepted completion naming a user, a free
                        retiring register for every user, a retiring register freed only
                        by the record of the job that filled it
======================  ====================================================================

Place in the design
-------------------

::

        aclk                                         |  eclk
                                                     |
  key port ──► intake register ◄── CSR path          |
  (valid/ready)  (one operation) (KEY_* registers)   |
        │ key_done_o ◄────────── done report ◄───────╪──┐
        └── req toggle (hce_sync_2ff) ───────────────╪─►│ hce_keys
            data: quasi-static, captured in eclk     |  │  slot state flops (key_meta_t)
            ack toggle ◄─────────────────────────────╪──│  SECDED RAM {slot, word}
                                                     |  │  user, retiring registers
  RAS unit ◄── key_err_t (event crossing) ◄──────────╪──│  scrub port ◄── eclk scrubber
  CSR read: KEY_SLOT_VALID, KEY_SLOT_LOCKED ◄────────╪──│  (bit maps, hce_sync_2ff)
                                                     |  │
                                                     |  └─ key_req / key_rsp / zeroize
                                                     |     notice / release / end
                                                     |     ──► engine n framing unit

Slot format
-----------

``NumKeys`` slots (16 at Datacenter-RoT, 2 at Secure-boot). Each slot is a key of 0 to 64 bytes,
its length, a valid bit, a policy word, a lock bit and its load count.

Key bits
  In one ``hce_secded_ram`` with ``TwoPort`` = 0 (a read or a write per cycle), 64 data bits
  and 8 check bits per word (72-bit codewords), word address {slot, word} (``KEY_ADDR_W`` =
  7): word w of slot s holds key bytes 8w to 8w + 7, byte 8w in bits 7:0. Bytes at and above
  the length are zero. Datacenter-RoT: 128 words, 9,216 bits, above the 4,096-bit limit, so
  mapped to macros through ``hce_ram_1p_tiles``; Secure-boot: 16 words, 1,152 bits, a
  behavioural array.
Slot state (``key_meta_t``, flops, reset to zero)
  ``valid``, ``closing`` (a load or zeroization is under way: no new user), ``locked``, ``len``
  (``KEY_LEN_W`` bits), ``policy`` (``key_policy_t``) and ``gen`` (``key_gen_t``, the load
  count). They are not secret; they are flops so that the policy check and the count that the
  context store reads (:doc:`ctx`, "Interfaces") need no RAM read.
Load count
  ``gen`` advances by one, wrapping at 2^16, each time a LOAD, LOAD_LOCK or ZEROIZE of the slot
  takes effect; a refused operation or a LOCK does not change it; a reset of either domain
  sets it to 0 (the key store's eclk side and the context store are reset with the engines, so
  the context store is emptied by the same reset).

Policy
------

The policy word (``key_policy_t``, 32 bits, on the load port and in KEY_POLICY):

=======  ==========  ==============================================================
Bits     Field       Meaning
=======  ==========  ==============================================================
5:0      ``hmac``    bit m: HMAC with ``mode_e`` m (SHA-224, SHA-256, SHA-384,
                     SHA-512, SHA-512/224, SHA-512/256)
15:6     —           zero (unkeyed modes never use a key)
19:16    ``kmac``    bit m: ``mode_e`` m (KMAC128, KMAC256, KMACXOF128, KMACXOF256)
23:20    —           zero
31:24    ``queues``  bit q: queue q may use the key
=======  ==========  ==============================================================

So bit m of bits 19:0 is ``mode_e`` value m, as the engine's request names it. Reserved bits
and queue bits of absent queues are stored as zero whatever the load carries. A key with no
mode bit or no queue bit set is loaded and can never be used (a way to park a slot).

Checks of a FETCH request, in order, from the slot state flops in one registered stage:
``valid`` = 0 or ``closing`` = 1: ``ST_KEY_EMPTY``; the request's mode bit 0: ``ST_KEY_POLICY``;
the request's queue bit 0: ``ST_KEY_POLICY``. A refused request reads no RAM word and returns
a zero key. A request of a keyed session part after its OP_INIT (``key_req_t.sess``: every
HOLD, and the FETCH of an HMAC OP_FINAL) is checked first against the session's load count:
``closing`` = 1: ``ST_KEY_ZEROIZED``; ``valid`` = 0 or another ``gen``: ``ST_KEY_CHANGED`` (both
end the session, :doc:`ctx`, "Keyed sessions"). A HOLD is checked for that only: the policy
cannot change without a load, which advances the count. A request with a slot index at or
above ``NumKeys`` never reaches the key store (dispatcher check 6, ``ST_BAD_FIELD``).

Operations
----------

Four operations (``key_op_e``), from the load port or the CSR path, one at a time:

==============  ============================================================================
Operation       Effect
==============  ============================================================================
LOAD            Zeroize the slot (as ZEROIZE), then store key, length and policy; valid.
LOAD_LOCK       As LOAD, then set the lock bit.
ZEROIZE         End the slot's users that have not passed their release point, wait for
                every user to end, clear the key words, length, policy and valid bit.
LOCK            Set the lock bit of the slot as it is (loaded or empty); nothing else.
==============  ============================================================================

Refusals (``key_refuse_e``, checked in this order; a refused operation changes nothing):

===================  =================================================================
Reason               When
===================  =================================================================
``KEY_REF_BUSY``     CSR path only: a KEY_CMD write while its previous operation is
                     not done (KEY_STATUS.BUSY); the write answers SLVERR, sets
                     KEY_STATUS.REFUSED, REASON and SLOT for that command (DONE 0),
                     and ERR_CAUSE.KEY and ERR_CAUSE.LOCKED; the operation in flight
                     goes on and its done report sets KEY_STATUS again
``KEY_REF_SLOT``     slot index at or above ``NumKeys``
``KEY_REF_CSR_OFF``  CSR path only: LOAD, LOAD_LOCK or LOCK while CFG_LOCK.KEY_CSR is 1
``KEY_REF_LENGTH``   LOAD or LOAD_LOCK with a length above 64
``KEY_REF_LOCKED``   LOAD or LOAD_LOCK of a locked slot from either path; ZEROIZE of a
                     locked slot from the CSR path
===================  =================================================================

The lock holds until a reset of the engine domain or of the bus domain. A locked slot can be
zeroized only over the load port (the SoC key manager may revoke a key; software may not), and
it then stays empty and locked: nothing can be loaded into it until reset. Every operation,
taken or refused, gives one done report (``key_done_t``): on the port ``key_done_o`` with the
reason, on the CSR path in KEY_STATUS; a refused one also sets ERR_CAUSE.KEY.

An operation in flight (taken, its report not yet given) when the engine domain is reset ends
with its one report, refused with ``KEY_REF_RESET``: that reset empties and unlocks every slot,
so nothing the operation did is left. The path stays not ready until the zero fill after the
reset is done ("Reset"). A reset of the bus domain resets the load port and the CSR path
themselves: an operation in flight then gets no report.

Load port
---------

Ports (aclk): ``key_valid_i``, ``key_ready_o``, ``key_op_i`` (``key_op_e``),
``key_slot_i`` (4 bits), ``key_data_i`` (512 bits, key byte 0 in bits 7:0), ``key_len_i``
(7 bits), ``key_policy_i`` (32 bits, ``key_policy_t``), and the done report ``key_done_o``
(pulse) with ``key_done_reason_o`` (``key_refuse_e``) and ``key_done_slot_o``. A transfer is
taken when valid and ready are both high; ``key_data_i`` is used only by LOAD and LOAD_LOCK.
``key_ready_o`` is high while the intake register is empty and no operation is in flight;
it is low from the handshake until that operation's done report, and during the zero fill
after reset.

Intake and crossing
  The transfer (or a KEY_CMD of the CSR path; round-robin when both are waiting) is taken
  into the word crossing cell ``hce_cdc_hold`` (:doc:`common`; ``u_op_hold``, ``ClearOnAck`` =
  1), whose hold register in aclk is the intake register (``key_load_t`` and a valid bit). Its
  request toggle crosses through ``hce_sync_2ff``; the cell's destination register in eclk
  captures the hold register on the synchronized toggle (the hold register is stable from the
  toggle's flip until the acknowledgement: the SDC bounds the path like a synchronizer input)
  and is the operation register of ``hce_keys_op``, zeroed when the operation's report is
  taken. The acknowledgement toggle returns through ``hce_sync_2ff`` and the hold register is
  then zeroed in aclk. A key therefore sits in aclk flops for about 8 aclk cycles per load.
  The done report returns through a second cell (``u_done_hold``, eclk to aclk).
Load latency (estimate, to be measured)
  Handshake to eclk capture about 4 eclk cycles; the eight zero writes and the eight key
  writes of a LOAD 16 cycles; the slot is valid after the drain (at once with no user); the
  done report reaches aclk about 4 aclk cycles later: about 30 eclk cycles for a load of a
  slot with no user. Measured: 26 aclk cycles from the port's handshake to ``key_done_o``
  for a load of a slot with no user (``tc_key_mac.py``, Datacenter-RoT, seed 1, the
  testbench's clocks; 23 to 24 before the operation and its report crossed through
  ``hce_cdc_hold``, whose destination registers add a cycle each way).

Key use
-------

Request (``key_req_t``, one per engine, valid/ready, from the framing unit)
  Slot, mode, lane, and three fields that ``key_req_t`` gains with the RTL (an edit of
  existing package lines not made here): ``queue`` (the job's queue, for the policy),
  ``kind`` (``key_use_e``: FETCH returns the key; HOLD, for a keyed session part that needs no
  key bytes, registers the engine as a user and returns none), ``sess`` (a part after its
  session's OP_INIT) and ``gen`` (with ``sess``, the load count from the session's header:
  another count is ``ST_KEY_CHANGED``, "Policy"). Every OP_MAC job and
  every keyed OP_INIT sends a FETCH; a keyed OP_UPDATE, OP_SQUEEZE and a KMAC OP_FINAL send a
  HOLD after their check C3; an HMAC OP_FINAL sends a FETCH for the outer key block.
Service
  ``hce_arb_rr`` over the engines; the granted request is checked (one registered stage,
  "Policy"); a FETCH that passes reads ceil(len / 8) words, one per cycle, into the response
  register (512 bits), which drives ``key_rsp_t`` to that engine for one cycle and is cleared
  to zero in the next. Latency from the request handshake on an idle RAM port: grant 1, check
  1, RAM and decode 2, words 0 to 8, response 1: at most 13 eclk cycles. The RAM port gives an
  operation's writes priority, then fetches, then the scrubber (its read or write-back); an
  operation writes 16 words
  at most, so a request is answered within NumCores x 13 + 16 cycles (68 at Datacenter-RoT).
  The request path never waits for a drain.
Users
  One user register per engine (valid, slot, released), set in the cycle of a ``ST_OK``
  response, cleared by the engine's end pulse (``eng_key_end``: the job's status has left the
  engine, or its abort is done). The job then moves to a free one of the engine's ``RetPerEng``
  retiring registers (2; slot, job identity and record number), which holds it until the job's
  completion record is written: a job cut by a zeroization leaves the engine long before its
  record, while the read DMA still reads its source for thousands of cycles. Every completion
  that the queue manager accepts gets the next record number: the queue manager writes one
  record per accepted completion, in acceptance order, and the completion writer reports the
  records done (after their BRESP) in that order. The acceptance crosses to eclk with the job's
  identity and its number (the register slice ``u_acc_slice``, then ``u_acc_cdc``, an
  asynchronous FIFO of 8 words read every eclk cycle), the count of done reports Gray-coded
  through ``hce_sync_2ff`` (``u_done_sync``). The queue manager accepts a completion only while
  the slice has room (``cpl_accept_ready_o``, "Acceptance crossing" below), so no acceptance is
  lost at any clock ratio. A retiring register takes the number of the first accepted completion
  with its job's identity after the job's end and is freed once the done count has passed that
  number (compared modulo 2^RecTagW, at least twice the records that can be between an
  acceptance and its done report). That completion is the job's own: job identities are unique
  among the jobs in flight (the queue manager hands a descriptor on only after the completion of
  the earlier job at its ring position has been accepted, :doc:`qmgr`, "Per-queue state"), and
  the acceptance of that earlier job crosses to eclk ahead of the later job's header, so it is
  seen before the later job's end ("Acceptance crossing" below gives the bound and the one case
  it leaves open). An earlier record with the same identity whose write is still outstanding
  therefore never frees the later job's register. An engine is granted a key request only while
  its user register and one of its retiring registers are free, so a user always finds a free
  retiring register at its end. A MAC job never runs paired, so one user register per engine is
  enough. "The users of slot s" is the compare of the NumCores x (1 + RetPerEng) registers
  against s, never a search.
Acceptance crossing
  Each acceptance, with its job's identity and the next record number, enters a two-word
  register slice in aclk (``hce_reg_slice``), which passes it on when the FIFO has room. The
  slice's ready, a flop (its skid register empty), is ``cpl_accept_ready_o``, and the queue
  manager accepts a completion only while it is high (:doc:`qmgr`, "Completion path and
  ordering"). It falls only in the cycle after an acceptance that the slice could not pass on,
  so no acceptance is ever offered without room, and the dispatcher's completion ready stays
  the AND of two flops (the queue manager's input slice and this one). The FIFO takes a word
  per aclk cycle and gives one per eclk cycle; the queue manager takes at most one record every
  two aclk cycles (the completion writer's rate) after a burst of three. A word holds its
  place for the FIFO's pointer round trip, about 4 eclk and 3 aclk cycles, so with eclk at half
  of aclk or above the 8 words and the slice hold what arrives meanwhile and the ready stays
  high; below that, records are accepted at the eclk rate (about one per eclk cycle), the
  records of jobs that need no engine (OP_NOP, a failed descriptor) included. In the key
  store's groups below (seed 1, both configurations, the specification's clocks) the ready
  never fell (cover point ``c_acc_held`` not hit).
  Reset: a reset of either domain clears the FIFO (``hce_fifo_async``, four-phase clear) and
  drops the words it holds; the same reset empties the retiring registers that could have
  named them (the key store's eclk side takes the engines' reset, which either domain's reset
  gives). The slice is not cleared by an engine-domain reset: it holds up to two acceptances
  until the clear ends, a few cycles of each clock after the reset's release, and the queue
  manager waits meanwhile, so the completions of the jobs that the reset ended are accepted
  once eclk runs again (``indep_reset``, Secure-boot, seed 1: the ready low for 34 aclk cycles
  around its engine-domain resets, every record written, none lost).
  Order: when an acceptance is read in eclk at most RecAccDepth + 1 = 9 words were ahead of it,
  read one per eclk cycle after 4 to 5 cycles of FIFO latency. The later job at the same ring
  position is handed on after that acceptance, its header crosses a FIFO of the same cell, and
  it fetches its key (5 eclk cycles at least) and runs its passes before its end, which
  therefore comes after the earlier acceptance. Left open: a job aborted (CTRL.ABORT, a queue
  disable) in the few cycles after its key response, with eclk far below aclk and the crossing
  full behind the earlier job's acceptance, can end first; its retiring register would take the
  earlier job's number and be freed by that record, so a zeroization of its slot could report
  before the aborted job's record (the job writes no output). Not seen: ``key_slow_eclk``
  (``HceKeyAbortAcceptTest``, both configurations, seed 1) sweeps CTRL.ABORT over the cycles
  around such a job's key request and response with the crossing full, and passes; there the
  job was handed on 11 to 16 eclk cycles after the earlier job's output response, after that
  job's record was written. From outside, an abort that the race hit would look like one before
  the key request (the done report before the aborted job's record), so in those cycles the
  checker's ``a_ret_own_record`` and ``a_acc_not_user`` are the check, and the race is not
  excluded.
Release point
  The cycle the squeeze unit offers the first output beat of the job, an HMAC job's inner
  digest fed back to the framing unit not counting as output (``eng_key_release``, pulse;
  for an OP_INIT or OP_UPDATE of a keyed session, which writes no output, the start of its
  commit). Before it, the job still holds key-dependent data that is not its result; from
  it, the job only sends its result.

Key path into the engine
------------------------

HMAC (FIPS 198-1, section 4)
  The framing unit keeps the key in its 512-bit key register; K0 is the key zero-padded to
  the block size B (64 bytes for SHA-224/256, 128 for the SHA-512 family). The inner pass
  starts with the block K0 XOR ipad, the outer pass with K0 XOR opad, generated 8 bytes a cycle
  from the key register (bytes 64 to 127 of a 128-byte block are the pad constants alone).
  The key register is cleared at the end of the outer key block's last word, so after the
  inner digest no copy of the key is left in the engine (an HMAC OP_FINAL fetches it again).
Keys longer than the block
  A slot holds at most 64 bytes, never more than a SHA-2 block, so FIPS 198-1's step of
  hashing a key longer than B never applies to a slot's key and is not built in hardware. A
  key longer than B is served by loading H(K), the key hashed with the HMAC's own SHA-2
  function: FIPS 198-1 sets K0 = H(K) || zeros for such a key, so the MAC is the same. That
  covers every key length for HMAC-SHA-224 and HMAC-SHA-256, and keys of up to 64 and of more
  than 128 bytes for the SHA-512 family.
Limit: keys of 65 to 128 bytes with HMAC-SHA-384, -512, -512/224 and -512/256
  Such a key is not longer than the 128-byte block, so FIPS 198-1 uses it as it is, and no key
  of at most 64 bytes gives the same MAC. These keys are not served: a load with a length above
  64 is refused (``KEY_REF_LENGTH``). Serving them would need a slot pair per key, a two-beat
  load on the 512-bit port and a 1,024-bit key register in every framing unit.
KMAC and KMACXOF (NIST SP 800-185, section 4.3)
  The framing unit's KHDR, KEY and FILL2 segments (:doc:`pad`) give bytepad(encode_string(K),
  rate): left_encode(rate) || left_encode(8 x length) || K || zeros. With a key of at most 64 bytes
  this is exactly one rate block (at most 69 bytes before the fill, below the 136-byte rate).
  The function name N is "KMAC": a KMAC job with ``n_len`` not zero is refused with
  ``ST_BAD_FIELD`` by the dispatcher (check 7) and, so that the engine is safe on its own, by
  the framing unit's header check (its path that takes a KMAC N from the stream is removed).
  Another N would give another function under the same key, which the policy does not name.

Zeroization
-----------

A ZEROIZE (and the zeroize step of a LOAD) of slot s, from the CSR path or the load port:

1. Take: ``closing`` is set; from the next cycle every request for s is answered
   ``ST_KEY_EMPTY`` (a job queued behind, or waiting in an engine, ends so), and the eight words
   of s are written with the codeword of zero, ahead of any fetch (a fetch already reading s
   finishes first; its engine becomes a user and is handled in step 2).
2. Notice: while s is closing, each engine whose user register holds s and is not released
   sees ``key_zeroize`` (a level, per engine). The engine ends that job with
   ``ST_KEY_ZEROIZED``: the framing unit clears its key register and packer and cuts the pass;
   the squeeze unit marks the job's request suppressed, sends no byte of it and clears the
   capture register halves that the job's passes filled; the core zeroizes its state bank,
   chaining registers and block buffer at the end of the cut pass. The job's record has
   ``out_bytes`` 0.
3. Drain: the key store waits until no user register holds s. Noticed jobs end within the
   cut of one pass (the block in progress, one padding block, the status: at most about 300
   eclk cycles, to be measured). A released job is not stopped: its result is complete, and
   the store waits for its end (its output drains at the write path's pace).
4. Update: ``valid``, ``len`` and ``policy`` are cleared (ZEROIZE) or written with the new key's
   (LOAD, whose eight key words are written in step 1 after the zeros), ``gen`` advances,
   ``closing`` clears, and the done report is sent.

So a zeroization that reaches the store before a job's release point ends the job with
``ST_KEY_ZEROIZED`` and no byte of output, wherever the job is (key request, inner pass, the
last key-dependent block, the output held in the squeeze unit); one that reaches it after the
release point lets the whole, correct output be written with ``ST_OK``. No job writes part of
its output. When the done report is sent, no copy of the key and no key-dependent state of a
job that was stopped is left in the block.

Abort and the key handshake
  The request and response follow the valid/ready rules of :doc:`common`: an engine whose job
  is aborted or noticed while its request is out keeps the request until it is taken, awaits
  the response (at most 68 cycles, "Key use") and discards it, and sends its end pulse only
  after that response, so a user register set by the response is always cleared. No deadlock:
  the request path waits for nothing but the RAM port (at most 16 cycles per operation); an
  operation waits only for end pulses; a noticed job ends without any key store action; a
  released job waits only for the write path, which never waits for the key store.
Status precedence
  An abort after a notice gives ``ST_ABORTED``; a notice after another error of the job leaves
  that error (the first error wins, :doc:`pad`, "Error handling").
One operation at a time
  The intake takes the next operation after the previous one's done report. An operation
  that waits for a released job with a long output (a KMACXOF of many MiB) therefore delays
  later loads of every slot; CTRL.ABORT ends the wait.

Reset
-----

``erst_ni`` (engine domain): the slot state flops, the user registers and the response
register reset to zero; the RAM is zero-filled (one write per cycle, 128 cycles at
Datacenter-RoT, 16 at Secure-boot) before the first operation is taken and before the
scrubber's walk starts; requests in that time answer ``ST_KEY_EMPTY``. The fill is the RAM's
initialization, not a functional write: the write injection level to the RAM is held low while
it runs (the fill flag is a register), so an INJ_KEY write command armed meanwhile stays armed
until the first load, zeroization or scrub write-back (:doc:`ras`, "Injection"); the same holds
for the fill after a wipe. An operation in flight
gets its report from the intake, refused with ``KEY_REF_RESET`` ("Operations"). ``arst_ni`` (bus domain
alone): the intake register, the CSR staging registers and the done report reset; the eclk
side sees the bus reset as a level through ``hce_sync_2ff`` and zeroizes every slot (each
``gen`` advances, every lock clears) while the engines are held aborted (:doc:`programming`,
"Reset of one domain alone"). The same zeroization clears every user register: the engines'
reset is the AND of both domains' resets, so their jobs end without a status that would
release their slot.

Key material outside the key store
  Every register that can hold a key or key-dependent state resets to zero with its domain's
  reset, as control state does: the intake register and the CSR staging registers (aclk); the
  response register, the framing unit's key register and packer, the core's state bank,
  chaining, block buffer and precompute registers, and the squeeze unit's capture register
  (eclk). This is an exception to the rule that datapath registers are not reset; it costs a
  reset flop on about 5,600 bits per engine (state bank 1,600, block buffer 1,344, capture
  1,344, chaining 512, key register 512, packer and precompute about 260).

CSR path
--------

Registers of the key range (0x200 to 0x2FF), all ``CSR_ACC_PRIV_SEC`` (AxPROT[0] = 1 and
AxPROT[1] = 0; any other access answers SLVERR, writes nothing and reads 0; :doc:`periphery`):

========  ===============  =====  ======  =====  ============================================
Offset    Register         Bits   Access  Reset  Field
========  ===============  =====  ======  =====  ============================================
0x200+4i  KEY_DATA[i]      31:0   WO      0      key bytes 4i to 4i + 3 (i = 0 to 15), byte
                                                 4i in bits 7:0; reads 0
0x240     KEY_LEN          6:0    WO      0      key bytes, 0 to 64; reads 0
0x244     KEY_POLICY       31:0   WO      0      ``key_policy_t``; reads 0
0x248     KEY_CMD          3:0    WO      0      SLOT
..                         9:8    WO      0      OP (``key_op_e``); the write starts the
                                                 operation; reads 0
0x24C     KEY_STATUS       0      RO      0      BUSY: the CSR path's operation is not done
..                         1      W1C     0      DONE: it took effect
..                         2      W1C     0      REFUSED: it was refused
..                         6:4    RO      0      REASON (``key_refuse_e``) of the last one
..                         11:8   RO      0      SLOT of the last one
0x250     KEY_SLOT_VALID   15:0   RO      0      bit s: slot s holds a key
0x254     KEY_SLOT_LOCKED  15:0   RO      0      bit s: slot s is locked
========  ===============  =====  ======  =====  ============================================

Offsets 0x258 to 0x2FC are reserved (SLVERR). A KEY_CMD write that is taken clears KEY_DATA,
KEY_LEN and KEY_POLICY to zero in the same cycle (they are copied into the intake register);
a refused KEY_CMD (``KEY_REF_BUSY``) keeps them. A KEY_STATUS write of 1 to DONE or REFUSED
clears it.

No path to the read data
  The CSR read multiplexer has no input from the staging registers, the intake register or the
  key store's key bits: the staging registers' only load is the intake register. What the
  key store returns to aclk is the done report and the two bit maps (``hce_sync_2ff``,
  quasi-static). Key registers therefore read 0 by construction, not by a mask on the read
  data; a structural check (the fan-in cone of ``s_axil_rdata_o`` in Yosys holds none of these
  registers) is planned with the RTL.

Scrubbing and errors
--------------------

The eclk scrubber reads every word of a loaded slot that has no operation under way, at the
lowest priority of the RAM port (:doc:`ras`, "Scrubbing"). A fetch or scrub read that finds a
single-bit error uses the word corrected and reports ``key_err_t`` (CORR, its {slot, word});
the scrubber writes it back. An uncorrectable word in a fetch ends the job with
``ST_ECC_KEY``: the response carries a zero key and, beside it, the first uncorrectable word
{slot, word} (``key_eng_err_addr_o``, which the engine bridge puts into the lane's
status, so the completion record's detail names it); the engine does not become a user, and the
error word (source KEY, class UNCORR, {slot, word}, the job's queue) goes to the RAS unit. The
slot stays loaded and every fetch that reads that word fails the same way until the slot is
loaded again or zeroized. Words at and above ceil(len / 8) are not read by fetches (the
scrubber reads them).

Interfaces
----------

Planned ports of ``hce_keys`` (eclk, ``rst_ni`` the synchronized ``erst_ni``; the intake is in
aclk):

* ``key_*`` (aclk): the load port above; ``csr_key_*``: the CSR path's operation, its valid
  and the done report, from and to the CSR block.
* ``eng_key_req_*[n]``, ``key_eng_rsp_*[n]`` (``key_req_t``, ``key_rsp_t``),
  ``key_eng_zeroize[n]`` (level), ``eng_key_release[n]`` and ``eng_key_end[n]`` (pulses), per
  engine.
* ``ctx_key_gen_slot``, ``key_ctx_gen`` (``key_gen_t``): the load count read of the context
  store (:doc:`ctx`).
* ``cpl_accept_i`` with ``cpl_accept_id_i`` (aclk, the queue manager's acceptance of a
  completion from the dispatcher, with its job), taken only while ``cpl_accept_ready_o`` is
  high (the queue manager's ``key_acc_ready_i``), and ``rec_done_i`` (aclk, the completion
  writer's done report of a record, after its BRESP), in the same order ("Users", "Acceptance
  crossing").
* ``ras_key_scrub_*``, ``key_ras_err_*`` (``key_err_t``, the fetch's queue and submission
  index ``key_ras_err_index_o``), ``ras_key_inj_*`` (:doc:`ras`; crossed by
  ``hce_ras_ram_cdc`` at the top level, the scrub port driven by the RAS unit's eclk scrubber).
* ``key_slot_valid_o``, ``key_slot_locked_o``: the bit maps to the CSR block.

Changes the other units need (made with the RTL, in their documents)
  * Framing unit (:doc:`pad`): ``key_req_t`` with ``queue``, ``kind`` and ``gen``; the release
    and end pulses; ``key_zeroize_i`` as a level honoured up to the release point (today it
    is honoured up to the last word of the last pass); KMAC with ``n_len`` not zero refused
    with ``ST_BAD_FIELD``; the key register and packer reset to zero.
  * Squeeze unit (:doc:`squeeze`): a zeroize input per job lane that suppresses a request not
    yet released and clears the capture halves; the release pulse; the capture register reset
    to zero.
  * Core (:doc:`core`): zeroization of the bank, chaining, block buffer and precompute
    registers at the end of a cut pass, and their reset to zero.
  * Context store (:doc:`ctx`): keyed parts send a HOLD after C3 (built, from the framing
    unit after the restore response); the key gen read as today.
  * CSR block and integration guide: the key range, AxPROT checks, ``key_op_i`` and the done
    report ports, the policy word of this document (the integration guide names bit 24 HMAC
    today); the architecture's crossing table (the key port crosses by the intake register's
    toggle handshake, not an asynchronous FIFO, so that no FIFO entry keeps a key).
  * Queue model (``dv/model/hce_queue_model.py``): the queue bits of the policy.

Reference model
---------------

``dv/model/hce_key_model.py`` (``KeyStoreModel``) models this document: the slot state and
words (a SECDED word as its value and the number of its flipped bits), the policy word and its
check order, the four operations and their refusals, one operation at a time, the load count,
users with their release point, the zeroize notice and the drain, abort, the engine-domain and
bus-domain resets, the CSR path with its staging registers, access rule and read values, and
the key store's RAS error words. ``mac_job()`` gives the expected status and output of one
OP_MAC job with a zeroization at any point of ``ZEROIZE_POINTS``, its MAC from the engine job
model (``hce_hash_model``). It is tested by ``dv/model/test_key_model.py``, which checks HMAC
results against cryptography, the standard library's hmac and ``openssl mac``, KMAC against
pycryptodome (keys of 16 bytes and more for KMAC128, 32 for KMAC256) and ``openssl mac`` (keys
of 4 bytes and more), and the package encodings and this document's register table against
the model.

As built
--------

Details of the RTL, each with its reason; where a section above is less exact, this section
holds:

* Two notices, two releases. The notice reaches the framing unit until its release of the job
  (the take of the job's final squeeze command, ``hce_engine`` ``key_release_o``) and the
  squeeze unit until the job's release point, the transition to its first output beat
  (``key_out_o``); each pulse carries the job's identity and the user register keeps both
  marks. The squeeze unit's notice names the job (``key_zero_id_i``), because by then the
  framing unit may run the next job; a named request that becomes current, or waits for its
  first capture, sends nothing and ends with ``ST_KEY_ZEROIZED``, its capture halves cleared.
  A notice that arrives in the cycle the request's state is captured loses the race: the job is
  released and writes its whole output. So a zeroization before the release point ends the
  job with ``ST_KEY_ZEROIZED``, ``out_bytes`` 0 and no byte written (during the key request,
  the inner pass, the last key-dependent block, or the output held in the squeeze unit); one
  after it waits for the job, which writes its whole, correct output with ``ST_OK``.
* Keyed session parts (:doc:`ctx`, "Keyed sessions"). Their user register is set by the
  part's FETCH or HOLD, after the context store's C3, and ends with the part's status, which
  leaves the engine after its commit or clear. Their release is the framing unit's and the
  squeeze unit's as for ``OP_MAC``: for an OP_INIT or OP_UPDATE, which writes no output, the
  squeeze unit's capture of its last pass (a part with no core pass: the end of its pass), not
  the start of its commit; a zeroization after it waits for the commit and the part's status,
  and the session's next part then ends ``ST_KEY_CHANGED``.
* One user per engine. The user register of an engine is set by a ``ST_OK`` response and
  cleared by the end of that job (its status leaving the engine, matched by job identity). An
  engine whose user register is valid is not granted another key request until then, so a
  second MAC job on the same engine waits in its key request for the first to finish its
  output; it waits for the first job's record only while both retiring registers of the
  engine are taken by jobs whose records are not yet written. This keeps one user register
  per engine exact when the framing unit starts the next job while the previous one is still
  in the core or the squeeze unit; it costs the overlap of the next job's key request and
  first block with the previous job's outer pass and output (measured: ``key_mac_b2b``,
  "Verification plan and status"). No deadlock follows: the waiting request holds nothing the
  first job needs (its passes are all issued, and its output path never waits for the key
  store).
* Job identities at the engines are unique: the queue manager hands a descriptor on only
  after the completion of the earlier job at its ring position has been accepted, so an
  earlier job with the same (queue, ``sq_index``) has left every engine before the later one
  is handed on. The release, release point and end pulses, and the squeeze unit's notice,
  are therefore matched by identity alone; only a record's write may still be outstanding
  when the identity comes back ("Users").
* LOAD writes the eight words of the new key (bytes at and above the length zero) in place of
  the eight zero writes followed by the eight key writes: every word of the slot is written
  either way, before the drain.
* The intake register's valid bit travels with the data inside ``hce_cdc_hold``: the
  destination shows an operation only for a toggle whose hold register holds one, so a toggle
  left over from before a reset of one domain starts nothing, and the engine side starts an
  operation only after its zero fill. The intake sees the engine side's ready level (set at
  the end of the zero fill, cleared by the engine side's reset) through ``hce_sync_2ff``; an
  operation in flight when it sees that level low gets its report there, refused with
  ``KEY_REF_RESET`` and naming the operation's path and slot (kept in a register at the
  handshake, without the key), one aclk cycle later on ``key_done_o`` or in KEY_STATUS, 3 to
  4 aclk cycles after the reset starts. The engine side drops an operation that reaches it
  before its zero fill is done, and its report of an operation on the way back is cleared in
  the report crossing's source register by the same reset; a report that crossed before the
  intake saw the level low is the one given, so there is one report either way.
* ZEROIZE and LOAD wait, in their drain, for the retiring registers too ("Users"), so the done
  report comes after the completion records of every job that held the key: the report means
  that no job that used the slot is left in the block. Two retiring registers per engine: a
  MAC job's record is written about a hundred aclk cycles after its end (its output's and its
  record's write responses, with 20-cycle memory) while the next MAC job on that engine, which
  cannot end before it has run its passes (five blocks, about 400 aclk cycles, for a short
  HMAC-SHA-256 job), is the only other job that can fill one; so with two, the record of one
  job is written while the next runs, and a third would be filled only where a record takes
  longer than a whole MAC job. In the key store's groups (seed 1, both configurations) both
  registers of an engine were taken at once only by the short parts of keyed sessions
  (``ctx_keyed``), never in ``key_mac_b2b``. A job cut by a zeroization, whose record waits for
  the read DMA to drain its source, can hold a register for thousands of cycles; the engine's
  next key request then waits once both are taken. Flop bits of ``hce_keys`` (Yosys ``proc``
  and ``flatten`` of the unit alone, the key RAM array excluded; no make target synthesizes
  the key store alone): Secure-boot 2,721, Datacenter-RoT 3,813; with ``RetPerEng`` = 1,
  2,690 and 3,689. Each retiring register is 31 bits (valid, number known, slot, identity,
  record number).
* The load port's reason output is named ``key_done_code_o`` (``key_refuse_e``), the CSR
  block's inputs ``key_csr_rpt_i``, ``key_valid_map_i`` and ``key_lock_map_i``.
* The CSR path refuses KEY_DATA, KEY_LEN and KEY_POLICY writes with SLVERR while its own
  operation is in flight (KEY_STATUS.BUSY), so that a command waiting for the intake keeps the
  key it was given; the staging registers are cleared when the intake takes the command.
* The key store's eclk side is reset with the engines (``hce_top`` connects ``erst_ni`` to the
  engines' reset, the AND of both domains' synchronized resets): a reset of the bus domain
  alone resets it together with the engines whose key requests, user and retiring registers
  it holds (a request that an engine's reset withdraws is never seen half-served), clears
  every slot and lock and runs the zero fill again; the intake, in the bus domain, is reset
  too, so an operation in flight gets no report. The wipe on the fall of a bus-domain flop seen through ``hce_sync_2ff`` (every slot
  cleared, each load count advanced) is built, but with this reset it does not fire (dead
  logic); it is kept as the rule for an integration that resets the key store on ``erst_ni``
  alone.
* The scrub port reads a word at the lowest priority and reports its SECDED result. A
  corrected word waits in a write-back register (address and corrected data) and is written
  in a cycle with no operation write and no fetch; no other scrub read is taken meanwhile.
  The write-back is dropped when an operation on the word's slot starts (in the read cycle
  or later) or writes that slot between the scrub read and the write-back, and at the wipe
  and the zero fill, so that it never restores a word that a load or zeroization has
  replaced (the walk finds a word still in error again). A fetch of the word before the
  write-back reads it corrected and counts it again.
* The context store's load count read (``ctx_key_gen_slot_i``) is combinational from the slot
  state flops.
* Zeroization of the engine state. A job that the framing unit cuts short for a zeroization
  (its squeeze command carries ``ST_KEY_ZEROIZED``) has its key register and packer cleared
  by the cut; the squeeze unit clears the capture halves of the cut pass as it discards them;
  the engine holds the core's command and midstate ports from that squeeze command until the
  core is idle and then zeroizes the core (bank, chaining, precompute, second chaining set and
  block buffer; :doc:`core`, "Abort and zeroization"). The next job waits for that: a few
  cycles after the cut pass. After the engine-domain reset the same zeroization of the core
  runs in its first idle cycle, and the squeeze unit's capture register is cleared in the first
  cycle, instead of a reset on about 5,600 datapath flops per engine; the packer, the key
  register and the key store's registers reset to zero.

Verification plan and status
----------------------------

Every test below runs in ``make test`` (seed 1; the top-level groups on Secure-boot) with every
bound checker (``hce_keys_chk``, ``hce_keys_done_chk`` and ``hce_cdc_hold_chk`` included), and
every case passes; none is an expected failure. ``make test-full`` has not been run on this
design.

* Reference model: ``dv/model/test_key_model.py``.
* Engine testbench (``dv/engine``): ``test_eng_key_errors`` (zeroization mid-job at the
  engine's ports), ``test_eng_hmac``, ``test_eng_kmac``, ``test_eng_kmac_implied``.
* ``keys`` (``HceKeyMacTest``, ``HceKeyZeroizeTest``, ``HceKeyAdminTest``,
  ``HceKeyResetTest``, ``HceKeyAbortTest``) and ``key_driver``: HMAC with the six SHA-2
  modes, KMAC128/256 and KMACXOF128/256 with random keys of 0 to 64 bytes, keys loaded over
  the port and over the CSRs and reloaded, policy refusals by mode and by queue; zeroization
  at random points of a long MAC job and of the jobs queued behind it, over both paths (every
  raced job ends with ``ST_OK`` and its whole output, or ``ST_KEY_ZEROIZED`` or
  ``ST_KEY_EMPTY`` with no byte written); refusals by slot, length and lock, revocation of a
  locked slot, KEY_CMD while BUSY, CFG_LOCK.KEY_CSR; every key register read under all eight
  AxPROT values; a reset of each domain alone with no job in flight; CTRL.ABORT of MAC jobs
  followed by a zeroization that reports.
* ``indep_keys``, ``indep_zeroize``, ``key_points`` (``HceKeyZeroizePointsTest``),
  ``key_zeroize_window``, ``key_drain`` (no record of a job that used the key after the done
  report), ``key_scrub`` (``HceKeyScrubUncorrTest``, ``HceKeyScrubDetailTest``), ``key_corr``
  (``HceKeyCorrTest``), ``key_ereset`` (one ``KEY_REF_RESET`` or own report at every point of
  its grid), ``reset_mac_aclk``, ``reset_mac_eclk``, ``reset_mixed_aclk``,
  ``reset_mixed_eclk`` (resets under MAC traffic), ``mac`` and ``csr_access``.
* Keyed sessions (HOLD requests and the session checks): ``ctx_keyed``, ``ctx_squeeze_keyed``
  and ``ctx_keyed_race`` (:doc:`ctx`, "Verification").
* ``key_ident_reuse`` (``HceKeyIdentReuseTest``, ``HceKeyIdentReuseRoundsTest``, the second
  in six rounds with drawn latencies and jobs): a two-entry submission ring and write
  responses 3,000 aclk cycles late, so that an HMAC job at ring index 0 runs and ends while
  the record of the earlier job at index 0 still waits for its write response; a zeroization
  after the HMAC job's MAC is in memory must report after that job's record, which the
  earlier job's record, done first with the same identity, must not stand for ("Users").
* ``key_mac_b2b`` (``HceKeyMacB2bTest``): 16 HMAC-SHA-256 jobs of 64 bytes with one key on one
  queue, one doorbell, 20-cycle memory; ``top_mac_b2b_cycles``, aclk cycles from the doorbell
  to the last record: Secure-boot 7,202 (450.1 a job; the core alone needs about 406, five
  blocks of 65 eclk cycles), Datacenter-RoT 1,904 on an earlier revision (the jobs spread over
  the four engines).
  With ``RetPerEng`` = 1, where each job's key request waits for the previous job's record
  on its engine, Secure-boot takes about 8,800.
* ``key_slow_eclk`` (``HceKeySlowEclkTest``, ``HceKeyAbortAcceptTest``), eclk 16 times slower
  than aclk: records that need no engine faster than eclk, zeroizations racing queued MAC jobs;
  and CTRL.ABORT of a MAC job at its predecessor's ring position, written every 4 aclk cycles
  through the first 4 eclk cycles after the job's source read, then once per eclk cycle to 17,
  then every aclk cycle up to the first delay at which the job held its key (32 aclk cycles at
  Secure-boot, seed 1), with the acceptance crossing full and a zeroization of its slot after
  each abort: every record names its job, the aborted job writes nothing, and the done report
  comes after its record wherever it held its key (:doc:`testplan`).

The key store's checker watches the acceptance crossing in every group: ``a_acc_room`` (no
completion accepted while ``cpl_accept_ready_o`` is low) and ``a_acc_in_order`` (every record
number read in eclk follows the one before, armed by the first word read after each reset of
the engine domain, so that the words the FIFO's clear drops with that reset are not taken for
a loss); the cover point ``c_acc_held`` marks the crossing holding the queue manager back.

Not covered: an abort timed to land while a key request is out at the specification's clocks
(``key_slow_eclk`` times it at eclk 16 times slower than aclk only); the key request latency
(not measured); KMAC keys of 0 to 3 bytes have no independent implementation (the model's own
sponge is their reference).

Not built yet
-------------

* The core's zeroization after a job that the squeeze unit ends (a notice after the framing
  unit's release and before the first output beat): the squeeze unit clears its capture, but
  the core's final state of the job's last pass stays until the next pass overwrites it. A
  job that the framing unit cuts short is cleared from the core (below, "As built").
* The framing unit's own refusal of a KMAC job with ``n_len`` not zero (the dispatcher's
  check 7 refuses it with ``ST_BAD_FIELD`` before any engine sees it).
* The core's datapath registers and the squeeze unit's capture register are not reset
  flops: they are cleared in the first cycle after the engine-domain reset (below, "As
  built"), not by the reset itself.
* The Yosys check that the fan-in cone of ``s_axil_rdata_o`` holds no key register: the read
  multiplexer has no such input by construction (``hce_csr_key``), not checked by a tool.
