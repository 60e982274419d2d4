/*
 * Abacus-HCE driver: see hce_drv.h.
 */
#include "hce_drv.h"

#include <stdatomic.h>
#include <string.h>

_Static_assert(sizeof(hce_desc_t) == 64, "descriptor layout");
_Static_assert(sizeof(hce_cpl_t) == 16, "completion record layout");

#define HCE_VERSION_MAJOR 1u

/* Byte offsets from the generated structs: one aligned 32-bit access per register. */
#define GLB_OFF(reg) offsetof(hce_regs_t, reg)
#define Q_OFF(q, reg) (offsetof(hce_regs_t, QUEUE) + \
                       (size_t)(q) * sizeof(hce_regs__queue_t__stride40_t) + \
                       offsetof(hce_regs__queue_t__stride40_t, reg))

#define KEY_DATA_WORDS 16u
#define KEY_STATUS_DONE_REFUSED (HCE_REGS__KEY_STATUS__DONE_bm | HCE_REGS__KEY_STATUS__REFUSED_bm)

static uint32_t rd32(const hce_dev_t *dev, size_t off)
{
    if (dev->plat != NULL) {
        return dev->plat->reg_rd32(dev->plat->ctx, (uint32_t)off);
    }
    return *(volatile const uint32_t *)(const volatile void *)(dev->base + off);
}

static void wr32(const hce_dev_t *dev, size_t off, uint32_t value)
{
    if (dev->plat != NULL) {
        dev->plat->reg_wr32(dev->plat->ctx, (uint32_t)off, value);
        return;
    }
    *(volatile uint32_t *)(volatile void *)(dev->base + off) = value;
}

/* Ring memory: the platform's bus access, or the host pointer. */
static void ring_wr(const hce_dev_t *dev, void *host, uint64_t bus, const void *src,
                    uint32_t len)
{
    if (dev->plat != NULL) {
        dev->plat->mem_wr(dev->plat->ctx, bus, src, len);
    } else {
        memcpy(host, src, len);
    }
}

static void ring_rd(const hce_dev_t *dev, const void *host, uint64_t bus, void *dst,
                    uint32_t len)
{
    if (dev->plat != NULL) {
        dev->plat->mem_rd(dev->plat->ctx, bus, dst, len);
    } else {
        memcpy(dst, host, len);
    }
}

static uint32_t field(uint32_t value, uint32_t mask, unsigned pos)
{
    return (value & mask) >> pos;
}

static int init_common(hce_dev_t *dev)
{
    uint32_t version;
    uint32_t cfg;

    version = rd32(dev, GLB_OFF(VERSION));
    if (field(version, HCE_REGS__VERSION__MAJOR_bm, HCE_REGS__VERSION__MAJOR_bp) !=
        HCE_VERSION_MAJOR) {
        return HCE_ERR_VER;
    }
    cfg = rd32(dev, GLB_OFF(CAP_CONFIG));
    dev->num_queues = field(cfg, HCE_REGS__CAP_CONFIG__QUEUES_bm,
                            HCE_REGS__CAP_CONFIG__QUEUES_bp);
    dev->num_keys = field(cfg, HCE_REGS__CAP_CONFIG__KEYS_bm, HCE_REGS__CAP_CONFIG__KEYS_bp);
    return HCE_OK;
}

int hce_init(hce_dev_t *dev, volatile void *base)
{
    dev->base = (volatile uint8_t *)base;
    dev->plat = NULL;
    return init_common(dev);
}

int hce_init_platform(hce_dev_t *dev, const hce_platform_t *plat)
{
    dev->base = NULL;
    dev->plat = plat;
    return init_common(dev);
}

void hce_enable(hce_dev_t *dev, bool enable)
{
    wr32(dev, GLB_OFF(CTRL), enable ? HCE_REGS__CTRL__ENABLE_bm : 0u);
}

void hce_irq_enable(hce_dev_t *dev, uint32_t mask)
{
    wr32(dev, GLB_OFF(IRQ_ENABLE), mask);
}

