/*
 * dnb_drv.h: a small driver for the Danube-D2D link controller. The caller provides 32-bit
 * register access functions for the block's APB window. Register names and fields come from
 * dnb_regs.h, generated from rtl/regs/dnb_regs.rdl.
 */
#ifndef DNB_DRV_H
#define DNB_DRV_H

#include <stdint.h>

typedef struct {
  uint32_t (*read32)(void *ctx, uint32_t offset);
  void (*write32)(void *ctx, uint32_t offset, uint32_t value);
  void *ctx;
} dnb_dev_t;

/* Returns 0 if the block answers with its ID, -1 otherwise. */
int dnb_probe(const dnb_dev_t *dev);
/* Polls STATUS until the link is up with the LSM and the LTSM in ACTIVE, for at most max_polls
 * reads; 0 then, -1 else. After dnb_retrain() it returns once the retrain has ended. */
int dnb_wait_link_up(const dnb_dev_t *dev, uint32_t max_polls);
/* Bring-up as the integration section gives it: probe, clear stale interrupts and the error
 * log, enable the interrupts in irq_mask, start training (CTRL.LINK_EN) and wait for the
 * link. 0 on link up, -1 else. */
int dnb_bring_up(const dnb_dev_t *dev, uint32_t irq_mask, uint32_t max_polls);
/* Requests a retrain and waits, for at most max_polls reads of CNT_RETRAIN, until the LTSM has
 * entered RETRAIN; 0 then, -1 else. dnb_wait_link_up() then waits for the retrain's end. */
int dnb_retrain(const dnb_dev_t *dev, uint32_t max_polls);
/* Requests L1 (l2 = 0) or L2 (l2 = 1) and polls STATUS until the LSM state reads L1 or L2, for
 * at most max_polls reads. 0 on entry, -1 else (a refused entry, ERR_PM_NAK, stays in ACTIVE
 * and so ends at the bound). In L1 STATUS.LINK_UP stays set; L2 takes the link down. */
int dnb_pm_enter(const dnb_dev_t *dev, int l2, uint32_t max_polls);
/* Requests the exit from L1 or L2 (CMD.PM_EXIT) and waits as dnb_wait_link_up() does, so it
 * returns 0 only once the LSM is back in ACTIVE; -1 after max_polls reads. */
int dnb_pm_exit(const dnb_dev_t *dev, uint32_t max_polls);
/* Reads a register of the partner die over the sideband; 0 on success, -1 on error/timeout. */
int dnb_remote_read(const dnb_dev_t *dev, uint16_t offset, uint32_t *value, uint32_t max_polls);
/* Writes a register of the partner die over the sideband; 0 on success, -1 on error/timeout. */
int dnb_remote_write(const dnb_dev_t *dev, uint16_t offset, uint32_t value, uint32_t max_polls);
/* Reads and clears the pending interrupts; returns the bits that were set. */
uint32_t dnb_irq_ack(const dnb_dev_t *dev);

#endif /* DNB_DRV_H */
