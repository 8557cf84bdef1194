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
/* Polls STATUS until the link is up or max_polls reads have passed; 0 on link up, -1 else. */
int dnb_wait_link_up(const dnb_dev_t *dev, uint32_t max_polls);
/* Bring-up as the integration section gives it: probe, clear stale interrupts and the error
 * log, enable the interrupts in irq_mask, start training (CTRL.LINK_EN) and wait for the
 * link. 0 on link up, -1 else. */
int dnb_bring_up(const dnb_dev_t *dev, uint32_t irq_mask, uint32_t max_polls);
/* Requests a retrain. */
void dnb_retrain(const dnb_dev_t *dev);
/* Requests L1 (l2 = 0) or L2 (l2 = 1); waits until STATUS shows the link down. 0 or -1. */
int dnb_pm_enter(const dnb_dev_t *dev, int l2, uint32_t max_polls);
/* Leaves L1 and waits for the link. 0 or -1. */
int dnb_pm_exit(const dnb_dev_t *dev, uint32_t max_polls);
/* Reads a register of the partner die over the sideband; 0 on success, -1 on error/timeout. */
int dnb_remote_read(const dnb_dev_t *dev, uint16_t offset, uint32_t *value, uint32_t max_polls);
/* Writes a register of the partner die over the sideband; 0 on success, -1 on error/timeout. */
int dnb_remote_write(const dnb_dev_t *dev, uint16_t offset, uint32_t value, uint32_t max_polls);
/* Reads and clears the pending interrupts; returns the bits that were set. */
uint32_t dnb_irq_ack(const dnb_dev_t *dev);

#endif /* DNB_DRV_H */