static uint32_t queue_ctrl(uint8_t weight, bool halt_on_err, bool enable)
{
    uint32_t ctrl = ((uint32_t)weight << HCE_REGS__QUEUE_T__CTRL__WEIGHT_bp) &
                    HCE_REGS__QUEUE_T__CTRL__WEIGHT_bm;
    if (halt_on_err) {
        ctrl |= HCE_REGS__QUEUE_T__CTRL__HALT_ON_ERR_bm;
    }
    if (enable) {
        ctrl |= HCE_REGS__QUEUE_T__CTRL__ENABLE_bm;
    }
    return ctrl;
}

int hce_queue_setup(hce_queue_t *q, hce_dev_t *dev, unsigned index,
                    hce_desc_t *sq, uint64_t sq_bus, unsigned sq_log2,
                    hce_cpl_t *cq, uint64_t cq_bus, unsigned cq_log2,
                    uint8_t weight, bool halt_on_err, unsigned poll_limit)
{
    unsigned polls = 0;

    if (index >= dev->num_queues || sq_log2 < 1u || sq_log2 > 15u || cq_log2 < 1u ||
        cq_log2 > 15u || (sq_bus & 63u) != 0u || (cq_bus & 15u) != 0u) {
        return HCE_ERR_ARG;
    }

    /* Disable, then wait until no job of the queue is outstanding before moving SQ_HEAD. */
    wr32(dev, Q_OFF(index, CTRL), queue_ctrl(weight, halt_on_err, false));
    while ((rd32(dev, Q_OFF(index, QSTATUS)) & HCE_REGS__QUEUE_T__QSTATUS__BUSY_bm) != 0u) {
        if (++polls > poll_limit) {
            return HCE_ERR_BUSY;
        }
    }

    wr32(dev, Q_OFF(index, SQ_BASE_LO), (uint32_t)sq_bus);
    wr32(dev, Q_OFF(index, SQ_BASE_HI), (uint32_t)(sq_bus >> 32));
    wr32(dev, Q_OFF(index, CQ_BASE_LO), (uint32_t)cq_bus);
    wr32(dev, Q_OFF(index, CQ_BASE_HI), (uint32_t)(cq_bus >> 32));
    wr32(dev, Q_OFF(index, SIZE),
         ((sq_log2 << HCE_REGS__QUEUE_T__SIZE__SQ_LOG2_bp) & HCE_REGS__QUEUE_T__SIZE__SQ_LOG2_bm) |
         ((cq_log2 << HCE_REGS__QUEUE_T__SIZE__CQ_LOG2_bp) & HCE_REGS__QUEUE_T__SIZE__CQ_LOG2_bm));
    /* The SIZE write above, made while the queue is disabled and idle, restarted the
     * completion ring: CQ_TAIL is 0 and the next record has phase 1. */
    wr32(dev, Q_OFF(index, SQ_HEAD), 0u);
    wr32(dev, Q_OFF(index, SQ_TAIL), 0u);
    wr32(dev, Q_OFF(index, CQ_HEAD), 0u);

    q->dev      = dev;
    q->index    = index;
    q->sq       = sq;
    q->cq       = cq;
    q->sq_bus   = sq_bus;
    q->cq_bus   = cq_bus;
    q->sq_mask  = (1u << sq_log2) - 1u;
    q->cq_mask  = (1u << cq_log2) - 1u;
    q->sq_tail  = 0u;
    q->cq_head  = 0u;
    q->cq_phase = 1u;
    /* Phase 0 everywhere: no stale record of an earlier pass looks new. */
    if (dev->plat != NULL) {
        static const hce_cpl_t zero_cpl;
        for (uint32_t i = 0u; i <= q->cq_mask; i++) {
            dev->plat->mem_wr(dev->plat->ctx, cq_bus + (uint64_t)i * sizeof(hce_cpl_t),
                              &zero_cpl, (uint32_t)sizeof(zero_cpl));
        }
    } else {
        memset(cq, 0, sizeof(hce_cpl_t) << cq_log2);
    }
    atomic_thread_fence(memory_order_seq_cst);

    wr32(dev, Q_OFF(index, CTRL), queue_ctrl(weight, halt_on_err, true));
    return HCE_OK;
}

