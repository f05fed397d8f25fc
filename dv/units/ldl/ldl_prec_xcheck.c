// Precoding PRBs of ldl_model.c against factor_prb() of the job-level precoder model, bit for bit.
// factor_prb() is static, so this file includes the model's source to reach it.
#include "smo_prec_model.c"

#include <stdio.h>

smo_prec_hook_t smo_prec_hook;

void ldl_gen_prb(int seed, int kind, int n, int snr_db, int64_t *gram, int *e, int *col_shift);
void ldl_model_prec_prb(int n, int e, const int64_t *gram, const int *col_shift, int alpha_bits, int *m16,
                        int *em, int *erased, double *residual, double *g_max);

// Alpha of 0 to 30 dB with the channel power 0 to 30 dB above it, and on every 25th PRB up to 2^63, all in the
// valid range of 1 to 2^64, then 400 PRBs of correlated layers spread over 30 dB. With --tiny, the first 5,000
// PRBs at alpha of 2^-20 and the smallest normal number, below that range, and with --alpha-one all of them at
// alpha 1.0.
int main(int argc, char **argv) {
  int tiny = argc > 1 && !strcmp(argv[1], "--tiny");
  int alpha_one = argc > 1 && !strcmp(argv[1], "--alpha-one");
  int cases = 0, mismatches = 0, erased_layers = 0;

  for (int seed = 1; seed <= (tiny ? 5000 : 5400); seed++) {
    int kind = seed <= 5000 ? seed % 5 : 5, n = 1 + (seed / 5) % 8;
    int alpha_db = (seed * 13) % 31;
    int power_db = alpha_db + (seed * 7) % 31;
    int64_t gram[72];
    int e, col_shift[8];
    float alpha = powf(10.0f, alpha_db / 10.0f);
    uint32_t alpha_bits;
    smo_cint_t g[SMO_LAYERS][SMO_LAYERS];
    prec_ldl_t ref;
    int m16[128], em[8], erased[8];
    double residual, g_max;
    int differs = 0;

    if (seed % 25 == 0) alpha = ldexpf(1.5f, 20 + seed % 43);
    if (tiny) alpha = seed % 2 ? ldexpf(1.0f, -20) : FLT_MIN;
    if (alpha_one) alpha = 1.0f;
    ldl_gen_prb(seed, kind, n, power_db, gram, &e, col_shift);
    memcpy(&alpha_bits, &alpha, 4);
    memset(g, 0, sizeof g);
    for (int i = 0, index = 0; i < SMO_LAYERS; i++) {
      for (int j = i; j < SMO_LAYERS; j++, index++) {
        g[i][j].re = gram[2 * index];
        g[i][j].im = gram[2 * index + 1];
      }
    }
    factor_prb(n, g, e, col_shift, alpha, &ref);
    ldl_model_prec_prb(n, e, gram, col_shift, (int)alpha_bits, m16, em, erased, &residual, &g_max);

    for (int i = 0; i < SMO_LAYERS; i++) {
      if (em[i] != ref.em[i]) differs = 1;
    }
    for (int i = 0; i < n; i++) {
      if (erased[i] != ref.erased[i]) differs = 1;
      erased_layers += erased[i];
    }
    for (int i = 0; i < SMO_LAYERS; i++) {
      for (int j = 0; j < SMO_LAYERS; j++) {
        for (int part = 0; part < 2; part++) {
          if (m16[(i * SMO_LAYERS + j) * 2 + part] != (int)ref.m16[i][j][part]) differs = 1;
        }
      }
    }
    cases++;
    if (differs) {
      mismatches++;
      if (mismatches <= 10) {
        printf("ERROR seed %d kind %d layers %d power %d dB alpha %08x: row 0 em %d, expected %d\n", seed, kind,
               n, power_db, alpha_bits, em[0], ref.em[0]);
      }
    }
  }
  printf("%d PRBs, %d erased layers, %d mismatches\n", cases, erased_layers, mismatches);
  printf(mismatches ? "TEST FAILED\n" : "TEST PASSED\n");
  return mismatches != 0;
}
