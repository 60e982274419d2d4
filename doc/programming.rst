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
  the record's write response. Software consumes records and writes CQ_HEAD. The engine reserves
  a completion slot for each descriptor when it hands the descriptor on, and hands on none while
  every slot up to CQ_HEAD is written or reserved: a full completion ring never loses a record,
  and it stops only its own queue ("Errors, isolation and recovery").
* The phase bit of a record is 1 on the first pass over the completion ring and flips at each
  wrap, so software can poll memory instead of CQ_TAIL.
* Jobs of one queue start in submission order (the one exception is a multi-part part that waits
  for its context slot, see "Multi-part sessions"); they may finish out of order when they run on
  different cores, and their records are written in finishing order. Software matches records by
  ``tag`` and ``sq_index``. ``FLAG_FENCE`` makes a descriptor wait until every earlier job of its
  queue has completed.
* Queues are served by weighted round-robin: a queue with weight w may take up to w descriptors
  before the next queue with work gets its turn.

Descriptor (64 bytes)
---------------------

=======  ======  ===============================================================================
Bytes    Field   Meaning
=======  ======  ===============================================================================
0        opcode  ``opcode_e``: NOP 0x00, HASH 0x01, MAC 0x02, CHAIN 0x03, TREE 0x04, INIT 0x05,
                 UPDATE 0x06, FINAL 0x07, SQUEEZE 0x08, CLEAR 0x09
1        mode    ``mode_e``: SHA-224 0x00, SHA-256 0x01, SHA-384 0x02, SHA-512 0x03,
                 SHA-512/224 0x04, SHA-512/256 0x05, SHA3-224 0x08, SHA3-256 0x09, SHA3-384 0x0a,
                 SHA3-512 0x0b, SHAKE128 0x0c, SHAKE256 0x0d, cSHAKE128 0x0e, cSHAKE256 0x0f,
                 KMAC128 0x10, KMAC256 0x11, KMACXOF128 0x12, KMACXOF256 0x13
2        flags   bit 0 IRQ (interrupt on this completion), bit 1 FENCE, bit 2 KEEP_CTX (FINAL or
                 SQUEEZE of an XOF session keeps the session and its squeeze position), bit 3
                 NO_PAIR (never pair into a dual-lane core), bit 4 HMAC (OP_INIT with a SHA-2
                 mode starts an HMAC session); bits 7:5 reserved, zero
3        key     key slot (OP_MAC; OP_INIT of a keyed session)
4        —       reserved, zero
5        ctx     context slot (multi-part; the chain and tree midstate, ``SEQ_PRE_CTX``)
6..7     tag     any value, echoed in the completion record
8..15    src     source address, any byte alignment
16..19   slen    source length in bytes (0 allowed)
20..23   olen    output length in bytes; 0 = the mode's digest size (SHAKE128, cSHAKE128,
                 KMAC128, KMACXOF128: 32; SHAKE256, cSHAKE256, KMAC256, KMACXOF256: 64)
24..31   dst     destination address, any byte alignment
32..63   spec    opcode-specific, below
=======  ======  ===============================================================================