int hce_submit(hce_queue_t *q, const hce_desc_t *desc)
{
    uint32_t head = rd32(q->dev, Q_OFF(q->index, SQ_HEAD)) & q->sq_mask;
    uint32_t slot = q->sq_tail;

    if (((slot + 1u) & q->sq_mask) == head) {
        return HCE_ERR_FULL;
    }
    ring_wr(q->dev, q->sq != NULL ? &q->sq[slot] : NULL,
            q->sq_bus + (uint64_t)slot * sizeof(hce_desc_t), desc, (uint32_t)sizeof(*desc));
    /* The descriptor must be in memory before the doorbell reaches the engine. */
    atomic_thread_fence(memory_order_seq_cst);
    q->sq_tail = (slot + 1u) & q->sq_mask;
    wr32(q->dev, Q_OFF(q->index, SQ_TAIL), q->sq_tail);
    return (int)slot;
}

/* The slot at the consumer index holds no record of this pass although CQ_TAIL has passed it:
 * its record write failed (programming guide, "Failed completion record"). The slot is written
 * with this pass's phase and zeros elsewhere, so that it reads as old on the next pass until
 * the engine writes that pass's record there, and *out names the descriptor where
 * CPL_FAIL_IDX does. The caller gives the slot back afterwards. */
static void cpl_lost(const hce_queue_t *q, uint32_t slot, hce_cpl_t *out)
{
    uint32_t qerr = rd32(q->dev, Q_OFF(q->index, QERR));
    uint32_t fail_idx = rd32(q->dev, Q_OFF(q->index, CPL_FAIL_IDX));
    hce_cpl_t mark;

    memset(&mark, 0, sizeof(mark));
    mark.phase = q->cq_phase;
    ring_wr(q->dev, q->cq != NULL ? (void *)&q->cq[slot] : NULL,
            q->cq_bus + (uint64_t)slot * sizeof(hce_cpl_t), &mark, (uint32_t)sizeof(mark));
    /* The slot must hold its phase before CQ_HEAD gives it back to the engine. */
    atomic_thread_fence(memory_order_seq_cst);
    *out = mark;
    out->status = HCE_ST_NO_RECORD;
    out->queue = (uint8_t)q->index;
    out->sq_index = HCE_SQ_INDEX_UNKNOWN;
    if ((qerr & HCE_REGS__QUEUE_T__QERR__CPL_FAIL_bm) != 0u &&
        field(fail_idx, HCE_REGS__QUEUE_T__CPL_FAIL_IDX__SLOT_bm,
              HCE_REGS__QUEUE_T__CPL_FAIL_IDX__SLOT_bp) == slot) {
        out->sq_index = (uint16_t)field(fail_idx, HCE_REGS__QUEUE_T__CPL_FAIL_IDX__SQ_INDEX_bm,
                                        HCE_REGS__QUEUE_T__CPL_FAIL_IDX__SQ_INDEX_bp);
    }
}

int hce_cpl_poll(hce_queue_t *q, hce_cpl_t *out)
{
    uint32_t tail = rd32(q->dev, Q_OFF(q->index, CQ_TAIL)) & q->cq_mask;
    uint32_t slot = q->cq_head;
    int rc = 1;

    if (tail == slot) {
        return 0;
    }
    /* CQ_TAIL advances only after the record's write response: read the record after it. */
    atomic_thread_fence(memory_order_seq_cst);
    ring_rd(q->dev, q->cq != NULL ? (const void *)&q->cq[slot] : NULL,
            q->cq_bus + (uint64_t)slot * sizeof(hce_cpl_t), out, (uint32_t)sizeof(*out));
    if ((out->phase & 1u) != q->cq_phase) {
        cpl_lost(q, slot, out);
        rc = HCE_CPL_FAILED;
    }
    q->cq_head = (slot + 1u) & q->cq_mask;
    if (q->cq_head == 0u) {
        q->cq_phase ^= 1u;
    }
    wr32(q->dev, Q_OFF(q->index, CQ_HEAD), q->cq_head);
    return rc;
}

