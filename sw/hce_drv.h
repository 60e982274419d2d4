/*
 * Abacus-HCE driver: queue set-up, descriptor builders, submission, completion polling,
 * restart, and the key store's CSR path (load, zeroize, lock).
 *
 * Register offsets and fields come from the generated register header (hce_regs.h). Every
 * register access is one aligned 32-bit volatile load or store computed from the block's
 * base address, whatever the packing of the generated structs. Ring memory is supplied by the
 * caller with its bus address; the driver does not allocate. Cache maintenance of the rings,
 * where the platform needs it, is the caller's (the fences below order CPU accesses only).
 * A platform that reaches the block through something other than loads and stores (a bus
 * bridge, or a simulation of the RTL) gives hce_init_platform() its register and ring memory
 * access functions; the driver then makes every access through them.
 */
#ifndef HCE_DRV_H
#define HCE_DRV_H

#include <stdbool.h>
#include <stddef.h>
#include <stdint.h>

#include "hce_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Descriptor: 64 bytes, little-endian, as the architecture specification's programming
 * model describes it. */
typedef struct {
    uint8_t  opcode;    /* opcode_e */
    uint8_t  mode;      /* mode_e */
    uint8_t  flags;     /* HCE_FLAG_* */
    uint8_t  key_slot;
    uint8_t  rsvd4;     /* must be zero */
    uint8_t  ctx_slot;
    uint16_t tag;       /* echoed in the completion record */
    uint64_t src_addr;
    uint32_t src_len;
    uint32_t out_len;
    uint64_t dst_addr;
    uint8_t  spec[32];  /* opcode-specific fields */
} hce_desc_t;

/* Completion record: 16 bytes, little-endian. */
typedef struct {
    uint16_t tag;
    uint8_t  opcode;
    uint8_t  status;    /* status_e; 0 = ST_OK */
    uint8_t  phase;     /* bit 0: 1 on the first pass over the ring, flips at each wrap */
    uint8_t  queue;
    uint16_t sq_index;  /* submission ring index of the descriptor */
    uint32_t out_bytes;
    uint32_t detail;
} hce_cpl_t;

#define HCE_FLAG_IRQ      (1u << 0)
#define HCE_FLAG_FENCE    (1u << 1)
#define HCE_FLAG_KEEP_CTX (1u << 2)
#define HCE_FLAG_NO_PAIR  (1u << 3)

/* Return codes. */
#define HCE_OK        0
#define HCE_ERR_VER  (-1)  /* VERSION.MAJOR not supported */
#define HCE_ERR_ARG  (-2)  /* argument out of range */
#define HCE_ERR_FULL (-3)  /* submission ring full */
#define HCE_ERR_BUSY (-4)  /* queue still busy */

/* hce_cpl_poll: the slot's record write failed; *out names the lost record. */
#define HCE_CPL_FAILED 2
/* hce_cpl_t.status of a lost record (not a status_e value). */
#define HCE_ST_NO_RECORD 0xFFu
/* hce_cpl_t.sq_index of a lost record that CPL_FAIL_IDX does not name (the error log does). */
#define HCE_SQ_INDEX_UNKNOWN 0xFFFFu

/* Key store (key store microarchitecture, "Operations" and "Policy"). */
#define HCE_KEY_OP_LOAD      0u
#define HCE_KEY_OP_LOAD_LOCK 1u
#define HCE_KEY_OP_ZEROIZE   2u
#define HCE_KEY_OP_LOCK      3u
#define HCE_KEY_MAX_BYTES    64u
/* Policy word: bit m of bits 19:0 allows mode_e m (HMAC with SHA-2 modes 0-5, KMAC modes
 * 16-19); bit 24 + q allows queue q. */
#define HCE_KEY_POLICY_MODE(mode) (1u << (mode))
#define HCE_KEY_POLICY_QUEUE(q)   (1u << (24u + (q)))
/* Refusal reasons (KEY_STATUS.REASON, key_refuse_e). */
#define HCE_KEY_REF_NONE    0
#define HCE_KEY_REF_LOCKED  1
#define HCE_KEY_REF_SLOT    2
#define HCE_KEY_REF_LENGTH  3
#define HCE_KEY_REF_BUSY    4
#define HCE_KEY_REF_CSR_OFF 5
#define HCE_KEY_REF_RESET   6  /* an engine-domain reset ended it in flight */

/* Opcodes (opcode_e) and the descriptor fields of bytes 32..63. */
#define HCE_OP_NOP     0x00u
#define HCE_OP_HASH    0x01u
#define HCE_OP_MAC     0x02u
#define HCE_OP_CHAIN   0x03u
#define HCE_OP_TREE    0x04u
#define HCE_OP_INIT    0x05u
#define HCE_OP_UPDATE  0x06u
#define HCE_OP_FINAL   0x07u
#define HCE_OP_SQUEEZE 0x08u
#define HCE_OP_CLEAR   0x09u

/* Where a chain or tree job's cached prefix comes from (seq_pre_e). */
#define HCE_SEQ_PRE_NONE 0u
#define HCE_SEQ_PRE_MEM  1u
#define HCE_SEQ_PRE_CTX  2u

