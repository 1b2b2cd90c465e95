/* Bobr-BBP secondary code editing */

#include "bbp_model_internal.h"

int bbp_model_slot_ovl_set(void *handle, int slot, int bit, int value) {
  bbp_model *model = (bbp_model *)handle;
  if (model == NULL || slot < 0 || slot >= BBP_SLOTS) return -1;
  if (bit < 0 || bit >= BBP_OVL_MAX) return -1;
  bbp_slot *s = model->slots[slot];
  if (s == NULL || !s->valid) return -1;
  s->ovl[bit] = value ? 1 : 0;
  return 0;
}

int bbp_model_slot_ovl_get(void *handle, int slot, int bit) {
  const bbp_model *model = (const bbp_model *)handle;
  if (model == NULL || slot < 0 || slot >= BBP_SLOTS) return -1;
  if (bit < 0 || bit >= BBP_OVL_MAX) return -1;
  const bbp_slot *s = model->slots[slot];
  if (s == NULL || !s->valid) return -1;
  return s->ovl[bit];
}
