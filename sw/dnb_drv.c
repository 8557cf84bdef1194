/*
 * dnb_drv.c: a small driver for the Danube-D2D link controller (see dnb_drv.h).
 */
#include <stddef.h>

#include "dnb_drv.h"
#include "dnb_regs.h"

#define DNB_OFF(reg) ((uint32_t)offsetof(dnb_regs_t, reg))
#define DNB_LINK_UP DNB_REGS__STATUS__LINK_UP_bm
#define DNB_RR_BUSY DNB_REGS__RR_STATUS__BUSY_bm
#define DNB_RR_DONE DNB_REGS__RR_STATUS__DONE_bm
#define DNB_RR_ERR DNB_REGS__RR_STATUS__ERR_bm
#define DNB_RR_CMD_ERR DNB_REGS__RR_STATUS__CMD_ERR_bm

static uint32_t rd(const dnb_dev_t *dev, uint32_t offset) {
  return dev->read32(dev->ctx, offset);
}

static void wr(const dnb_dev_t *dev, uint32_t offset, uint32_t value) {
  dev->write32(dev->ctx, offset, value);
}

int dnb_probe(const dnb_dev_t *dev) {
  return rd(dev, DNB_OFF(ID)) == DNB_REGS__ID__VALUE_reset ? 0 : -1;
}

/*
 * STATUS state fields, in the encodings of dnb_pkg (lsm_state_e, ltsm_state_e). The register
 * header gives the fields' positions only.
 */
#define DNB_LSM_ACTIVE 2u
#define DNB_LSM_L1 3u
#define DNB_LSM_L2 4u
#define DNB_LTSM_ACTIVE 14u

static uint32_t lsm_state(uint32_t status) {
  return (status & DNB_REGS__STATUS__LSM_STATE_bm) >> DNB_REGS__STATUS__LSM_STATE_bp;
}

static uint32_t ltsm_state(uint32_t status) {
  return (status & DNB_REGS__STATUS__LTSM_STATE_bm) >> DNB_REGS__STATUS__LTSM_STATE_bp;
}

/* Link up with both state machines in ACTIVE: STATUS.LINK_UP alone also reads set in L1 and
 * through a retrain of a CRC format. */
static int link_active(uint32_t status) {
  return (status & DNB_LINK_UP) != 0 && lsm_state(status) == DNB_LSM_ACTIVE &&
         ltsm_state(status) == DNB_LTSM_ACTIVE;
}

int dnb_wait_link_up(const dnb_dev_t *dev, uint32_t max_polls) {
  for (uint32_t i = 0; i < max_polls; i++) {
    if (link_active(rd(dev, DNB_OFF(STATUS)))) {
      return 0;
    }
  }
  return -1;
}

int dnb_bring_up(const dnb_dev_t *dev, uint32_t irq_mask, uint32_t max_polls) {
  if (dnb_probe(dev) != 0) {
    return -1;
  }
  wr(dev, DNB_OFF(INT_STATUS), 0xFFFFFFFFu);
  wr(dev, DNB_OFF(ERR_CLR), DNB_REGS__ERR_CLR__CLEAR_bm);
  wr(dev, DNB_OFF(INT_ENABLE), irq_mask);
  wr(dev, DNB_OFF(CTRL), rd(dev, DNB_OFF(CTRL)) | DNB_REGS__CTRL__LINK_EN_bm);
  return dnb_wait_link_up(dev, max_polls);
}

/*
 * The retrain has started once CNT_RETRAIN (LTSM entries to RETRAIN) has moved past the value
 * read before the command; from then on the LTSM is out of ACTIVE until the retrain ends, so a
 * dnb_wait_link_up() that follows waits for its end. Polling STATUS alone could read it before
 * the LTSM has left ACTIVE. A CNT_CLR written meanwhile also moves the count.
 */
