/* Spreadwing-BDM firmware calls */

#ifndef SW_BDM_FW_H
#define SW_BDM_FW_H

#include <stdint.h>

#include "sw_bdm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* open_at of a window that stays open until cancelled */
#define SW_BDM_FREE_RUN 0xFFFFFFFFFFFFFFFFull
#define SW_BDM_OPEN_AT_MAX 0x0000FFFFFFFFFFFFull

#define SW_BDM_ERR_ARG (-1)

/*
 * The calls below do not touch the bus themselves. Each one fills a batch with the accesses it
 * needs, and the caller performs them in order, storing every read's data back in its entry. We
 * keep the bus out of this layer so that the same code runs on the station processor and under
 * the testbench, whose bus model needs simulation time.
 */
#define SW_BDM_BATCH_SIZE (2u * SW_BDM_CHANNELS_MAX + 8u)

typedef struct {
  uint32_t address;
  uint32_t data;
  uint32_t write;
} sw_bdm_access_t;

typedef struct {
  sw_bdm_access_t access[SW_BDM_BATCH_SIZE];
  uint32_t count;
} sw_bdm_batch_t;

/* Channel setup, every call starting a new batch */
int sw_chan_cfg(sw_bdm_batch_t *batch, uint32_t ch, uint32_t sym_rate, uint32_t uw, double acq_range,
                uint32_t enable);
int sw_threshold(sw_bdm_batch_t *batch, uint32_t ch, uint32_t threshold);
int sw_window(sw_bdm_batch_t *batch, uint32_t ch, uint64_t open_at, uint32_t len_sym);
int sw_window_cancel(sw_bdm_batch_t *batch, uint32_t ch);

/* Interrupt */
int sw_irq_enable(sw_bdm_batch_t *batch, uint32_t mask);
int sw_irq_clear(sw_bdm_batch_t *batch, uint32_t mask);

/* 48-bit values, channel ch of sw_pps_latch at index 2 ch */
int sw_pps_latch(sw_bdm_batch_t *batch, uint32_t channels);
int sw_read48(sw_bdm_batch_t *batch, uint32_t ch, uint32_t low_offset);
uint64_t sw_value48(const sw_bdm_batch_t *batch, uint32_t index);

/* Register map, reset_mask being the bits whose reset value is the same in every build */
#define SW_BDM_ACCESS_RO 0u
#define SW_BDM_ACCESS_RW 1u
#define SW_BDM_ACCESS_W1C 2u
#define SW_BDM_ACCESS_WO 3u

typedef struct {
  const char *name;
  uint32_t offset;
  uint32_t per_channel;
  uint32_t access;
  uint32_t reset;
  uint32_t reset_mask;
  uint32_t writable;
} sw_bdm_reg_info_t;

uint32_t sw_reg_count(void);
const sw_bdm_reg_info_t *sw_reg_info(uint32_t index);
int sw_reg_find(const char *name);
uint32_t sw_reg_address(uint32_t ch, uint32_t offset);

/* BUILD fields */
uint32_t sw_build_channels(uint32_t build);
uint32_t sw_build_depth(uint32_t build);
uint32_t sw_build_version(uint32_t build);

#ifdef __cplusplus
}
#endif

#endif
