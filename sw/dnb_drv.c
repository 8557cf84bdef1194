/*
 * dnb_drv.c: a small driver for the Danube-D2D link controller (see dnb_drv.h).
 */
#include "dnb_drv.h"
#include "dnb_regs.h"

int dnb_probe(const dnb_dev_t *dev) {
  return dev->read32(dev->ctx, DNB_ID) == DNB_ID_VALUE ? 0 : -1;
}

int dnb_wait_link_up(const dnb_dev_t *dev, uint32_t max_polls) {
  for (uint32_t i = 0; i < max_polls; i++) {
    if (dev->read32(dev->ctx, DNB_STATUS) & DNB_STATUS_LINK_UP) {
      return 0;
    }
  }
  return -1;
}

void dnb_retrain(const dnb_dev_t *dev) {
  dev->write32(dev->ctx, DNB_CMD, DNB_CMD_RETRAIN);
}

static int dnb_remote_wait(const dnb_dev_t *dev, uint32_t max_polls) {
  for (uint32_t i = 0; i < max_polls; i++) {
    uint32_t st = dev->read32(dev->ctx, DNB_RR_STATUS);
    if (!(st & DNB_RR_STATUS_BUSY) && (st & DNB_RR_STATUS_DONE)) {
      return (st & DNB_RR_STATUS_ERR) ? -1 : 0;
    }
  }
  return -1;
}

int dnb_remote_read(const dnb_dev_t *dev, uint16_t offset, uint32_t *value, uint32_t max_polls) {
  dev->write32(dev->ctx, DNB_RR_ADDR, offset);
  dev->write32(dev->ctx, DNB_RR_CMD, DNB_RR_CMD_READ);
  if (dnb_remote_wait(dev, max_polls) != 0) {
    return -1;
  }
  *value = dev->read32(dev->ctx, DNB_RR_RDATA);
  return 0;
}

int dnb_remote_write(const dnb_dev_t *dev, uint16_t offset, uint32_t value, uint32_t max_polls) {
  dev->write32(dev->ctx, DNB_RR_ADDR, offset);
  dev->write32(dev->ctx, DNB_RR_WDATA, value);
  dev->write32(dev->ctx, DNB_RR_CMD, DNB_RR_CMD_WRITE);
  return dnb_remote_wait(dev, max_polls);
}

uint32_t dnb_irq_ack(const dnb_dev_t *dev) {
  uint32_t pending = dev->read32(dev->ctx, DNB_INT_STATUS);
  dev->write32(dev->ctx, DNB_INT_STATUS, pending);
  return pending;
}