bool hce_queue_halted(const hce_queue_t *q, uint8_t *last_err)
{
    uint32_t status = rd32(q->dev, Q_OFF(q->index, QSTATUS));

    if (last_err != NULL) {
        *last_err = (uint8_t)field(status, HCE_REGS__QUEUE_T__QSTATUS__LAST_ERR_bm,
                                   HCE_REGS__QUEUE_T__QSTATUS__LAST_ERR_bp);
    }
    return (status & HCE_REGS__QUEUE_T__QSTATUS__HALTED_bm) != 0u;
}

uint32_t hce_queue_restart(hce_queue_t *q)
{
    uint32_t ctrl = rd32(q->dev, Q_OFF(q->index, CTRL));

    wr32(q->dev, Q_OFF(q->index, CTRL), ctrl | HCE_REGS__QUEUE_T__CTRL__RESTART_bm);
    return rd32(q->dev, Q_OFF(q->index, SQ_HEAD)) & q->sq_mask;
}

uint32_t hce_irq_ack(hce_dev_t *dev)
{
    uint32_t status = rd32(dev, GLB_OFF(IRQ_STATUS));

    wr32(dev, GLB_OFF(IRQ_STATUS), status);
    return status;
}

/* ---- Descriptor builders ------------------------------------------------------------------ */

static void put16(uint8_t *p, uint16_t v)
{
    p[0] = (uint8_t)v;
    p[1] = (uint8_t)(v >> 8);
}

static void put32(uint8_t *p, uint32_t v)
{
    put16(p, (uint16_t)v);
    put16(p + 2, (uint16_t)(v >> 16));
}

static void put64(uint8_t *p, uint64_t v)
{
    put32(p, (uint32_t)v);
    put32(p + 4, (uint32_t)(v >> 32));
}

/* Byte offsets inside spec[] (descriptor bytes 32..63). */
#define SPEC_CUST_ADDR 0u   /* cSHAKE, KMAC: bytes 32..39 */
#define SPEC_N_LEN     8u   /* bytes 40..41 */
#define SPEC_S_LEN     10u  /* bytes 42..43 */
#define SPEC_TMPL_ADDR 0u   /* chain, tree: bytes 32..39 */
#define SPEC_SPILL     8u   /* tree: bytes 40..47 */
#define SPEC_IDX_VAL   16u  /* bytes 48..51: chain index value, tree index base */
#define SPEC_COUNT     20u  /* bytes 52..53: chain start counter, tree leaf count */
#define SPEC_SPILL_LEN 22u  /* tree: bytes 54..55 */
#define SPEC_TMPL_LEN  24u  /* byte 56 */
#define SPEC_N_BYTES   25u  /* byte 57 */
#define SPEC_OFF_A     26u  /* byte 58: chain cv_off, tree left_off */
#define SPEC_OFF_B     27u  /* byte 59: chain step_count, tree right_off */
#define SPEC_CTR_OFF   28u  /* byte 60: chain ctr_off, tree hgt_off */
#define SPEC_IDX_OFF   29u  /* byte 61 */
#define SPEC_WIDTHS    30u  /* byte 62: idx_bytes in bits 6:4, counter/height bytes in 2:0 */
#define SPEC_CTL       31u  /* byte 63: pre_src 1:0, xmss 2, hgt_child 3 */

static uint8_t seq_widths(uint8_t ctr_bytes, uint8_t idx_bytes)
{
    return (uint8_t)(((idx_bytes & 7u) << 4) | (ctr_bytes & 7u));
}

