// Time-domain demapper of a TP UE from the C model, with the LLR bytes packed for tb_smo_demap
#include <stdint.h>

#include "../../model/smo_tp_model.h"

int demap_model_tp(int qm, int beta, int n, int xre, int xim, int64_t *llr, int *sample) {
  int8_t bytes[8] = {0};
  uint64_t packed = 0;
  int count = smo_tp_demap(qm, (uint32_t)beta, n, xre, xim, bytes, sample);

  for (int b = 0; b < count; b++) {
    packed |= (uint64_t)(uint8_t)bytes[b] << (8 * b);
  }
  *llr = (int64_t)packed;
  return count;
}
