/* Spreadwing-BDM firmware calls */

#include "sw_bdm_fw.h"

#include <string.h>

/* Register map */

#define ALL_BITS 0xFFFFFFFFu

static const sw_bdm_reg_info_t registers[] = {
    {"ID", SW_BDM_ID, 0u, SW_BDM_ACCESS_RO, SW_BDM_ID_VALUE, ALL_BITS, 0u},
    {"BUILD", SW_BDM_BUILD, 0u, SW_BDM_ACCESS_RO, SW_BDM_VERSION << SW_BDM_BUILD_VERSION_SHIFT,
     SW_BDM_BUILD_VERSION_MASK | ~(SW_BDM_BUILD_CHANNELS_MASK | SW_BDM_BUILD_MAX_DEPTH_MASK), 0u},
    {"IRQ_STATUS", SW_BDM_IRQ_STATUS, 0u, SW_BDM_ACCESS_W1C, 0u, ALL_BITS, 0u},
    {"IRQ_ENABLE", SW_BDM_IRQ_ENABLE, 0u, SW_BDM_ACCESS_RW, 0u, ALL_BITS, SW_BDM_IRQ_ALL},
    {"PPS_COUNT", SW_BDM_PPS_COUNT, 0u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"STRAY_COUNT", SW_BDM_STRAY_COUNT, 0u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_CFG", SW_BDM_CH_CFG, 1u, SW_BDM_ACCESS_RW, 0u, ALL_BITS,
     SW_BDM_CFG_ENABLE | SW_BDM_CFG_UW_SELECT_MASK | SW_BDM_CFG_ACQ_RANGE_MASK},
    {"CH_SYM_RATE", SW_BDM_CH_SYM_RATE, 1u, SW_BDM_ACCESS_RW, 0u, ALL_BITS, ALL_BITS},
    {"CH_THRESHOLD", SW_BDM_CH_THRESHOLD, 1u, SW_BDM_ACCESS_RW, 0u, ALL_BITS, SW_BDM_THRESHOLD_MASK},
    {"CH_STATUS", SW_BDM_CH_STATUS, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_WIN_OPEN_LO", SW_BDM_CH_WIN_OPEN_LO, 1u, SW_BDM_ACCESS_RW, 0u, ALL_BITS, ALL_BITS},
    {"CH_WIN_OPEN_HI", SW_BDM_CH_WIN_OPEN_HI, 1u, SW_BDM_ACCESS_RW, 0u, ALL_BITS,
     SW_BDM_WIN_OPEN_HI_MASK | SW_BDM_WIN_FREE_RUN},
    {"CH_WIN_LEN", SW_BDM_CH_WIN_LEN, 1u, SW_BDM_ACCESS_RW, 0u, ALL_BITS, ALL_BITS},
    {"CH_WIN_CMD", SW_BDM_CH_WIN_CMD, 1u, SW_BDM_ACCESS_WO, 0u, ALL_BITS, 0u},
    {"CH_SAMPLE_COUNT_LO", SW_BDM_CH_SAMPLE_COUNT_LO, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_SAMPLE_COUNT_HI", SW_BDM_CH_SAMPLE_COUNT_HI, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_PPS_LATCH_LO", SW_BDM_CH_PPS_LATCH_LO, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_PPS_LATCH_HI", SW_BDM_CH_PPS_LATCH_HI, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_OK", SW_BDM_CH_OK, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_RS_FAIL", SW_BDM_CH_RS_FAIL, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_HDR_FAIL", SW_BDM_CH_HDR_FAIL, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_TRUNCATED", SW_BDM_CH_TRUNCATED, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_UW_MISS", SW_BDM_CH_UW_MISS, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_PEAK_FAIL", SW_BDM_CH_PEAK_FAIL, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_DROPPED", SW_BDM_CH_DROPPED, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_WIN_DISCARD", SW_BDM_CH_WIN_DISCARD, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
    {"CH_DETECT", SW_BDM_CH_DETECT, 1u, SW_BDM_ACCESS_RO, 0u, ALL_BITS, 0u},
};

uint32_t sw_reg_count(void) {
  return (uint32_t)(sizeof(registers) / sizeof(registers[0]));
}

const sw_bdm_reg_info_t *sw_reg_info(uint32_t index) {
  if (index >= sw_reg_count()) return NULL;
  return &registers[index];
}

int sw_reg_find(const char *name) {
  uint32_t index;
  for (index = 0; index < sw_reg_count(); index++) {
    if (strcmp(registers[index].name, name) == 0) return (int)index;
  }
  return SW_BDM_ERR_ARG;
}

uint32_t sw_reg_address(uint32_t ch, uint32_t offset) {
  return SW_BDM_CH(ch, offset);
}

uint32_t sw_build_channels(uint32_t build) {
  return (build & SW_BDM_BUILD_CHANNELS_MASK) >> SW_BDM_BUILD_CHANNELS_SHIFT;
}

uint32_t sw_build_depth(uint32_t build) {
  return (build & SW_BDM_BUILD_MAX_DEPTH_MASK) >> SW_BDM_BUILD_MAX_DEPTH_SHIFT;
}

uint32_t sw_build_version(uint32_t build) {
  return (build & SW_BDM_BUILD_VERSION_MASK) >> SW_BDM_BUILD_VERSION_SHIFT;
}

/* Batches */

static void start(sw_bdm_batch_t *batch) {
  batch->count = 0;
}

static void add(sw_bdm_batch_t *batch, uint32_t address, uint32_t data, uint32_t write) {
  sw_bdm_access_t *access = &batch->access[batch->count++];
  access->address = address;
  access->data = data;
  access->write = write;
}

static int done(const sw_bdm_batch_t *batch) {
  return (int)batch->count;
}

/* Channel setup */

int sw_chan_cfg(sw_bdm_batch_t *batch, uint32_t ch, uint32_t sym_rate, uint32_t uw, double acq_range,
                uint32_t enable) {
  uint32_t bins;
  uint32_t cfg;

  /* ACQ_RANGE is counted in FFT bins of 1/128 of the symbol rate */
  if (ch >= SW_BDM_CHANNELS_MAX || !(acq_range > 0.0) || acq_range > 1.0) return SW_BDM_ERR_ARG;
  bins = (uint32_t)(acq_range * 128.0 + 0.5);
  if (bins < SW_BDM_CFG_ACQ_RANGE_MIN || bins > SW_BDM_CFG_ACQ_RANGE_MAX) return SW_BDM_ERR_ARG;
  if (uw > (SW_BDM_CFG_UW_SELECT_MASK >> SW_BDM_CFG_UW_SELECT_SHIFT)) return SW_BDM_ERR_ARG;

  cfg = (bins << SW_BDM_CFG_ACQ_RANGE_SHIFT) | (uw << SW_BDM_CFG_UW_SELECT_SHIFT);
  if (enable) cfg |= SW_BDM_CFG_ENABLE;

  start(batch);
  add(batch, SW_BDM_CH(ch, SW_BDM_CH_SYM_RATE), sym_rate, 1u);
  add(batch, SW_BDM_CH(ch, SW_BDM_CH_CFG), cfg, 1u);
  return done(batch);
}

int sw_threshold(sw_bdm_batch_t *batch, uint32_t ch, uint32_t threshold) {
  if (ch >= SW_BDM_CHANNELS_MAX || (threshold & ~SW_BDM_THRESHOLD_MASK) != 0u) return SW_BDM_ERR_ARG;
  start(batch);
  add(batch, SW_BDM_CH(ch, SW_BDM_CH_THRESHOLD), threshold, 1u);
  return done(batch);
}

/* A free-running window only needs FREE_RUN, as the other staging registers are not used */
int sw_window(sw_bdm_batch_t *batch, uint32_t ch, uint64_t open_at, uint32_t len_sym) {
  if (ch >= SW_BDM_CHANNELS_MAX) return SW_BDM_ERR_ARG;
  if (open_at != SW_BDM_FREE_RUN && open_at > SW_BDM_OPEN_AT_MAX) return SW_BDM_ERR_ARG;

  start(batch);
  if (open_at == SW_BDM_FREE_RUN) {
    add(batch, SW_BDM_CH(ch, SW_BDM_CH_WIN_OPEN_HI), SW_BDM_WIN_FREE_RUN, 1u);
  } else {
    add(batch, SW_BDM_CH(ch, SW_BDM_CH_WIN_OPEN_LO), (uint32_t)open_at, 1u);
    add(batch, SW_BDM_CH(ch, SW_BDM_CH_WIN_OPEN_HI), (uint32_t)(open_at >> 32) & SW_BDM_WIN_OPEN_HI_MASK, 1u);
    add(batch, SW_BDM_CH(ch, SW_BDM_CH_WIN_LEN), len_sym, 1u);
  }
  add(batch, SW_BDM_CH(ch, SW_BDM_CH_WIN_CMD), SW_BDM_WIN_CMD_ARM, 1u);
  return done(batch);
}

int sw_window_cancel(sw_bdm_batch_t *batch, uint32_t ch) {
  if (ch >= SW_BDM_CHANNELS_MAX) return SW_BDM_ERR_ARG;
  start(batch);
  add(batch, SW_BDM_CH(ch, SW_BDM_CH_WIN_CMD), SW_BDM_WIN_CMD_CANCEL, 1u);
  return done(batch);
}

/* Interrupt */

int sw_irq_enable(sw_bdm_batch_t *batch, uint32_t mask) {
  if ((mask & ~SW_BDM_IRQ_ALL) != 0u) return SW_BDM_ERR_ARG;
  start(batch);
  add(batch, SW_BDM_IRQ_ENABLE, mask, 1u);
  return done(batch);
}

int sw_irq_clear(sw_bdm_batch_t *batch, uint32_t mask) {
  if ((mask & ~SW_BDM_IRQ_ALL) != 0u) return SW_BDM_ERR_ARG;
  start(batch);
  add(batch, SW_BDM_IRQ_STATUS, mask, 1u);
  return done(batch);
}

/* 48-bit values */

/* Every _HI register returns the one shadow loaded by the last _LO read, so the pair must be
   read back to back with no other _LO read in between */
static int add_read48(sw_bdm_batch_t *batch, uint32_t ch, uint32_t low_offset) {
  uint32_t high_offset;
  if (low_offset == SW_BDM_CH_SAMPLE_COUNT_LO) {
    high_offset = SW_BDM_CH_SAMPLE_COUNT_HI;
  } else if (low_offset == SW_BDM_CH_PPS_LATCH_LO) {
    high_offset = SW_BDM_CH_PPS_LATCH_HI;
  } else {
    return SW_BDM_ERR_ARG;
  }
  add(batch, SW_BDM_CH(ch, low_offset), 0u, 0u);
  add(batch, SW_BDM_CH(ch, high_offset), 0u, 0u);
  return 0;
}

int sw_read48(sw_bdm_batch_t *batch, uint32_t ch, uint32_t low_offset) {
  if (ch >= SW_BDM_CHANNELS_MAX) return SW_BDM_ERR_ARG;
  start(batch);
  if (add_read48(batch, ch, low_offset) != 0) return SW_BDM_ERR_ARG;
  return done(batch);
}

int sw_pps_latch(sw_bdm_batch_t *batch, uint32_t channels) {
  uint32_t ch;
  if (channels == 0u || channels > SW_BDM_CHANNELS_MAX) return SW_BDM_ERR_ARG;
  start(batch);
  for (ch = 0; ch < channels; ch++) add_read48(batch, ch, SW_BDM_CH_PPS_LATCH_LO);
  return done(batch);
}

uint64_t sw_value48(const sw_bdm_batch_t *batch, uint32_t index) {
  uint64_t high;
  if (index + 1u >= batch->count) return 0u;
  high = batch->access[index + 1u].data & SW_BDM_COUNT_HI_MASK;
  return (high << 32) | batch->access[index].data;
}