static uint8_t seq_ctl(uint8_t pre_src, bool xmss, bool hgt_child)
{
    return (uint8_t)((pre_src & 3u) | (xmss ? 4u : 0u) | (hgt_child ? 8u : 0u));
}

void hce_desc_hash(hce_desc_t *d, uint8_t mode, uint64_t src, uint32_t src_len,
                   uint64_t dst, uint32_t out_len, uint16_t tag)
{
    memset(d, 0, sizeof(*d));
    d->opcode   = HCE_OP_HASH;
    d->mode     = mode;
    d->tag      = tag;
    d->src_addr = src;
    d->src_len  = src_len;
    d->out_len  = out_len;
    d->dst_addr = dst;
}

void hce_desc_cust(hce_desc_t *d, uint64_t cust_addr, uint16_t n_len, uint16_t s_len)
{
    put64(&d->spec[SPEC_CUST_ADDR], cust_addr);
    put16(&d->spec[SPEC_N_LEN], n_len);
    put16(&d->spec[SPEC_S_LEN], s_len);
}

void hce_desc_mac(hce_desc_t *d, uint8_t mode, unsigned key_slot, uint64_t src,
                  uint32_t src_len, uint64_t dst, uint32_t out_len, uint16_t tag)
{
    hce_desc_hash(d, mode, src, src_len, dst, out_len, tag);
    d->opcode   = HCE_OP_MAC;
    d->key_slot = (uint8_t)key_slot;
}

void hce_desc_chain(hce_desc_t *d, uint8_t mode, const hce_chain_t *c, uint64_t cv_src,
                    uint64_t dst, unsigned ctx_slot, uint16_t tag)
{
    hce_desc_hash(d, mode, cv_src, c->n_bytes, dst, c->n_bytes, tag);
    d->opcode   = HCE_OP_CHAIN;
    d->ctx_slot = (uint8_t)ctx_slot;
    put64(&d->spec[SPEC_TMPL_ADDR], c->tmpl_addr);
    put32(&d->spec[SPEC_IDX_VAL], c->cidx_val);
    put16(&d->spec[SPEC_COUNT], c->start_ctr);
    d->spec[SPEC_TMPL_LEN] = c->tmpl_len;
    d->spec[SPEC_N_BYTES]  = c->n_bytes;
    d->spec[SPEC_OFF_A]    = c->cv_off;
    d->spec[SPEC_OFF_B]    = c->step_count;
    d->spec[SPEC_CTR_OFF]  = c->ctr_off;
    d->spec[SPEC_IDX_OFF]  = c->cidx_off;
    d->spec[SPEC_WIDTHS]   = seq_widths(c->ctr_bytes, c->idx_bytes);
    d->spec[SPEC_CTL]      = seq_ctl(c->pre_src, c->xmss, false);
}

void hce_desc_tree(hce_desc_t *d, uint8_t mode, const hce_tree_t *t, uint64_t leaves,
                   uint64_t dst, unsigned ctx_slot, uint16_t tag)
{
    hce_desc_hash(d, mode, leaves, (uint32_t)t->leaf_count * t->n_bytes, dst, t->n_bytes, tag);
    d->opcode   = HCE_OP_TREE;
    d->ctx_slot = (uint8_t)ctx_slot;
    put64(&d->spec[SPEC_TMPL_ADDR], t->tmpl_addr);
    put64(&d->spec[SPEC_SPILL], t->spill_addr);
    put32(&d->spec[SPEC_IDX_VAL], t->idx_base);
    put16(&d->spec[SPEC_COUNT], t->leaf_count);
    put16(&d->spec[SPEC_SPILL_LEN], t->spill_len);
    d->spec[SPEC_TMPL_LEN] = t->tmpl_len;
    d->spec[SPEC_N_BYTES]  = t->n_bytes;
    d->spec[SPEC_OFF_A]    = t->left_off;
    d->spec[SPEC_OFF_B]    = t->right_off;
    d->spec[SPEC_CTR_OFF]  = t->hgt_off;
    d->spec[SPEC_IDX_OFF]  = t->idx_off;
    d->spec[SPEC_WIDTHS]   = seq_widths(t->hgt_bytes, t->idx_bytes);
    d->spec[SPEC_CTL]      = seq_ctl(t->pre_src, t->xmss, t->hgt_child);
}