/* Chain job fields (desc_chain_t): step k hashes the prefix and the template with the
 * counter start_ctr + k at ctr_off, cidx_val at cidx_off and the chain value at cv_off. */
typedef struct {
    uint64_t tmpl_addr;   /* prefix block (HCE_SEQ_PRE_MEM), then the template */
    uint32_t cidx_val;    /* chain index value */
    uint16_t start_ctr;   /* counter value of the first step */
    uint8_t  tmpl_len;    /* template bytes after the prefix */
    uint8_t  n_bytes;     /* chain value and output bytes */
    uint8_t  cv_off;      /* chain value offset in the template */
    uint8_t  step_count;  /* 1 to 255 */
    uint8_t  ctr_off;     /* step counter field offset */
    uint8_t  cidx_off;    /* chain index field offset */
    uint8_t  ctr_bytes;   /* step counter field width, 1 to 4 */
    uint8_t  idx_bytes;   /* chain index field width, 0 to 4 */
    uint8_t  pre_src;     /* HCE_SEQ_PRE_* */
    bool     xmss;        /* XMSS form (RFC 8391) */
} hce_chain_t;

/* Tree job fields (desc_tree_t): leaf_count leaves of n_bytes at the source reduced to a
 * root; node (z, p) patches the children, its height and (idx_base >> z) + p. */
typedef struct {
    uint64_t tmpl_addr;   /* prefix block (HCE_SEQ_PRE_MEM), then the template */
    uint64_t spill_addr;  /* spill area */
    uint32_t idx_base;    /* node index base */
    uint16_t leaf_count;  /* 2 to 4096 */
    uint16_t spill_len;   /* spill area bytes */
    uint8_t  tmpl_len;
    uint8_t  n_bytes;     /* leaf, node and output bytes */
    uint8_t  left_off;
    uint8_t  right_off;
    uint8_t  hgt_off;
    uint8_t  idx_off;
    uint8_t  hgt_bytes;   /* height field width, 0 to 4 */
    uint8_t  idx_bytes;   /* node index field width, 0 to 4 */
    uint8_t  pre_src;     /* HCE_SEQ_PRE_* */
    bool     xmss;
    bool     hgt_child;   /* patch the children's height, not the node's */
} hce_tree_t;

/* Register and ring memory access of a platform that does not map the block into the CPU's
 * address space. Register offsets are byte offsets in the block; memory is addressed by bus
 * address. */
typedef struct {
    void     *ctx;
    uint32_t (*reg_rd32)(void *ctx, uint32_t off);
    void     (*reg_wr32)(void *ctx, uint32_t off, uint32_t value);
    void     (*mem_wr)(void *ctx, uint64_t bus, const void *src, uint32_t len);
    void     (*mem_rd)(void *ctx, uint64_t bus, void *dst, uint32_t len);
} hce_platform_t;

typedef struct {
    volatile uint8_t     *base;  /* register block base (NULL with a platform) */
    const hce_platform_t *plat;  /* NULL: direct loads and stores */
    unsigned              num_queues;
    unsigned              num_keys;
} hce_dev_t;

typedef struct {
    hce_dev_t  *dev;
    unsigned    index;      /* queue number */
    hce_desc_t *sq;         /* submission ring, 1 << sq_log2 entries, 64-byte aligned */
    hce_cpl_t  *cq;         /* completion ring, 1 << cq_log2 entries, 16-byte aligned */
    uint64_t    sq_bus;     /* their bus addresses (ring accesses of a platform) */
    uint64_t    cq_bus;
    uint32_t    sq_mask;
    uint32_t    cq_mask;
    uint32_t    sq_tail;    /* software copy of SQ_TAIL */
    uint32_t    cq_head;    /* software copy of CQ_HEAD */
    uint8_t     cq_phase;   /* phase expected at cq_head */
} hce_queue_t;

/* Checks the version and reads the queue and key slot counts. */
int hce_init(hce_dev_t *dev, volatile void *base);

/* As hce_init, with every register and ring access made through `plat` (the queues' host
 * ring pointers may then be NULL). */
int hce_init_platform(hce_dev_t *dev, const hce_platform_t *plat);

/* Global enable (CTRL.ENABLE) and interrupt enables (IRQ_ENABLE). */
void hce_enable(hce_dev_t *dev, bool enable);
void hce_irq_enable(hce_dev_t *dev, uint32_t mask);

/* Sets up queue `index` (disabled first; fails with HCE_ERR_BUSY if it does not go idle
 * within `poll_limit` status reads), programs the rings and enables it. The SIZE write made
 * while the queue is disabled and idle restarts the completion ring (CQ_TAIL = 0, phase 1),
 * so a queue may be set up again at any time without a block reset. */
int hce_queue_setup(hce_queue_t *q, hce_dev_t *dev, unsigned index,
                    hce_desc_t *sq, uint64_t sq_bus, unsigned sq_log2,
                    hce_cpl_t *cq, uint64_t cq_bus, unsigned cq_log2,
                    uint8_t weight, bool halt_on_err, unsigned poll_limit);

