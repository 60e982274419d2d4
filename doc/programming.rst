Programming model
=================

Software drives Abacus-HCE through submission and completion rings in memory and the registers
of :doc:`registers/registers`. All multi-byte fields in memory are little-endian. The packed
structs of ``hce_pkg`` (``desc_t``, ``desc_cust_t``, ``desc_chain_t``, ``desc_tree_t``,
``cpl_t``) are the layouts below.

Rings and doorbells
-------------------

Each queue q has a submission ring of 2^SQ_LOG2 descriptors of 64 bytes at SQ_BASE (64-byte
aligned) and a completion ring of 2^CQ_LOG2 records of 16 bytes at CQ_BASE (16-byte aligned).

* Software writes descriptors at SQ_TAIL, SQ_TAIL + 1, ... (modulo the ring size) and then writes
  the new tail to SQ_TAIL (the doorbell). The engine takes descriptors from SQ_HEAD while
  SQ_HEAD != SQ_TAIL and advances SQ_HEAD as it hands each one to a core.
* The engine writes one completion record per descriptor at CQ_TAIL and advances CQ_TAIL after
  the record's write response. Software consumes records and writes CQ_HEAD. The engine stalls
  the queue's completions while (CQ_TAIL + 1) mod size == CQ_HEAD: a full completion ring never
  loses a record.
* The phase bit of a record is 1 on the first pass over the completion ring and flips at each
  wrap, so software can poll memory instead of CQ_TAIL.
* Jobs of one queue start in submission order; they may finish out of order when they run on
  different cores, and their records are written in finishing order. Software matches records
  by ``tag`` and ``sq_index``. ``FLAG_FENCE`` makes a descriptor wait until every earlier job of
  its queue has completed.
* Queues are served by weighted round-robin: a queue with weight w may take up to w descriptors
  before the next queue with work gets its turn.

Descriptor (64 bytes)
---------------------

=======  =====  ===============================================================================
Bytes    Field  Meaning
=======  =====  ===============================================================================
0        opcode ``opcode_e``: NOP 0x00, HASH 0x01, MAC 0x02, CHAIN 0x03, TREE 0x04, INIT 0x05,
                UPDATE 0x06, FINAL 0x07, SQUEEZE 0x08
1        mode   ``mode_e``: SHA-224 0x00, SHA-256 0x01, SHA-384 0x02, SHA-512 0x03,
                SHA-512/224 0x04, SHA-512/256 0x05, SHA3-224 0x08, SHA3-256 0x09, SHA3-384 0x0a,
                SHA3-512 0x0b, SHAKE128 0x0c, SHAKE256 0x0d, cSHAKE128 0x0e, cSHAKE256 0x0f,
                KMAC128 0x10, KMAC256 0x11, KMACXOF128 0x12, KMACXOF256 0x13
2        flags  bit 0 IRQ (interrupt on this completion), bit 1 FENCE, bit 2 KEEP_CTX (FINAL of
                an XOF saves the squeeze position), bit 3 NO_PAIR (never pair into a dual-lane
                core); bits 7:4 reserved, zero
3        key    key slot (OP_MAC)
4        —      reserved, zero
5        ctx    context slot (multi-part; chain midstate)
6..7     tag    any value, echoed in the completion record
8..15    src    source address, any byte alignment
16..19   slen   source length in bytes (0 allowed)
20..23   olen   output length in bytes; 0 = the mode's digest size (SHAKE128 32, SHAKE256 64,
                KMAC128 32, KMAC256 64)
24..31   dst    destination address, any byte alignment
32..63   spec   opcode-specific, below
=======  =====  ===============================================================================

