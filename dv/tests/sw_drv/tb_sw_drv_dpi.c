/*
 * tb_sw_drv_dpi.c: DPI-C glue of tb_sw_drv. The driver's register callbacks call the bench's
 * exported register model (dnb_tb_read32, dnb_tb_write32); each driver call the bench tests is
 * imported as a function of its own.
 */
#include <stdint.h>

#include "../../../sw/dnb_drv.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Exported by tb_sw_drv. */
extern int dnb_tb_read32(int offset);
extern void dnb_tb_write32(int offset, int value);

int dnb_tb_probe(void);
int dnb_tb_bring_up(int irq_mask, int max_polls);
int dnb_tb_wait_link_up(int max_polls);
int dnb_tb_retrain(int max_polls);
int dnb_tb_pm_enter(int l2, int max_polls);
int dnb_tb_pm_exit(int max_polls);

#ifdef __cplusplus
}
#endif

static uint32_t tb_read32(void *ctx, uint32_t offset) {
  (void)ctx;
  return (uint32_t)dnb_tb_read32((int)offset);
}

static void tb_write32(void *ctx, uint32_t offset, uint32_t value) {
  (void)ctx;
  dnb_tb_write32((int)offset, (int)value);
}

static const dnb_dev_t tb_dev = {tb_read32, tb_write32, 0};

int dnb_tb_probe(void) { return dnb_probe(&tb_dev); }

int dnb_tb_bring_up(int irq_mask, int max_polls) {
  return dnb_bring_up(&tb_dev, (uint32_t)irq_mask, (uint32_t)max_polls);
}

int dnb_tb_wait_link_up(int max_polls) { return dnb_wait_link_up(&tb_dev, (uint32_t)max_polls); }

int dnb_tb_retrain(int max_polls) { return dnb_retrain(&tb_dev, (uint32_t)max_polls); }

int dnb_tb_pm_enter(int l2, int max_polls) {
  return dnb_pm_enter(&tb_dev, l2, (uint32_t)max_polls);
}

int dnb_tb_pm_exit(int max_polls) { return dnb_pm_exit(&tb_dev, (uint32_t)max_polls); }
