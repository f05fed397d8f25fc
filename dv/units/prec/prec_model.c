// Normalization arithmetic of doc/precoder.rst for tb_smo_prec, on the table-and-Newton rsqrt of smo_arith.c
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/smo_arith.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t bits_of(float x) {
  uint32_t v;
  memcpy(&v, &x, sizeof v);
  return v;
}

static float float_of(uint32_t v) {
  float x;
  memcpy(&x, &v, sizeof x);
  return x;
}

// Binary32 of a non-negative integer; the C conversion rounds to nearest even
int prec_model_fp(int64_t n) {
  volatile float x = (float)n;
  return (int)bits_of(x);
}

// RSQRT of the scalar service: a = f * 4^k with f in [1, 4), result rsqrt(f) * 2^-k
int prec_model_rsqrt(int a) {
  uint32_t v = (uint32_t)a;
  int biased = (int)((v >> 23) & 0xFF);
  int e, k;
  float f;

  if ((v >> 31) || biased == 0) return 0;
  e = biased - 127;
  k = (int)floor(e / 2.0);
  f = float_of((v & 0x7FFFFFu) | ((uint32_t)(127 + e - 2 * k) << 23));
  return (int)bits_of(ldexpf(smo_rsqrt(f), -k));
}

// q = min(32767, floor(m * 2^14 + 1/2)) and t = -x - 1 for g = m * 2^x, m in [1, 2)
void prec_model_scale(int g, int *q, int *t) {
  int e;
  double fraction = frexp((double)float_of((uint32_t)g), &e);
  double rounded = floor(ldexp(fraction * 2.0, 14) + 0.5);

  *q = rounded > 32767.0 ? 32767 : (int)rounded;
  *t = -e;
}

#ifdef __cplusplus
}
#endif
