// Expected outputs of an exact-mode PRB with transform-precoded rows, from the block's C model
#include <stdint.h>
#include <string.h>

#include "../../model/smo_arith.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t bits_of(float x) {
  uint32_t v;
  memcpy(&v, &x, 4);
  return v;
}

// gram holds the 36 entries of the upper triangle (row-major) as re, im pairs, mods the modulation codes 0 to 3
// and tp_rows one bit a layer. beta is the model's, which the block does not send for a TP row.
void ldl_tp_model_prb(int n, int e, const int64_t *gram, const int *col_shift, const int *mods, int llr_scale,
                      int tp_rows, int *m16, int *em, int *beta, int *erased, int *sinr_bits, int *gain_bits,
                      int *invd_bits, int *lambda_bits) {
  smo_cint_t g[SMO_LAYERS][SMO_LAYERS];
  int qm[SMO_LAYERS];
  smo_ldl_out_t out;
  int index = 0;

  memset(g, 0, sizeof g);
  for (int i = 0; i < SMO_LAYERS; i++) {
    qm[i] = 2 * ((mods[i] & 3) + 1);
    for (int j = i; j < SMO_LAYERS; j++, index++) {
      g[i][j].re = gram[2 * index];
      g[i][j].im = gram[2 * index + 1];
    }
  }
  smo_ldl_prb_tp(n, g, e, col_shift, qm, (uint16_t)llr_scale, (uint32_t)tp_rows, &out);

  for (int i = 0; i < SMO_LAYERS; i++) {
    int kept = i < n && !out.erased[i];
    em[i] = out.em[i];
    beta[i] = i < n ? (int)out.beta[i] : 0;
    erased[i] = i < n ? out.erased[i] : 0;
    sinr_bits[i] = kept ? (int)bits_of(out.sinr[i]) : 0;
    gain_bits[i] = kept ? (int)bits_of(out.gain[i]) : 0;
    invd_bits[i] = kept ? (int)bits_of(out.a[i]) : 0;
    lambda_bits[i] = i < n ? (int)bits_of(out.lambda[i]) : 0;
    for (int j = 0; j < SMO_LAYERS; j++) {
      m16[(i * SMO_LAYERS + j) * 2] = (int)out.m16[i][j].re;
      m16[(i * SMO_LAYERS + j) * 2 + 1] = (int)out.m16[i][j].im;
    }
  }
}

#ifdef __cplusplus
}
#endif