cSHAKE, KMAC and KMACXOF (``desc_cust_t``): bytes 32..39 ``cust_addr``; 40..41 ``n_len`` (the
function name N, cSHAKE only: KMAC's N is "KMAC" and ``n_len`` must be 0); 42..43 ``s_len``
(customization string S); 44..63 reserved, zero. N and S are read from ``cust_addr``, N first
and S right after it.

``OP_HASH`` and ``OP_MAC`` of a mode without ``desc_cust_t``: bytes 32..63 are ignored.

Chain (``desc_chain_t``) and tree (``desc_tree_t``): see "Chain and tree jobs" below.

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

1. A descriptor read error, a descriptor read that timed out or an uncorrectable word of the
   descriptor (in the read buffer or the prefetch buffer): ``ST_DESC_SLVERR``,
   ``ST_DESC_DECERR``, ``ST_DESC_TIMEOUT``, ``ST_ECC_RDBUF`` or ``ST_ECC_DESC``. No field of
   such a descriptor is used: its record has ``tag`` 0 and ``opcode`` 0, and its interrupt is
   raised for the error status whatever its flags.
2. ``OP_NOP`` completes with ``ST_OK`` and no output.
3. An opcode not defined, or not built in this release: ``ST_BAD_OPCODE``.
4. A mode not defined, or not allowed with the opcode (``OP_HASH`` with a KMAC mode, ``OP_MAC``
   with a SHA-3, SHAKE or cSHAKE mode, ``OP_SQUEEZE`` with a mode that is not an XOF):
   ``ST_BAD_MODE``. ``OP_CLEAR`` takes no mode: checks 4, 7 and 8 do not apply to it.
5. Reserved byte 4 or reserved flag bits (bits 7:5, and bit 4 on any opcode but ``OP_INIT``)
   not zero: ``ST_BAD_FIELD``.
6. ``OP_MAC`` with a key slot not present: ``ST_BAD_FIELD``.
7. A customization mode with reserved bytes 44..63 not zero, or KMAC with ``n_len`` not zero:
   ``ST_BAD_FIELD``.
8. A fixed-output mode with ``olen`` above the digest size: ``ST_BAD_LENGTH``.

Checks done later, by the unit that owns the resource: key slot empty (``ST_KEY_EMPTY``) or
policy (``ST_KEY_POLICY``) in the key store; the multi-part fields and a context slot busy with
another queue's job (``ST_CTX_BUSY``) in the dispatcher, and the session held by the slot
(``ST_CTX_INVALID``, ``ST_KEY_CHANGED``, ``ST_ECC_CTX``) in the context store ("Multi-part
sessions" below); the chain and tree fields in the dispatcher, for the sequencer ("Chain and
tree checks" below).

Keys and MAC jobs
-----------------

An ``OP_MAC`` descriptor runs HMAC (a SHA-2 mode; FIPS 198-1) or KMAC and KMACXOF (a KMAC
mode; NIST SP 800-185 section 4) with the key in key slot ``key`` (byte 3). Its output is
``olen`` bytes of the tag (0: the digest size; KMAC's L is 8 x ``olen``); KMAC's S is read from
``cust_addr`` (``s_len`` bytes) and its N is always "KMAC" (``n_len`` must be 0, check 7).

Keys are loaded into slots over the sideband key port (the SoC key manager) or over the key
registers (KEY_DATA0 to KEY_DATA15, KEY_LEN, KEY_POLICY, then KEY_CMD with the slot and the
operation; poll KEY_STATUS.BUSY, then read DONE or REFUSED and REASON): :doc:`keys`, "CSR
path". Every key register reads 0. A slot holds 0 to 64 bytes (HMAC-SHA-384/512 keys of 65 to
128 bytes are not served: :doc:`keys`, "Key path into the engine") and a policy word: the
modes and queues that may use it. A LOAD_LOCK or LOCK holds the slot's contents until reset;
only the key port can zeroize a locked slot. The statuses:

* ``ST_KEY_EMPTY``: the slot holds no key, or a load or zeroization of it is under way when
  the job asks for its key (a job queued behind a zeroization ends so).
* ``ST_KEY_POLICY``: the slot's policy does not allow the job's mode or queue; no key word is
  read.
* ``ST_KEY_ZEROIZED``: the slot was zeroized (or loaded again) while the job used the key,
  before its release point (:doc:`keys`, "As built"); ``out_bytes`` is 0 and nothing is
  written at ``dst``. A zeroization after the release point waits for the job, which writes
  its whole output with ``ST_OK``. No MAC job writes part of its output because of a key
  operation.
* ``ST_ECC_KEY``: an uncorrectable key word.

A zeroization's done report (KEY_STATUS.DONE, or ``key_done_o``) comes once no job that held
the key is left in the block. The records with ``ST_KEY_POLICY``, ``ST_KEY_ZEROIZED`` or
``ST_ECC_KEY`` set ERR_CAUSE.KEY_USE, and a refused key operation ERR_CAUSE.KEY
(:doc:`periphery`). Two MAC jobs on one engine do not overlap: the second one's key request
waits until the first one's status has left the engine.

The C driver's ``hce_key_load``, ``hce_key_zeroize`` and ``hce_key_lock`` do this over the
CSRs, and ``hce_desc_mac`` builds the descriptor (``sw/hce_drv.h``).

Chain and tree jobs
-------------------

``OP_CHAIN`` and ``OP_TREE`` run the inner loops of hash-based signatures in the engine: a chain
job iterates one hash up to 255 times, each step's output feeding the next; a tree job reduces
up to 4,096 leaves pairwise to a root. The engine knows no scheme: software lays out a
*template*, the bytes of each hash after a cached *prefix*, and names the byte offsets where
the sequencer writes the values that change per step or per node. :doc:`seq` shows the
settings for SLH-DSA (FIPS 205), LMS and LM-OTS (RFC 8554) and XMSS and WOTS+ (RFC 8391), and
the sequencer's microarchitecture.

Modes
  SHA-256, SHA-512 and SHAKE256. Any other mode is ``ST_BAD_MODE`` (dispatcher check 4).

n (``n_bytes``)
  The size of a chain value, a leaf, a node and the output. Every hash of the job is truncated
  to its first n bytes (SHA-2: the first bytes of the big-endian digest; SHAKE256: the first n
  output bytes). Ranges, plain form: SHA-256 16 to 32, SHA-512 16 to 64, SHAKE256 16 to 64;
  XMSS form: SHA-256 32, SHA-512 64, SHAKE256 16 to 32.

Prefix (``ctl.pre_src``, ``seq_pre_e``)
  ``SEQ_PRE_NONE`` (0): every hash starts from the IV (SHA-2) or the all-zero state (SHAKE256).
  ``SEQ_PRE_MEM`` (1): the first block (64 bytes for SHA-256, 128 for SHA-512) at
  ``tmpl_addr`` is the prefix; it is read and compressed once per job, and its chaining value
  is the cached midstate. ``SEQ_PRE_CTX`` (2): the cached midstate is the chaining value of
  the SHA-2 session saved in context slot ``ctx``, which must be of the job's mode, have
  absorbed a non-zero multiple of the block size and hold no partial block
  (``ST_CTX_INVALID`` otherwise); no compression is spent on it. The midstate is loaded at the
  start of every step and node. SHAKE256 jobs have no prefix: a sponge has no midstate to
  cache, so the whole input of each hash is one rate block built from the template.

Template (``tmpl_len`` bytes)
  At ``tmpl_addr`` (``SEQ_PRE_NONE``, ``SEQ_PRE_CTX``) or right after the prefix block
  (``SEQ_PRE_MEM``). Read once per job. Each hash of the plain form is prefix || patched
  template; in the XMSS form the patched template is the message of the PRF calls.

Padding rule
  The template is the message that follows the cached prefix, and the padding is that of the
  whole message: the total length counts the prefix. SHA-2 (FIPS 180-4, section 5.1): the byte
  0x80, zero bytes, and the length of prefix + template in bits as a 64-bit (SHA-256) or
  128-bit (SHA-512) big-endian number, where the prefix length is 0, the block size
  (``SEQ_PRE_MEM``) or the context's byte count (``SEQ_PRE_CTX``). SHAKE256 (FIPS 202, sections
  5.1 and 6.2): the suffix 1111 and pad10*1 within one rate block of 136 bytes. The padded
  template spans at most two blocks for SHA-2 (``tmpl_len`` at most 119 for SHA-256 and 239
  for SHA-512) and one rate block for SHAKE256 (at most 135). A template of up to 55 (SHA-256)
  or 111 (SHA-512) bytes costs one compression per hash.

Patch fields
  Each field is a byte range of the template (offset, width) into which the sequencer writes a
  number, big-endian, in ``width`` bytes, or a value of n bytes. Every field lies inside the
  template (offset + width at most ``tmpl_len``; the padding is never patched) and no two
  fields overlap. A number field of width 0 is not written; its offset (and, for the chain
  index, its value) must then be 0. The template's other bytes are hashed as software wrote
  them.

Forms (``ctl.xmss``)
  Plain (0): SLH-DSA and LMS. XMSS (1): each step or node first derives a key and bitmasks with
  PRF calls and XORs the masks into its input (RFC 8391, sections 3.1.2 and 4.1.4). The PRF
  message is prefix || patched template, whose last four bytes are the key-and-mask word that
  the sequencer writes (0 for the key, 1 and 2 for the masks); the template is therefore the
  address (ADRS) preceded, for SHAKE256, by toByte(3, n) || SEED, and the prefix is
  toByte(3, n) || SEED for SHA-2 (``SEQ_PRE_MEM`` or ``SEQ_PRE_CTX``, one block). F and H are
  built by the sequencer, from the IV: F(KEY, M) = Hash(toByte(0, n) || KEY || M) and
  H(KEY, M) = Hash(toByte(1, n) || KEY || M) (RFC 8391, section 5.1). The child and chain
  value offsets are not used and must be 0.

Chain job (``desc_chain_t``)
  ==========  ============  ======================================================================
  Bytes       Field         Meaning
  ==========  ============  ======================================================================
  32..39      tmpl_addr     prefix block (``SEQ_PRE_MEM``), then the template
  40..47      —             reserved, zero
  48..51      cidx_val      chain index value (LM-OTS i; SLH-DSA and XMSS chain address)
  52..53      start_ctr     step counter of the first step
  54..55      —             reserved, zero
  56          tmpl_len      template bytes
  57          n_bytes       n
  58          cv_off        chain value field, n bytes (plain form)
  59          step_count    steps s, 1 to 255
  60          ctr_off       step counter field
  61          cidx_off      chain index field
  62          widths        bits 2:0 ``ctr_bytes`` (step counter width, 1 to 4), bits 6:4
                            ``idx_bytes`` (chain index width, 0 to 4); bits 3 and 7 zero
  63          ctl           bits 1:0 ``pre_src``, bit 2 ``xmss``; bits 7:3 zero
  ==========  ============  ======================================================================

  ``src`` holds the first chain value X_0 (``slen`` = n). Step k, for k = 0 to s - 1, patches
  the template with start_ctr + k in the step counter field, ``cidx_val`` in the chain index
  field and, in the plain form, X_k in the chain value field, and computes

  * plain form: X_(k+1) = Trunc_n(Hash(prefix || template));
  * XMSS form: KEY = Trunc_n(Hash(prefix || template)) with the key-and-mask word 0,
    BM likewise with 1, and X_(k+1) = F(KEY, X_k XOR BM).

  X_s, n bytes, is written to ``dst``; ``olen`` is 0 or n; ``out_bytes`` is n. The chain index
  field is the same at every step: it lets one template serve every chain of a one-time key.

Tree job (``desc_tree_t``)
  ==========  ============  ======================================================================
  Bytes       Field         Meaning
  ==========  ============  ======================================================================
  32..39      tmpl_addr     prefix block (``SEQ_PRE_MEM``), then the template
  40..47      spill_addr    spill area, any byte alignment
  48..51      idx_base      node index base B
  52..53      leaf_count    leaves N, 2 to 4,096
  54..55      spill_len     spill area bytes
  56          tmpl_len      template bytes
  57          n_bytes       n
  58          left_off      left child field, n bytes (plain form)
  59          right_off     right child field, n bytes (plain form)
  60          hgt_off       height field
  61          idx_off       node index field
  62          widths        bits 2:0 ``ctr_bytes`` (height width, 0 to 4), bits 6:4 ``idx_bytes``
                            (node index width, 0 to 4); bits 3 and 7 zero
  63          ctl           bits 1:0 ``pre_src``, bit 2 ``xmss``, bit 3 ``hgt_child``; bits 7:4
                            zero
  ==========  ============  ======================================================================

  ``src`` holds the N leaves, n bytes each, consecutive (``slen`` = N x n). The leaves are
  level 0; level z has c_z = ceil(N / 2^z) nodes. Node (z, p), p < floor(c_(z-1) / 2), is the
  hash of its children (z - 1, 2p) and (z - 1, 2p + 1); when c_(z-1) is odd, the last node of
  level z is the last node of level z - 1, unchanged and not hashed (the L-tree rule of
  RFC 8391, section 4.1.5; with N a power of two this never happens). The root is node (H, 0),
  H = ceil(log2 N); a job hashes N - 1 nodes. Node (z, p) patches the template with z (or
  z - 1 when ``hgt_child`` is set, as RFC 8391 addresses a node by its children's height) in
  the height field and (B >> z) + p, 32 bits, in the node index field, and computes

  * plain form: the left and right children in their fields, then
    node = Trunc_n(Hash(prefix || template));
  * XMSS form: KEY, BM0 and BM1 = Trunc_n(Hash(prefix || template)) with the key-and-mask
    word 0, 1 and 2, then node = H(KEY, (left XOR BM0) || (right XOR BM1)).

  With B = 0 the index is the node's position in its level (SLH-DSA and XMSS trees); with B the
  global index of the first leaf it is the position in a larger level (FORS trees, XMSS
  subtrees); with B = 2^h (plus the first leaf's index for a subtree) it is the LMS node number
  r (RFC 8554, section 5.3): for a whole LMS tree B = N, and the index is p + (N >> z), the
  node's position plus the leaf count shifted right by its height. The root, n bytes, is
  written to ``dst``.

  Spill area: the node stack spills to [``spill_addr``, ``spill_addr`` + ``spill_len``) when it
  is full (:doc:`seq`, "Node stack"). The job needs R bytes per stack part:
  R = max(0, D - C) x 8 x ceil(n / 8), where the job has two parts (SHA-256 plain form without
  ``FLAG_NO_PAIR``: each lane reduces one half of the tree, below the root) or one (every other
  tree job); D = H - 2 for two parts and H - 1 for one, at least 0 (the deepest stack);
  C = floor(M / ceil(n / 8)) with M = S / 2 for two parts and M = S for one, S being the node
  stack words per core (the configuration's tree stack entries divided by its cores: 64 in
  both shipped configurations). ``spill_len`` must be at least R x parts; part l uses
  [``spill_addr`` + l x R, + R). The area is scratch: its contents after the job are undefined.
  Examples: 4,096 leaves of 32 bytes in SHA-256 need 2 x 64 bytes; 1,024 leaves of 64 bytes
  in SHA-512 need 64 bytes; 4,096 leaves of 16 bytes in SHA-256 need none.

Pairing
  Two SHA-256 plain-form chain jobs without ``FLAG_NO_PAIR`` are paired into the two lanes of a
  core, as ``OP_HASH`` SHA-224/256 jobs are (:doc:`architecture`, "Engine job interface and
  dual-lane pairing"). A SHA-256 plain-form tree job runs the two halves of its tree in the two
  lanes of one core. Every other chain or tree job takes a whole core. ``FLAG_NO_PAIR`` keeps a
  job in lane 0 alone.

Limits
  ===============================  ===========================================================
  Item                             Limit
  ===============================  ===========================================================
  steps                            1 to 255
  leaves                           2 to 4,096
  n                                as listed under "n" above
  template                         1 to 119 bytes (SHA-256), 239 (SHA-512), 135 (SHAKE256); at
                                   least 4 in the XMSS form
  step counter                     1 to 4 bytes; start_ctr + s - 1 below 2^(8 x width)
  chain index, height, node index  0 to 4 bytes; the chain index value and the largest node
                                   index (B >> 1) + floor(N / 2) - 1 below 2^(8 x width); a
                                   field of width 0 is not patched and has no fit rule (a
                                   chain index of width 0 must be 0)
  context prefix                   a saved session of the job's mode, a non-zero multiple of
                                   the block size, no partial block
  ===============================  ===========================================================

Chain and tree checks
---------------------

After the dispatcher's checks 1 to 8 ("Descriptor checks"), a chain or tree job is checked
before it reads or writes anything, in this order (in the dispatcher, which issues the job's
reads, for the sequencer: :doc:`seq`, "Built in this release"); the first failure is the
status, nothing is read or written, and ``out_bytes`` is 0:

S1
  ``ST_BAD_FIELD``: ``key`` not 0; ``FLAG_KEEP_CTX`` set; a reserved byte or bit of the view not
  0 (chain: bytes 40..47 and 54..55, ``ctl`` bits 7:3; tree: ``ctl`` bits 7:4; both: ``widths``
  bits 3 and 7); ``pre_src`` 3; ``ctx`` not 0 without ``SEQ_PRE_CTX``, or not below the
  configuration's context count with it; a prefix with SHAKE256; the XMSS form with SHA-2 and no
  prefix; ``step_count`` 0; ``leaf_count`` outside 2 to 4,096.

S2
  ``ST_BAD_LENGTH``: n outside the range of the mode and form; ``slen`` not n (chain) or N x n
  (tree); ``olen`` neither 0 nor n.

S3
  ``ST_BAD_FIELD``: ``tmpl_len`` 0 or above the limit (below 4 in the XMSS form); the step
  counter width 0 or above 4; another field width above 4; an unused number field with an offset
  or value not 0; in the XMSS form, the chain value or a child offset not 0; a field past the end
  of the template (the XMSS key-and-mask word included); two fields that overlap; a counter,
  chain index or largest node index that does not fit its width.

S4
  ``ST_BAD_SPILL``: ``spill_len`` below what the tree job needs.

Errors while the job runs end it with no output (``out_bytes`` 0, nothing at ``dst``). When
more than one happens, the status is the first of:

1. ``ST_RD_SLVERR`` or ``ST_RD_DECERR``: a read of the prefix, template, first chain value or
   leaves (the sequencer takes the whole source stream, so such an error is always seen);
2. ``ST_CTX_INVALID`` or ``ST_ECC_CTX``: the context prefix (checked before the first hash);
3. the first failing spill write (``ST_WR_*``) or refill read (``ST_RD_*``) in the order the
   sequencer issues them, ``ST_ECC_STACK`` (an uncorrectable node stack word), or
   ``ST_STATE_PARITY``, whichever ends the job first;
4. ``ST_WR_SLVERR`` or ``ST_WR_DECERR``: the output write.

``CTRL.ABORT`` ends a running chain or tree job with ``ST_ABORTED`` and no output. A single-bit
error in the node stack is corrected and counted; the job goes on.

Multi-part sessions
-------------------

A multi-part session hashes or MACs a message that software hands to the engine in pieces
(firmware measured across boot stages, a TLS transcript, the message representative of ML-DSA)
and draws XOF output in several calls (the SHAKE streams of ML-KEM and ML-DSA). Its state lives
between parts in one of the configuration's context slots (64 at Datacenter-RoT, 4 at
Secure-boot; :doc:`ctx`). Slots are never readable: not over the CSRs, not to memory, not to
another session. The result of a session equals the one-shot result of the same mode over the
concatenation of its parts, whatever the part sizes (0 bytes included), and the output drawn
by its FINAL and SQUEEZE parts equals one long output of that mode cut at the same places.

Opcodes
  ============  ==============================================================================
  Opcode        Work
  ============  ==============================================================================
  OP_INIT       Starts a session of ``mode`` in slot ``ctx`` and absorbs ``src``. Whatever the
                slot held is replaced when the part succeeds. cSHAKE, KMAC and KMACXOF read N
                and S here (``desc_cust_t``) and absorb their prefix; a keyed session (a KMAC
                mode, or a SHA-2 mode with ``FLAG_HMAC``: HMAC) takes its key from key slot
                ``key`` (policy checked as for ``OP_MAC``) and is bound to that slot.
  OP_UPDATE     Absorbs ``src`` into the session in slot ``ctx``.
  OP_FINAL      Absorbs ``src``, pads and writes ``olen`` bytes (0: the mode's digest size) to
                ``dst``. HMAC runs the outer hash with the key of the bound key slot; KMAC's L
                is 8 x ``olen`` of this descriptor (KMACXOF: 0). Without ``FLAG_KEEP_CTX`` the
                session ends (the slot is empty); with it (XOF modes only) the session stays
                in the slot in the squeeze state, at the position after the bytes written.
  OP_SQUEEZE    XOF sessions in the squeeze state: writes the next ``olen`` bytes (0: the
                mode's digest size) of the output to ``dst``. With ``FLAG_KEEP_CTX`` the
                session stays at the new position; without it the session ends. Any number
                of SQUEEZE parts may follow one FINAL.
  OP_CLEAR      Ends the session in slot ``ctx``, whatever it holds (an empty slot too: the
                part always succeeds); its state is overwritten with zeros. No source, no
                output.
  ============  ==============================================================================

  ``OP_INIT``, ``OP_UPDATE`` and ``OP_CLEAR`` write nothing at ``dst``; their ``out_bytes`` is
  0. A part's ``mode`` must be the session's; whether the session is keyed comes from the slot,
  not from the part (an ``OP_UPDATE`` with SHA-256 on an HMAC-SHA-256 session continues the
  HMAC).

Fields
  ``ctx`` (byte 5) names the slot, below the configuration's context count. ``key`` (byte 3)
  is the key slot of a keyed ``OP_INIT`` and 0 in every other part. Bytes 32..63 are the
  ``desc_cust_t`` view in an ``OP_INIT`` of cSHAKE, KMAC or KMACXOF (N and S, as for
  ``OP_HASH`` and ``OP_MAC``) and zero otherwise: later parts carry no N or S. ``slen`` may be
  0 in every part that reads a source and must be 0 in ``OP_SQUEEZE`` and ``OP_CLEAR``.
  ``olen`` must be 0 in ``OP_INIT``, ``OP_UPDATE`` and ``OP_CLEAR``; in ``OP_FINAL`` and
  ``OP_SQUEEZE`` it follows "Output lengths" above.

Multi-part checks
  After the dispatcher's checks 1 to 8 ("Descriptor checks"), in this order; the first failure
  is the status, nothing is read or written, the slot is not touched, and ``out_bytes`` is 0:

  M1
    ``ST_BAD_FIELD``: ``ctx`` not below the configuration's context count; ``FLAG_KEEP_CTX``
    on ``OP_INIT``, ``OP_UPDATE`` or ``OP_CLEAR``, or on ``OP_FINAL`` of a mode that is not an
    XOF; ``FLAG_HMAC`` on ``OP_INIT`` with a mode that is not SHA-2; a keyed ``OP_INIT`` with
    ``key`` not below the configuration's key count; ``key`` not 0 in any other multi-part
    descriptor; bytes 32..63 not zero where they are not the ``desc_cust_t`` view.
  M2
    ``ST_BAD_LENGTH``: ``olen`` not 0 in ``OP_INIT``, ``OP_UPDATE`` or ``OP_CLEAR``; ``slen``
    not 0 in ``OP_SQUEEZE`` or ``OP_CLEAR``.
  M3
    ``ST_CTX_BUSY``: the slot is held by a job in flight from another queue (below).

  Then the context store checks the slot of an ``OP_UPDATE``, ``OP_FINAL`` or ``OP_SQUEEZE``
  when the part starts on its core, before any of the part's bytes is absorbed, in this order
  (``OP_INIT`` and ``OP_CLEAR`` read nothing from the slot):

  C1
    ``ST_ECC_CTX``: an uncorrectable error in the slot's header word.
  C2
    ``ST_CTX_INVALID``: ``OP_UPDATE`` or ``OP_FINAL`` on a slot that holds no session, or a
    session of another mode, or one in the squeeze state;
    ``OP_SQUEEZE`` on a slot that holds no session, a session of another mode, or one not in
    the squeeze state.
  C3
    ``ST_KEY_CHANGED``: a keyed session whose key slot has been zeroized or loaded again since
    its ``OP_INIT`` (the key store counts every load and zeroization of a slot; the session
    keeps the count of its ``OP_INIT``).
  C4
    ``ST_ECC_CTX``: an uncorrectable error in any other word of the slot that the part reads.

  The key of a keyed ``OP_INIT`` and of an HMAC ``OP_FINAL`` is then fetched from the key store,
  with its statuses (``ST_KEY_EMPTY``, ``ST_KEY_POLICY``, ``ST_ECC_KEY``; ``ST_KEY_ZEROIZED`` if
  it is zeroized while the part runs). The status of the completion follows the order of
  "Status codes": a read error of the part's source (or of N and S) comes before a context or
  key status found by the engine.

What a failed part does to the slot
  * ``ST_CTX_INVALID``, ``ST_CTX_BUSY``, the M1 and M2 statuses, a read error, poison, a state
    bank parity error, a key status of the part's own key fetch other than
    ``ST_KEY_ZEROIZED``, and ``ST_ABORTED``: nothing. The slot holds what it held before the
    part, and the session goes on with its next part as if the failed one had not been
    submitted.
  * ``ST_ECC_CTX``: the slot's data is lost. The slot becomes empty (later parts get
    ``ST_CTX_INVALID``), the error is logged and counted by the RAS unit, and no other slot,
    job or queue is affected.
  * ``ST_KEY_CHANGED``, and ``ST_KEY_ZEROIZED`` of an ``OP_UPDATE``, ``OP_FINAL`` or
    ``OP_SQUEEZE`` (the bound key slot zeroized while the part runs): the session is ended and
    its slot zeroized, so that no state derived from a key outlives the key. A failed
    ``OP_INIT`` leaves the slot as it was, whatever the status.
  * A write error on the output of ``OP_FINAL`` or ``OP_SQUEEZE`` (``ST_WR_SLVERR``,
    ``ST_WR_DECERR``): the engine has already moved the session on (ended it, or kept it at the
    position after the bytes it sent); the bytes at ``dst`` are not known to be written and
    cannot be drawn again.

  The effect follows what the engine found, not the status reported: a part that finds
  ``ST_ECC_CTX`` or ``ST_KEY_CHANGED`` empties its slot also where a read error of its
  source, or an abort during its restore, is the status of its completion.

  CTRL.ABORT and a queue disable: a part they reach before its end is decided ends
  ``ST_ABORTED`` and changes nothing, as above. A part whose end is decided (its pass has
  ended and its commit or clear of the slot runs, or an ``OP_CLEAR`` has been sent to the
  context store) is not stopped by them: it ends with its own status (``ST_OK``) and its
  whole effect (the state after its last block or its last output byte, or the slot
  emptied). So an ``ST_OK`` record always means the part took effect and an ``ST_ABORTED``
  record that it did not, whatever the moment of the abort.

Session state per slot
  =============  ===========================================================================
  State          Held
  =============  ===========================================================================
  EMPTY          nothing (after reset, ``OP_CLEAR``, a FINAL or SQUEEZE without
                 ``FLAG_KEEP_CTX``, ``ST_ECC_CTX``, ``ST_KEY_CHANGED``, ``ST_KEY_ZEROIZED``)
  ABSORB         a session of one mode and kind that takes UPDATE and FINAL parts
  SQUEEZE        an XOF session after FINAL with ``FLAG_KEEP_CTX``; takes SQUEEZE parts
  =============  ===========================================================================

  Successful parts move a slot as follows; every other case is C2's ``ST_CTX_INVALID`` and
  leaves the state:

  ==============================  =========  =========  =========
  Part (succeeds)                 EMPTY      ABSORB     SQUEEZE
  ==============================  =========  =========  =========
  OP_INIT                         ABSORB     ABSORB     ABSORB
  OP_UPDATE                       —          ABSORB     —
  OP_FINAL                        —          EMPTY      —
  OP_FINAL with KEEP_CTX          —          SQUEEZE    —
  OP_SQUEEZE                      —          —          EMPTY
  OP_SQUEEZE with KEEP_CTX        —          —          SQUEEZE
  OP_CLEAR                        EMPTY      EMPTY      EMPTY
  ==============================  =========  =========  =========

  A chain or tree job with ``SEQ_PRE_CTX`` reads a slot in the ABSORB state and does not
  change it ("Chain and tree jobs" above); the session must be unkeyed (the inner state of an
  HMAC session is never a prefix: ``ST_CTX_INVALID``).

Ordering within a queue and across queues
  * The parts of one session submitted to one queue take effect in submission order. A part
    whose slot is held by an earlier job of its own queue waits for that job (it may run
    right behind it on the same core) and never gets ``ST_CTX_BUSY``. A part that waits
    holds only jobs of its queue that come after it and use the same slot; other jobs of
    the queue, and every other queue, go on. At most one part per queue waits at a time: a
    second part that has to wait, in the same queue, holds that queue until the first has
    started.
  * A part whose slot is held by a job in flight from another queue ends with
    ``ST_CTX_BUSY`` at once and changes nothing: software that moves a session between
    queues waits for the completion record of the last part it submitted on the old queue.
    Two queues never hold one slot, and no part is lost: every part completes, with
    ``ST_OK`` or with a status that says it took no effect.
  * A job holds its slot from dispatch until its core has finished with the slot (after the
    save, before the output's write responses). A chain or tree job with ``SEQ_PRE_CTX``
    holds the slot it reads in the same way.
  * ``FLAG_FENCE`` on a part waits, as on any job, for every earlier job of its queue to
    complete.

Reset
  A reset of the engine domain (``erst_ni``) empties every slot at once, and the context store
  then overwrites the whole array with zeros in the background; parts submitted after the
  reset find every slot EMPTY. Sessions do not survive a reset: software starts them again
  with ``OP_INIT``.

Limits
  The byte count of a session is 128 bits; the message length of SHA-2's padding is 8 times
  the byte count, modulo 2^64 (SHA-224, SHA-256) or 2^128 (SHA-384, SHA-512 and the truncated
  forms; FIPS 180-4, section 5.1). FIPS 180-4's message size limits (below 2^64 and 2^128 bits) are
  software's to keep; the engine does not check them. Each part reads at most 2^32 - 1 bytes
  and writes at most 2^32 - 1 bytes. The key store's load count per key slot is 16 bits:
  65,536 loads or zeroizations of one key slot between two parts of a keyed session would
  not be seen by C3.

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
12..15   detail      error word of the job's first RAS error (source, class, core, queue,
                     address; "Errors, isolation and recovery"); 0 for ``ST_OK`` and statuses
                     that no RAS source gives
=======  ==========  ==========================================================================

A record is never seen by a reader with its new phase and any other byte still old, so
software that polls the phase may read the whole record as soon as the phase matches the
pass:

* Datacenter-RoT (128-bit bus): the record is written as one aligned 16-byte beat. This needs
  the memory path to the completion rings to keep an aligned 16-byte write single-copy atomic
  (AMBA AXI and ACE Protocol Specification, "Single-copy atomicity size"; :doc:`integration`).
* Secure-boot (64-bit bus): bytes 8..15 are written first, and bytes 0..7, which hold the
  phase, only after the write response of bytes 8..15; each is one aligned 8-byte beat. Until
  the second write lands the slot keeps its old phase. If the first write fails, the second is
  not made.

Software that polls reads the 16 bytes after it has seen the phase (with a read barrier
between the two where the processor may reorder reads). The engine advances CQ_TAIL only
after the record's last write response, so software that reads CQ_TAIL first needs no care.

Status codes
------------

======  ===================  ===================================================================
Code    Name                 Meaning
======  ===================  ===================================================================
0x00    ST_OK                success
0x01    ST_DESC_SLVERR       AXI SLVERR on the descriptor read
0x02    ST_DESC_DECERR       AXI DECERR on the descriptor read
0x03    ST_RD_SLVERR         AXI SLVERR on a source, N/S, key-string, template, leaf or refill read
0x04    ST_RD_DECERR         AXI DECERR on such a read
0x05    ST_WR_SLVERR         AXI SLVERR on an output or spill write (the output may be partly
                             written)
0x06    ST_WR_DECERR         AXI DECERR on such a write
0x07    ST_RD_TIMEOUT        no response to such a read within the read time-out
0x08    ST_WR_TIMEOUT        no write response to such a write within the write time-out
0x09    ST_DESC_TIMEOUT      no response to the descriptor read within the read time-out
0x0a    ST_CPL_SLVERR        SLVERR on a completion-record write (QSTATUS.LAST_ERR and the
                             error log only; never in a record)
0x0b    ST_CPL_DECERR        DECERR on a completion-record write (as 0x0a)
0x0c    ST_CPL_TIMEOUT       completion-record write timed out (as 0x0a)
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
0x23    ST_KEY_CHANGED       the key slot of a keyed session was zeroized or loaded again since
                             the session's OP_INIT; the session is ended
0x30    ST_BAD_OPCODE        opcode not defined or not built
0x31    ST_BAD_MODE          mode not defined or not allowed with the opcode
0x32    ST_BAD_LENGTH        output length out of range for the mode
0x33    ST_BAD_FIELD         another field out of range
0x34    ST_BAD_SPILL         tree job: the spill area is shorter than the job needs
0x38    ST_CTX_INVALID       the context slot holds no session of this mode, or none in the
                             state the opcode needs
0x39    ST_CTX_BUSY          the context slot is in use by a job in flight of another queue
0x3f    ST_ABORTED           the job was aborted (CTRL.ABORT); output zero-filled if started
======  ===================  ===================================================================

When more than one error hits a job, the status is the first in this order: descriptor
(read error, time-out, ECC), read (error, time-out, ``ST_ECC_RDBUF``), engine (parity, key,
context, node stack), write (error, time-out, ``ST_ECC_WRBUF``).

Interrupts
----------

``irq_cq_o[q]`` is IRQ_STATUS[q] AND IRQ_ENABLE[q]; IRQ_STATUS[q] is set when a record is
written for a descriptor with ``FLAG_IRQ`` or with a status other than ``ST_OK``.
``irq_err_o`` is IRQ_STATUS[8] AND IRQ_ENABLE[8]; bit 8 is set by any record with a status other
than ``ST_OK``, by a failed completion-record write, and by the RAS unit when it sets a
RAS_CAUSE bit that RAS_CAUSE_EN enables (:doc:`ras`, "Interrupt"). IRQ_STATUS bits are
write-1-to-clear; IRQ_TEST sets them for interrupt wiring tests. The interrupt outputs are
level signals from registers in the aclk domain.

Errors, isolation and recovery
------------------------------

This section is the software view of every error path; the RAS unit that counts and logs the
errors, its registers and the injection registers are in :doc:`ras`.

Error statuses
  ==================  ===========================================================  ============
  Status              Meaning and what the job did                                 ``detail``
  ==================  ===========================================================  ============
  ST_DESC_SLVERR,     The descriptor read returned SLVERR or DECERR, or no         AXI_DESC,
  ST_DESC_DECERR,     response within the read time-out. The descriptor's bytes    SLVERR,
  ST_DESC_TIMEOUT     are not used; nothing was read or written for it.            DECERR or
                                                                                   TIMEOUT
  ST_ECC_DESC         A prefetch buffer word of the descriptor was                 PREFETCH,
                      uncorrectable. As above.                                     UNCORR
  ST_RD_SLVERR,       A read of the job's source (or N and S, a key string, a      AXI_RD
  ST_RD_DECERR,       template, leaves, a refill) returned SLVERR or DECERR, or
  ST_RD_TIMEOUT       timed out. The job read its stream to the end and wrote
                      nothing.
  ST_ECC_RDBUF        A beat of the job's stream was uncorrectable in the read     RDBUF,
                      buffer. As for a read error. On a descriptor fetch, the      UNCORR
                      descriptor's status (check 1).
  ST_ECC_CTX          A word of the session's context slot was uncorrectable.      CTX, UNCORR
                      The part took no effect and the slot is empty ("What a
                      failed part does to the slot").
  ST_ECC_KEY          A word of the key slot was uncorrectable; no output.         KEY, UNCORR
  ST_ECC_STACK        A node stack word of the tree job was uncorrectable; no      STACK,
                      output.                                                      UNCORR
  ST_STATE_PARITY     A parity check of the core's state bank or of one of its     BANK ..
                      registers (chaining, block buffer, precompute, constant,     CAPTURE,
                      squeeze capture) failed while the job ran; no output, or     PARITY
                      an output stream already started is cut and the rest of
                      the output length written as zeros.
  ST_ECC_WRBUF        A beat of the job's output was uncorrectable in the write    WRBUF,
                      DMA's buffer; that beat was written with no byte strobes,    UNCORR
                      the rest of the output was written.
  ST_WR_SLVERR,       A write of the output (or a spill) returned SLVERR or        AXI_WR
  ST_WR_DECERR,       DECERR, or no write response within the write time-out;
  ST_WR_TIMEOUT       the output may be partly written.
  ST_ABORTED          CTRL.ABORT, a queue disabled while its job ran, or a reset   0, or
                      of the engine domain alone (``detail`` ERESET, RESET, the    ERESET,
                      core).                                                       RESET
  ==================  ===========================================================  ============

  A job with any of these statuses has ``out_bytes`` 0. Statuses not listed (the descriptor
  checks, key and context-state statuses) have ``detail`` 0. ``ST_CPL_SLVERR``,
  ``ST_CPL_DECERR`` and ``ST_CPL_TIMEOUT`` never appear in a record (see "Failed completion
  record").

Error word
  ``detail``, and word 0 of every error log record, is ``hce_pkg::ras_err_word_t``: bits 15:0
  the failing RAM word, parity word, AXI ID or completion slot; bits 17:16 the core of an
  engine-side source; bit 18 ``job_valid``; bits 21:19 the queue; bits 26:24 the syndrome
  class (1 corrected, 2 uncorrectable, 3 parity, 4 SLVERR, 5 DECERR, 6 time-out, 7 reset); bits
  31:27 the source (1 prefetch buffer, 2 read buffer, 3 write buffer, 4 context store, 5 key
  store, 6 node stack, 7 error log, 8 state bank, 9 chaining registers, 10 block buffer, 11
  precompute registers, 12 constant register, 13 capture register, 16 descriptor read, 17 data
  read, 18 data write, 19 completion-record write, 20 engine reset). The tables of
  :doc:`ras`, "Error sources", give the address meaning per source. Every job that ends with a
  status from the table above, but for ``ST_ABORTED`` with ``detail`` 0, has one error log
  record with the same error word and its ``sq_index``, unless the log overflowed
  (ERRLOG_STATUS.OVERFLOW).

Single-bit errors
  A single-bit error in any SECDED RAM is corrected where the word is read and counted
  (CNT_<RAM>.CORR); the job goes on and its record is ``ST_OK`` with ``detail`` 0. Corrected
  errors are logged only while RAS_CTRL.LOG_CORR is 1.

Halt or continue
  Each queue has a halt-or-continue policy (QCTRL.HALT_ON_ERR). With continue, an error ends
  only its job and the queue goes on. With halt, a job that ends with a status other than
  ``ST_OK`` halts its queue:

  * The unit that decides the job's status (the dispatcher's check stage for check 1 and the
    field checks; its retire path when the engine's status arrives, and at the write DMA's
    done for write errors) sends the queue manager an error strobe for the job's queue in that
    cycle, before the completion record is written. HALTED is set on the strobe, and no
    descriptor of the queue is handed on in or after the second aclk cycle after it.
  * Descriptors already in the prefetch buffer are dropped; SQ_HEAD names the first
    descriptor not handed on. Every descriptor between the failing one and SQ_HEAD was handed
    on and gets its record, with its own status: some may have completed before the failing
    one (on other cores), and at most min(16, SQ entries) - 1 of them (15 with a ring of 16
    entries or more, in both configurations) are still in flight at the strobe and complete
    after it. The bound is structural: the queue manager hands on at most 16 jobs of one
    queue (and no more than its ring holds) that have not completed, and the failing job is
    one of them. The number reached depends on where the error is decided (a source read
    error at the engine's status of the job, after its whole stream) and on the other queues'
    load.
  * QSTATUS.HALTED and LAST_ERR tell software what happened. Writing QCTRL.RESTART clears the
    halt, and fetching resumes at SQ_HEAD (software may rewrite SQ_HEAD while the queue is
    disabled and idle, to skip descriptors). A RESTART in the cycle of a new strobe leaves the
    queue halted.

  Other queues are not affected by a halt, by an error of another queue's job, or by another
  queue's full completion ring.

Completion ring slots
  A descriptor is handed on only with a completion slot reserved for its record: each queue
  counts the slots written and not yet consumed (CQ_TAIL to CQ_HEAD) plus those reserved by
  jobs in flight, and hands on nothing while that count is 2^CQ_LOG2 - 1 (QERR.CQ_NOROOM reads
  1). A record therefore always has a slot when its job completes: completions never wait for
  software, and a completion ring that software does not drain stops only its own queue. A
  ring at its reset size (CQ_LOG2 = 0, one entry) holds no record: its queue hands on
  nothing and stops alone. Records are written into the ring in completion order (not in the
  order of the reservations), at CQ_TAIL, so the ring never has a gap.

Setting a queue up again
  A queue is set up again without a block reset by disabling it, waiting for QSTATUS.BUSY = 0,
  writing its ring bases and SQ_HEAD/SQ_TAIL, and writing SIZE: a SIZE write to a disabled,
  idle queue restarts its completion ring (CQ_TAIL returns to 0 and the next record has phase
  1). A write of SIZE, SQ_BASE_LO/HI or CQ_BASE_LO/HI while the queue is enabled or busy is
  refused: the register keeps its value, the AXI4-Lite write response is SLVERR, and
  QERR.CFG_REFUSED is set (write 1 to clear). Every other write answers OKAY. (An
  SQ_HEAD write while enabled or busy stays ignored with OKAY, as the register reference
  says.)

Failed completion record
  A completion-record write that ends with SLVERR, DECERR, a write time-out or an uncorrectable
  write-buffer beat leaves the ring in this state:

  * CQ_TAIL has advanced past the slot, as for a good record, so every later record goes to the
    slot and with the phase it would have had. The failed slot holds whatever memory held:
    zeros (phase 0) on the ring's first pass, else the record of the previous pass (phase 1
    or 0), in Secure-boot possibly with new bytes 8..15 (the first of its two writes succeeded
    and the second failed); its phase is then the one the *next* pass over the ring will
    write, so phase-polling software would take it as a new record one pass later unless it is
    rewritten (below). A write that answers SLVERR or DECERR may also have written the slot
    (AXI leaves this to the subordinate); a slot that holds the failed pass's phase holds the
    whole record.
  * The queue halts, whatever HALT_ON_ERR says. QSTATUS.LAST_ERR is ``ST_CPL_SLVERR``,
    ``ST_CPL_DECERR``, ``ST_CPL_TIMEOUT`` or ``ST_ECC_WRBUF``; QERR.CPL_FAIL is 1 and
    CPL_FAIL_CNT counts the failed records; CPL_FAIL_IDX holds the completion slot and the
    ``sq_index`` of the first. Each failed record also has an error log record (source 19, or 3
    for the write buffer, with the completion slot in bits 15:0 and the ``sq_index``).
    IRQ_STATUS.CQ[q] and IRQ_STATUS.ERR are set.
  * Jobs already handed on complete and their records are written to the next slots.

  Software recovers as follows:

  1. Read CPL_FAIL_IDX (slot and ``sq_index`` of the first failure; the error log names any
     further one).
  2. Treat each failed slot as consumed when its consumer index reaches it (do not wait for
     that slot's phase), and take the named descriptors as completed with an unknown outcome:
     their output may or may not be written; resubmit them if needed.
  3. Before giving a failed slot back (writing CQ_HEAD past it), write the slot's phase byte
     (byte 4) with the phase of the pass in which the write failed (the phase software
     expected there), or write the whole slot with that phase and zeros elsewhere. The slot
     then reads as old on the next pass until the engine writes that pass's record there.
     Without this step a phase-polling reader would take the stale slot as a record of the
     next pass.
  4. Write RESTART, which clears HALTED, CPL_FAIL, CPL_FAIL_CNT and CPL_FAIL_IDX.

  The C driver's ``hce_cpl_poll`` does steps 1 to 3 at each failed slot and reports the lost
  record, and ``hce_queue_restart`` does step 4 (``sw/hce_drv.h``).

  If the ring itself is unreachable, software disables the queue, waits for it to be idle,
  fills a new ring with zeros, writes the new CQ_BASE and SIZE (which restarts the ring with
  phase 1), and enables it again. Every descriptor thus has exactly one record in its ring or
  one failure report that names its ``sq_index``; a record that software took by its phase
  before the failure report arrived (its write answered an error but landed) is the
  descriptor's record, and the report names the same ``sq_index``.

Response time-outs
  TIMEOUT_CTRL sets a read and a write time-out in ticks of 2^PRESCALE aclk cycles (reset:
  255 ticks of 4,096 cycles, about 2.1 ms at 500 MHz; 0 disables). A read burst whose next
  beat has not arrived within the read time-out, or a write burst whose write response has not
  arrived within the write time-out after both its address and its last data beat were
  accepted, ends the jobs it served with ``ST_RD_TIMEOUT``, ``ST_DESC_TIMEOUT`` or
  ``ST_WR_TIMEOUT`` (a completion record: "Failed completion record"), and the queue policy
  applies. The burst's AXI ID is quarantined until
  the late response arrives, when it is dropped; the block goes on with the other IDs, so it
  stays usable as long as no more than 7 read and 7 write bursts (1 and 1 at Secure-boot) are
  quarantined at once. Beyond that RAS_CAUSE.AXI_STUCK is set and only a reset of the bus
  domain, with the interconnect, recovers the block (:doc:`ras`, "Response time-outs").

Reset of one domain alone
  Each domain's reset may be asserted alone, under traffic:

  * Engine domain (``erst_ni``): every job in flight in an engine (its header sent, its status
    not returned) ends with ``ST_ABORTED``, ``detail`` ERESET with its core, and no output
    (output already started is completed with zeros). Descriptors not yet sent to an engine
    wait and run after the reset. The queue policy applies to the aborted jobs. The engine
    domain's state is lost: every context slot is empty (sessions end; :doc:`ctx`, "Reset")
    and every key slot is empty (keys must be loaded again). The queues, rings, registers and
    the error log keep their state; RAS_CAUSE.ERESET is set. While the engine domain is held in
    reset only the first few completion records are written, the aborted jobs' included; the
    rest follow a few cycles after its release (:doc:`keys`, "Acceptance crossing").
  * Bus domain (``arst_ni``): the queues, rings, registers, interrupt status and the error log
    are reset, as after a block reset, and every engine is held aborted until the bus side is
    out of reset and the crossings are empty, so no job that started before the reset writes
    memory or a record after it. Records written before the reset stay in memory; a record
    whose write was in flight may or may not be there. Software sets the queues up again, finds
    the records in each ring by their phase, and submits again every descriptor that has no
    record. The interconnect must be reset with the bus domain (:doc:`integration`).
  * In both cases every submitted descriptor ends with exactly one record: the one it got, or,
    after a bus-domain reset, the one its resubmission gets. A checker at the top level asserts
    one record per (queue, ``sq_index``) per pass over the submission ring.

Accounting
  Every submitted descriptor is matched by exactly one of: its record, a record-write failure
  report that names it (CPL_FAIL_IDX or the log), or, after a bus-domain reset, the record of
  its resubmission. The tests report descriptors submitted minus descriptors matched as
  ``ras_jobs_lost``, which must be 0, and fail on any descriptor matched twice.

Abort
-----

CTRL.ABORT ends every job running in the engines with ``ST_ABORTED``; output already started is
completed with zero bytes so that no engine data reaches memory after the abort. Descriptors not
yet handed to a core stay in their rings. A session part whose end is already decided (its commit or
clear running) ends with its own status and effect ("Multi-part sessions", "What a failed part
does to the slot").
