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

static uint32_t rd32(const hce_dev_t *dev, size_t off)
{
    return *(volatile const uint32_t *)(const volatile void *)(dev->base + off);
}

static void wr32(const hce_dev_t *dev, size_t off, uint32_t value)
{
    *(volatile uint32_t *)(volatile void *)(dev->base + off) = value;
}

static uint32_t field(uint32_t value, uint32_t mask, unsigned pos)
{
    return (value & mask) >> pos;
}

int hce_init(hce_dev_t *dev, volatile void *base)
{
    uint32_t version;
    uint32_t cfg;

    dev->base = (volatile uint8_t *)base;
    version = rd32(dev, GLB_OFF(VERSION));
    if (field(version, HCE_REGS__VERSION__MAJOR_bm, HCE_REGS__VERSION__MAJOR_bp) !=
        HCE_VERSION_MAJOR) {
        return HCE_ERR_VER;
    }
    cfg = rd32(dev, GLB_OFF(CAP_CONFIG));
    dev->num_queues = field(cfg, HCE_REGS__CAP_CONFIG__QUEUES_bm,
                            HCE_REGS__CAP_CONFIG__QUEUES_bp);
    return HCE_OK;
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
    q->sq_mask  = (1u << sq_log2) - 1u;
    q->cq_mask  = (1u << cq_log2) - 1u;
    q->sq_tail  = 0u;
    q->cq_head  = 0u;
    q->cq_phase = 1u;
    /* Phase 0 everywhere: no stale record of an earlier pass looks new. */
    memset(cq, 0, sizeof(hce_cpl_t) << cq_log2);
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
    memcpy(&q->sq[slot], desc, sizeof(*desc));
    /* The descriptor must be in memory before the doorbell reaches the engine. */
    atomic_thread_fence(memory_order_seq_cst);
    q->sq_tail = (slot + 1u) & q->sq_mask;
    wr32(q->dev, Q_OFF(q->index, SQ_TAIL), q->sq_tail);
    return (int)slot;
}

int hce_cpl_poll(hce_queue_t *q, hce_cpl_t *out)
{
    uint32_t tail = rd32(q->dev, Q_OFF(q->index, CQ_TAIL)) & q->cq_mask;

    if (tail == q->cq_head) {
        return 0;
    }
    /* CQ_TAIL advances only after the record's write response: read the record after it. */
    atomic_thread_fence(memory_order_seq_cst);
    memcpy(out, (const void *)&q->cq[q->cq_head], sizeof(*out));
    if ((out->phase & 1u) != q->cq_phase) {
        return HCE_ERR_PHASE;
    }
    q->cq_head = (q->cq_head + 1u) & q->cq_mask;
    if (q->cq_head == 0u) {
        q->cq_phase ^= 1u;
    }
    wr32(q->dev, Q_OFF(q->index, CQ_HEAD), q->cq_head);
    return 1;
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
