// TP scalars of one UE from the C model (smo_tp_model.c), and RSQRT of the scalar-service stub
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/smo_arith.h"
#include "../../model/smo_tp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static float a_of[SMO_TP_MAX_PRB];
static float g_of[SMO_TP_MAX_PRB];
static float v_of[SMO_TP_MAX_PRB];
static int erased_of[SMO_TP_MAX_PRB];
static int pushed;

static float float_of(uint32_t v) {
  float x;
  memcpy(&x, &v, sizeof x);
  return x;
}

static uint32_t bits_of(float x) {
  uint32_t v;
  memcpy(&v, &x, sizeof v);
  return v;
}

void sinr_tp_clear(void) { pushed = 0; }

// One PRB of the UE, in ascending PRB order: exact mode reads a, SSOR mode g and v
void sinr_tp_push(int a, int g, int v, int erased) {
  if (pushed >= SMO_TP_MAX_PRB) return;
  a_of[pushed] = float_of((uint32_t)a);
  g_of[pushed] = float_of((uint32_t)g);
  v_of[pushed] = float_of((uint32_t)v);
  erased_of[pushed] = erased;
  pushed++;
}

// Scalars over the pushed PRBs; returns 0 when their number is not one of the 53 sizes
int sinr_tp_expect(int ssor, int qm, int llr_scale, int *sinr, int *lambda, int *beta, int *x0, int *el) {
  smo_tp_scalars_t out;
  if (!smo_tp_size(pushed)) return 0;
  if (ssor)
    smo_tp_scalars_ssor(pushed, g_of, v_of, erased_of, qm, (uint16_t)llr_scale, &out);
  else
    smo_tp_scalars_exact(pushed, a_of, erased_of, qm, (uint16_t)llr_scale, &out);
  *sinr = (int)bits_of(out.sinr);
  *lambda = (int)bits_of(out.lambda);
  *beta = (int)out.beta;
  *x0 = out.x0;
  *el = out.el;
  return 1;
}

// RSQRT of doc/ldl.rst: a = f * 4^k, rsqrt(f) * 2^-k; +0 for zero, negative or subnormal operands
int sinr_model_rsqrt(int a) {
  uint32_t v = (uint32_t)a;
  int biased = (int)((v >> 23) & 0xFF);
  int exponent = biased - 127;
  int k;
  if ((v >> 31) || biased == 0) return 0;
  k = exponent >= 0 ? exponent / 2 : -((1 - exponent) / 2);
  return (int)bits_of(ldexpf(smo_rsqrt(ldexpf(float_of(v), -2 * k)), -k));
}

#ifdef __cplusplus
}
#endif