cSHAKE, KMAC and KMACXOF (``desc_cust_t``): bytes 32..39 ``cust_addr``; 40..41 ``n_len`` (the
function name N, cSHAKE only: KMAC's N is "KMAC" and ``n_len`` must be 0); 42..43 ``s_len``
(customization string S); 44..63 reserved, zero. N and S are read from ``cust_addr``, N first
and S right after it.

Chain (``desc_chain_t``): bytes 32..39 ``tmpl_addr`` (a template of ``tmpl_len`` bytes, one
block at most); 41 ``use_mid`` (1: start each step from the midstate cached in ``ctx``); 43
``ctr_off`` and 44 ``ctr_bytes`` (the big-endian step counter, 1 to 4 bytes, is written at that
offset); 45 ``cv_off`` (the chain value, ``slen`` bytes, is written at that offset); 46
``start_idx`` (counter of the first step); 47 ``step_count`` (1 to 255); 48..49 ``tmpl_len``.
The first chain value is read from ``src``; the last is written to ``dst``.

Tree (``desc_tree_t``): bytes 32..39 ``tmpl_addr``; 42..43 ``leaf_count`` (1 to 4,096; the
leaves are ``slen / leaf_count`` bytes each, consecutive at ``src``; ``slen`` must be a multiple
of ``leaf_count``); 44 ``left_off`` and 45 ``right_off`` (child digests written into the node
template); 46..47 ``tmpl_len``. The root is written to ``dst``.

Output lengths
  Fixed-output modes and HMAC write ``olen`` bytes, 1 to the digest size (a shorter length
  truncates the digest to its first bytes, as SLH-DSA's n-byte outputs need); more is
  ``ST_BAD_LENGTH``. XOF modes and KMAC write exactly ``olen`` bytes, up to 2^32 - 1 (KMAC's L is
  8 x ``olen``; KMACXOF uses L = 0).

Output byte order
  SHA-2: the big-endian words H0, H1, ... (FIPS 180-4, section 6). SHA-3, SHAKE, cSHAKE and KMAC:
  the state bytes in order, lane by lane, each lane little-endian (FIPS 202, section B.1).

Descriptor checks
-----------------

The dispatcher checks every descriptor before it reaches a core, in this order; the first
failure is the job's status, the job writes no output, and it still gets its completion record:

1. A descriptor read error or an uncorrectable prefetch-buffer word: ``ST_DESC_SLVERR``,
   ``ST_DESC_DECERR`` or ``ST_ECC_DESC``.
2. ``OP_NOP`` completes with ``ST_OK`` and no output.
3. An opcode not defined, or not built in this release: ``ST_BAD_OPCODE``.
4. A mode not defined, or not allowed with the opcode (``OP_HASH`` with a KMAC mode, ``OP_MAC``
   with a SHA-3, SHAKE or cSHAKE mode): ``ST_BAD_MODE``.
5. Reserved byte 4 or reserved flag bits not zero: ``ST_BAD_FIELD``.
6. ``OP_MAC`` with a key slot not present: ``ST_BAD_FIELD``.
7. A customization mode with reserved bytes 44..63 not zero, or KMAC with ``n_len`` not zero:
   ``ST_BAD_FIELD``.
8. A fixed-output mode with ``olen`` above the digest size: ``ST_BAD_LENGTH``.

Checks done later, by the unit that owns the resource: key slot empty (``ST_KEY_EMPTY``) or
policy (``ST_KEY_POLICY``) in the key store; context slot invalid (``ST_CTX_INVALID``) or busy
(``ST_CTX_BUSY``) in the context store; chain and tree field ranges (``ST_BAD_FIELD``) in the
sequencer.

Completion record (16 bytes)
----------------------------

=======  ==========  ==========================================================================
Bytes    Field       Meaning
=======  ==========  ==========================================================================
0..1     tag         the descriptor's tag
2        opcode      the descriptor's opcode
3        status      ``status_e``, below
4        phase       bit 0: phase of the completion ring pass; bits 7:1 zero
5        queue       queue index
6..7     sq_index    submission ring index of the descriptor
8..11    out_bytes   bytes written at ``dst`` (0 when the job ended in error)
12..15   detail      error detail: for ECC errors the RAM and failing word address; else 0
=======  ==========  ==========================================================================

Status codes
------------

======  ===================  ===================================================================
Code    Name                 Meaning
======  ===================  ===================================================================
0x00    ST_OK                success
0x01    ST_DESC_SLVERR       AXI SLVERR on the descriptor read
0x02    ST_DESC_DECERR       AXI DECERR on the descriptor read
0x03    ST_RD_SLVERR         AXI SLVERR on a source, N/S, key-string or template read
0x04    ST_RD_DECERR         AXI DECERR on such a read
0x05    ST_WR_SLVERR         AXI SLVERR on an output write (the output may be partly written)
0x06    ST_WR_DECERR         AXI DECERR on an output write
0x10    ST_ECC_DESC          uncorrectable error in the descriptor prefetch buffer
0x11    ST_ECC_RDBUF         uncorrectable error in the read buffer
0x12    ST_ECC_CTX           uncorrectable error in the context store
0x13    ST_ECC_KEY           uncorrectable error in the key store
0x14    ST_ECC_STACK         uncorrectable error in the tree node stack
0x15    ST_ECC_WRBUF         uncorrectable error in the write buffer
0x18    ST_STATE_PARITY      state bank lane parity error
0x20    ST_KEY_POLICY        the key slot's policy forbids the mode
0x21    ST_KEY_ZEROIZED      the key slot was zeroized while the job ran; no output written
0x22    ST_KEY_EMPTY         the key slot holds no key
0x30    ST_BAD_OPCODE        opcode not defined or not built
0x31    ST_BAD_MODE          mode not defined or not allowed with the opcode
0x32    ST_BAD_LENGTH        output length out of range for the mode
0x33    ST_BAD_FIELD         another field out of range
0x38    ST_CTX_INVALID       the context slot holds no session of this mode
0x39    ST_CTX_BUSY          the context slot is in use by a job in flight
0x3f    ST_ABORTED           the job was aborted (CTRL.ABORT); output zero-filled if started
======  ===================  ===================================================================

When more than one error hits a job, the status is the first in this order: descriptor, read,
engine (parity, key, context), write.

Interrupts
----------

``irq_cq_o[q]`` is IRQ_STATUS[q] AND IRQ_ENABLE[q]; IRQ_STATUS[q] is set when a record is
written for a descriptor with ``FLAG_IRQ`` or with a status other than ``ST_OK``.
``irq_err_o`` is IRQ_STATUS[8] AND IRQ_ENABLE[8]; bit 8 is set by any record with a status other
than ``ST_OK`` and by the RAS unit's error log. IRQ_STATUS bits are write-1-to-clear; IRQ_TEST
sets them for interrupt wiring tests. The interrupt outputs are level signals from registers in
the aclk domain.

Error policy and restart
------------------------

Each queue has a halt-or-continue policy (QCTRL.HALT_ON_ERR). With continue, an error ends only
its job and the queue goes on. With halt, a record with a status other than ``ST_OK`` halts the
queue: no new descriptor is fetched, descriptors still in the prefetch buffer are dropped,
SQ_HEAD points at the first descriptor not read out of it, and jobs already read out of it
(waiting in the queue manager's job FIFO or the dispatcher, or running) complete normally, their
records still written; up to about four descriptors after the failing one can be among them. QSTATUS.HALTED and the last error status tell
software what happened; writing QCTRL.RESTART clears the halt, and fetching resumes at SQ_HEAD
(software may rewrite SQ_HEAD while the queue is disabled to skip descriptors). Other queues are
not affected, as long as their completion rings have room: completions leave in one stream, so
a completion ring that software does not drain holds up the records of every queue behind it.

A queue is set up again without a block reset by disabling it, waiting for QSTATUS to show it
idle, writing its ring bases and SQ_HEAD/SQ_TAIL, and writing SIZE: a SIZE write to a disabled,
idle queue restarts its completion ring (CQ_TAIL returns to 0 and the next record has phase 1).

Abort
-----

CTRL.ABORT ends every job running in the engines with ``ST_ABORTED``; output already started is
completed with zero bytes so that no engine data reaches memory after the abort. Descriptors not
yet handed to a core stay in their rings.