/* Copies a descriptor into the next submission slot and rings the doorbell. Returns the
 * submission index used, or HCE_ERR_FULL. */
int hce_submit(hce_queue_t *q, const hce_desc_t *desc);

/* Takes the next completion slot that the engine has passed (CQ_TAIL): returns 1 with the
 * record in *out, 0 if there is none, or HCE_CPL_FAILED when the slot does not hold this
 * pass's phase, that is when its record write failed (programming guide, "Failed completion
 * record"). The driver then writes the slot with this pass's phase and zeros elsewhere before
 * giving it back, so that phase-polling software does not take it for a record of the next
 * pass, and fills *out with status HCE_ST_NO_RECORD, the queue, the pass's phase and the
 * descriptor's sq_index from CPL_FAIL_IDX (HCE_SQ_INDEX_UNKNOWN when CPL_FAIL_IDX names another
 * slot: the error log names it). That descriptor's output may or may not be written. A failed
 * record write halts the queue; jobs already handed on still complete and their records follow
 * in the next slots. Once the caller has taken the lost records it wants named (RESTART clears
 * CPL_FAIL_IDX), hce_queue_restart() lets the queue go on. A failed write that still landed is
 * taken as a record (1): CPL_FAIL_IDX names its sq_index and the queue is halted all the same. */
int hce_cpl_poll(hce_queue_t *q, hce_cpl_t *out);

/* QSTATUS.HALTED of the queue; *last_err receives QSTATUS.LAST_ERR when not NULL. */
bool hce_queue_halted(const hce_queue_t *q, uint8_t *last_err);

/* Restarts a halted queue (QCTRL.RESTART, which also clears QERR.CPL_FAIL, CPL_FAIL_CNT and
 * CPL_FAIL_IDX): fetching resumes at SQ_HEAD (the first descriptor not handed to an engine),
 * so descriptors after the failing one run again in order. Returns SQ_HEAD. */
uint32_t hce_queue_restart(hce_queue_t *q);

/* Reads and clears IRQ_STATUS (write 1 to clear the bits read). */
uint32_t hce_irq_ack(hce_dev_t *dev);

/* Descriptor builders: zero the descriptor, then fill the common fields and the opcode's
 * view of bytes 32..63. Lengths and addresses are not checked here (the block checks them
 * and answers with a status). */
void hce_desc_hash(hce_desc_t *d, uint8_t mode, uint64_t src, uint32_t src_len,
                   uint64_t dst, uint32_t out_len, uint16_t tag);
/* cSHAKE and KMAC strings: N (n_len bytes, 0 for KMAC) then S at cust_addr. */
void hce_desc_cust(hce_desc_t *d, uint64_t cust_addr, uint16_t n_len, uint16_t s_len);
void hce_desc_mac(hce_desc_t *d, uint8_t mode, unsigned key_slot, uint64_t src,
                  uint32_t src_len, uint64_t dst, uint32_t out_len, uint16_t tag);
void hce_desc_chain(hce_desc_t *d, uint8_t mode, const hce_chain_t *c, uint64_t cv_src,
                    uint64_t dst, unsigned ctx_slot, uint16_t tag);
void hce_desc_tree(hce_desc_t *d, uint8_t mode, const hce_tree_t *t, uint64_t leaves,
                   uint64_t dst, unsigned ctx_slot, uint16_t tag);
/* Multi-part sessions: OP_INIT, OP_UPDATE, OP_FINAL (out_len and dst used), OP_SQUEEZE and
 * OP_CLEAR on context slot ctx_slot; keyed sessions name their key slot. */
void hce_desc_ctx(hce_desc_t *d, uint8_t opcode, uint8_t mode, unsigned ctx_slot,
                  unsigned key_slot, uint64_t src, uint32_t src_len, uint64_t dst,
                  uint32_t out_len, uint16_t tag);

/* Key store CSR path. Each call stages the key (loads only), writes KEY_CMD and waits at most
 * `poll_limit` KEY_STATUS reads for the operation's end. Returns the refusal reason
 * (HCE_KEY_REF_NONE when it took effect), HCE_ERR_ARG for a length above 64 bytes, or
 * HCE_ERR_BUSY when it did not end in time. The staging registers are cleared by the block
 * when it takes the command; the driver keeps no copy of the key. */
int hce_key_load(hce_dev_t *dev, unsigned slot, const uint8_t *key, unsigned len,
                 uint32_t policy, bool lock, unsigned poll_limit);
int hce_key_zeroize(hce_dev_t *dev, unsigned slot, unsigned poll_limit);
int hce_key_lock(hce_dev_t *dev, unsigned slot, unsigned poll_limit);
/* KEY_SLOT_VALID and KEY_SLOT_LOCKED bit maps. */
uint32_t hce_key_slots_valid(hce_dev_t *dev);
uint32_t hce_key_slots_locked(hce_dev_t *dev);

#ifdef __cplusplus
}
#endif

#endif /* HCE_DRV_H */
