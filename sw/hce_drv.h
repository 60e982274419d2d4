/*
 * Abacus-HCE driver: queue set-up, descriptor submission, completion polling, restart.
 *
 * Register offsets and fields come from the generated register header (hce_regs.h). Every
 * register access is one aligned 32-bit volatile load or store computed from the block's
 * base address, whatever the packing of the generated structs. Ring memory is supplied by the
 * caller with its bus address; the driver does not allocate. Cache maintenance of the rings,
 * where the platform needs it, is the caller's (the fences below order CPU accesses only).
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
#define HCE_ERR_PHASE (-5) /* completion record phase does not match */

typedef struct {
    volatile uint8_t *base;  /* register block base */
    unsigned          num_queues;
} hce_dev_t;

typedef struct {
    hce_dev_t  *dev;
    unsigned    index;      /* queue number */
    hce_desc_t *sq;         /* submission ring, 1 << sq_log2 entries, 64-byte aligned */
    hce_cpl_t  *cq;         /* completion ring, 1 << cq_log2 entries, 16-byte aligned */
    uint32_t    sq_mask;
    uint32_t    cq_mask;
    uint32_t    sq_tail;    /* software copy of SQ_TAIL */
    uint32_t    cq_head;    /* software copy of CQ_HEAD */
    uint8_t     cq_phase;   /* phase expected at cq_head */
} hce_queue_t;

/* Checks the version and reads the queue count. */
int hce_init(hce_dev_t *dev, volatile void *base);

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

/* Takes the next completion record if one was written: returns 1 with *out filled, 0 if
 * none, HCE_ERR_PHASE if the record's phase bit is not the expected one. */
int hce_cpl_poll(hce_queue_t *q, hce_cpl_t *out);

/* QSTATUS.HALTED of the queue; *last_err receives QSTATUS.LAST_ERR when not NULL. */
bool hce_queue_halted(const hce_queue_t *q, uint8_t *last_err);

/* Restarts a halted queue: fetching resumes at SQ_HEAD (the first descriptor not handed to
 * an engine), so descriptors after the failing one run again in order. Returns SQ_HEAD. */
uint32_t hce_queue_restart(hce_queue_t *q);

/* Reads and clears IRQ_STATUS (write 1 to clear the bits read). */
uint32_t hce_irq_ack(hce_dev_t *dev);

#ifdef __cplusplus
}
#endif

#endif /* HCE_DRV_H */