int dnb_retrain(const dnb_dev_t *dev, uint32_t max_polls) {
  uint32_t before = rd(dev, DNB_OFF(CNT_RETRAIN));
  wr(dev, DNB_OFF(CMD), DNB_REGS__CMD__RETRAIN_bm);
  for (uint32_t i = 0; i < max_polls; i++) {
    if (rd(dev, DNB_OFF(CNT_RETRAIN)) != before) {
      return 0;
    }
  }
  return -1;
}

int dnb_pm_enter(const dnb_dev_t *dev, int l2, uint32_t max_polls) {
  uint32_t want = l2 ? DNB_LSM_L2 : DNB_LSM_L1;
  wr(dev, DNB_OFF(CMD), l2 ? DNB_REGS__CMD__PM_L2_bm : DNB_REGS__CMD__PM_L1_bm);
  for (uint32_t i = 0; i < max_polls; i++) {
    if (lsm_state(rd(dev, DNB_OFF(STATUS))) == want) {
      return 0;
    }
  }
  return -1;
}

/* The LSM reads L1 or L2 until the exit has happened, so waiting for ACTIVE with the link up
 * cannot end early; an L2 exit comes back through a full bring-up (CMD.PM_EXIT on either die). */
int dnb_pm_exit(const dnb_dev_t *dev, uint32_t max_polls) {
  wr(dev, DNB_OFF(CMD), DNB_REGS__CMD__PM_EXIT_bm);
  return dnb_wait_link_up(dev, max_polls);
}

/* Waits until the remote agent can take a command. */
static int dnb_remote_idle(const dnb_dev_t *dev, uint32_t max_polls) {
  for (uint32_t i = 0; i < max_polls; i++) {
    if (!(rd(dev, DNB_OFF(RR_STATUS)) & DNB_RR_BUSY)) {
      return 0;
    }
  }
  return -1;
}

/*
 * Starts one access and waits for its own result: the agent must be idle first (a command
 * written while it is busy is refused with RR_STATUS.CMD_ERR), and an accepted command clears
 * DONE, so the DONE seen afterwards is this access's.
 */
static int dnb_remote_run(const dnb_dev_t *dev, uint32_t cmd, uint32_t max_polls) {
  if (dnb_remote_idle(dev, max_polls) != 0) {
    return -1;
  }
  wr(dev, DNB_OFF(RR_CMD), cmd);
  for (uint32_t i = 0; i < max_polls; i++) {
    uint32_t st = rd(dev, DNB_OFF(RR_STATUS));
    if (st & DNB_RR_CMD_ERR) {
      return -1;
    }
    if (!(st & DNB_RR_BUSY) && (st & DNB_RR_DONE)) {
      return (st & DNB_RR_ERR) ? -1 : 0;
    }
  }
  return -1;
}

int dnb_remote_read(const dnb_dev_t *dev, uint16_t offset, uint32_t *value, uint32_t max_polls) {
  if (dnb_remote_idle(dev, max_polls) != 0) {
    return -1;
  }
  wr(dev, DNB_OFF(RR_ADDR), offset);
  if (dnb_remote_run(dev, DNB_REGS__RR_CMD__READ_bm, max_polls) != 0) {
    return -1;
  }
  *value = rd(dev, DNB_OFF(RR_RDATA));
  return 0;
}

int dnb_remote_write(const dnb_dev_t *dev, uint16_t offset, uint32_t value, uint32_t max_polls) {
  if (dnb_remote_idle(dev, max_polls) != 0) {
    return -1;
  }
  wr(dev, DNB_OFF(RR_ADDR), offset);
  wr(dev, DNB_OFF(RR_WDATA), value);
  return dnb_remote_run(dev, DNB_REGS__RR_CMD__WRITE_bm, max_polls);
}

uint32_t dnb_irq_ack(const dnb_dev_t *dev) {
  uint32_t pending = rd(dev, DNB_OFF(INT_STATUS));
  wr(dev, DNB_OFF(INT_STATUS), pending);
  return pending;
}
