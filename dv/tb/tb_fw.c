/* DPI access to the firmware batches and register map */

#include "svdpi.h"
#include "sw_bdm_fw.h"

#ifdef __cplusplus
extern "C" {
#endif

static sw_bdm_batch_t batch;

void *tb_fw_batch(void) {
  return &batch;
}

int tb_fw_count(const void *handle) {
  return (int)((const sw_bdm_batch_t *)handle)->count;
}

void tb_fw_access(const void *handle, int index, svBitVecVal *address, svBitVecVal *data, svBit *write) {
  const sw_bdm_access_t *access = &((const sw_bdm_batch_t *)handle)->access[index];
  *address = access->address;
  *data = access->data;
  *write = access->write ? 1 : 0;
}

void tb_fw_store(void *handle, int index, const svBitVecVal *data) {
  ((sw_bdm_batch_t *)handle)->access[index].data = *data;
}

const char *tb_fw_reg_name(int index) {
  const sw_bdm_reg_info_t *info = sw_reg_info((uint32_t)index);
  return info ? info->name : "";
}

void tb_fw_reg(int index, svBitVecVal *offset, svBit *per_channel, int *access, svBitVecVal *reset,
               svBitVecVal *reset_mask, svBitVecVal *writable) {
  const sw_bdm_reg_info_t *info = sw_reg_info((uint32_t)index);
  if (!info) return;
  *offset = info->offset;
  *per_channel = info->per_channel ? 1 : 0;
  *access = (int)info->access;
  *reset = info->reset;
  *reset_mask = info->reset_mask;
  *writable = info->writable;
}

#ifdef __cplusplus
}
#endif