void hce_desc_ctx(hce_desc_t *d, uint8_t opcode, uint8_t mode, unsigned ctx_slot,
                  unsigned key_slot, uint64_t src, uint32_t src_len, uint64_t dst,
                  uint32_t out_len, uint16_t tag)
{
    hce_desc_hash(d, mode, src, src_len, dst, out_len, tag);
    d->opcode   = opcode;
    d->ctx_slot = (uint8_t)ctx_slot;
    d->key_slot = (uint8_t)key_slot;
}

/* ---- Key store CSR path ------------------------------------------------------------------- */

static int key_command(hce_dev_t *dev, unsigned op, unsigned slot, unsigned poll_limit)
{
    uint32_t status;
    unsigned polls = 0u;

    wr32(dev, GLB_OFF(KEY_CMD),
         ((op << HCE_REGS__KEY_CMD__OP_bp) & HCE_REGS__KEY_CMD__OP_bm) |
         ((slot << HCE_REGS__KEY_CMD__SLOT_bp) & HCE_REGS__KEY_CMD__SLOT_bm));
    do {
        status = rd32(dev, GLB_OFF(KEY_STATUS));
        if (++polls > poll_limit) {
            return HCE_ERR_BUSY;
        }
    } while ((status & HCE_REGS__KEY_STATUS__BUSY_bm) != 0u);
    wr32(dev, GLB_OFF(KEY_STATUS), KEY_STATUS_DONE_REFUSED);
    if ((status & HCE_REGS__KEY_STATUS__REFUSED_bm) != 0u) {
        return (int)field(status, HCE_REGS__KEY_STATUS__REASON_bm,
                          HCE_REGS__KEY_STATUS__REASON_bp);
    }
    return HCE_KEY_REF_NONE;
}

int hce_key_load(hce_dev_t *dev, unsigned slot, const uint8_t *key, unsigned len,
                 uint32_t policy, bool lock, unsigned poll_limit)
{
    if (len > HCE_KEY_MAX_BYTES) {
        return HCE_ERR_ARG;
    }
    /* One word per register; the bytes at and above the length are written as zero. */
    for (unsigned w = 0u; w < KEY_DATA_WORDS; w++) {
        uint32_t word = 0u;
        for (unsigned b = 0u; b < 4u; b++) {
            unsigned i = 4u * w + b;
            if (i < len) {
                word |= (uint32_t)key[i] << (8u * b);
            }
        }
        wr32(dev, GLB_OFF(KEY_DATA) + 4u * w, word);
    }
    wr32(dev, GLB_OFF(KEY_LEN), len);
    wr32(dev, GLB_OFF(KEY_POLICY), policy);
    return key_command(dev, lock ? HCE_KEY_OP_LOAD_LOCK : HCE_KEY_OP_LOAD, slot, poll_limit);
}

int hce_key_zeroize(hce_dev_t *dev, unsigned slot, unsigned poll_limit)
{
    return key_command(dev, HCE_KEY_OP_ZEROIZE, slot, poll_limit);
}

int hce_key_lock(hce_dev_t *dev, unsigned slot, unsigned poll_limit)
{
    return key_command(dev, HCE_KEY_OP_LOCK, slot, poll_limit);
}

uint32_t hce_key_slots_valid(hce_dev_t *dev)
{
    return rd32(dev, GLB_OFF(KEY_SLOT_VALID));
}

uint32_t hce_key_slots_locked(hce_dev_t *dev)
{
    return rd32(dev, GLB_OFF(KEY_SLOT_LOCKED));
}
