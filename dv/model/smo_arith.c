/* Bit-exact arithmetic of one detection job */
#include <float.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smo_arith.h"

#ifdef __FAST_MATH__
#error "the model needs IEEE binary32 arithmetic: never build it with -ffast-math"
#endif
#if FLT_EVAL_METHOD != 0
#error "the model needs binary32 evaluation of float expressions"
#endif
#if defined(__clang__)
#pragma clang fp contract(off)
#elif defined(__GNUC__)
#pragma GCC optimize("fp-contract=off")
#endif

/* Integer helpers */

int64_t smo_rnd(int64_t v, int s) {
  if (s <= 0) return v;
  return (v + ((int64_t)1 << (s - 1))) >> s;
}

int64_t smo_sat(int64_t v, int bits) {
  int64_t limit = ((int64_t)1 << (bits - 1)) - 1;
  if (v > limit) return limit;
  if (v < -limit) return -limit;
  return v;
}

int smo_bit_length(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

int smo_tile_exponent(const int16_t *values, int count) {
  int32_t high = 0;
  int32_t low = 0;
  int n = 15;
  int i;

  for (i = 0; i < count; i++) {
    if (values[i] > high) high = values[i];
    if (values[i] < low) low = values[i];
  }
  while (n > 0 && ((high << n) > 32767 || (low * (1 << n)) < -32768)) n--;
  return n;
}

/* binary32 operations, each rounded once, subnormal results flushed to +0 */

static float flush(float v) {
  if (v != 0.0f && fabsf(v) < FLT_MIN) return 0.0f;
  return v;
}

static float fmul(float a, float b) { return flush(a * b); }
static float fadd(float a, float b) { return flush(a + b); }
static float fsub(float a, float b) { return flush(a - b); }

static uint32_t float_bits(float v) {
  uint32_t bits;
  memcpy(&bits, &v, 4);
  return bits;
}

static float bits_float(uint32_t bits) {
  float v;
  memcpy(&v, &bits, 4);
  return v;
}

typedef struct {
  float re;
  float im;
} cfloat_t;

static cfloat_t cmul(cfloat_t a, cfloat_t b) {
  cfloat_t r;
  r.re = fsub(fmul(a.re, b.re), fmul(a.im, b.im));
  r.im = fadd(fmul(a.re, b.im), fmul(a.im, b.re));
  return r;
}

static cfloat_t cconj(cfloat_t a) {
  a.im = -a.im;
  return a;
}

static cfloat_t cscale(cfloat_t a, float s) {
  a.re = fmul(a.re, s);
  a.im = fmul(a.im, s);
  return a;
}

static cfloat_t csub(cfloat_t a, cfloat_t b) {
  a.re = fsub(a.re, b.re);
  a.im = fsub(a.im, b.im);
  return a;
}

static cfloat_t cadd(cfloat_t a, cfloat_t b) {
  a.re = fadd(a.re, b.re);
  a.im = fadd(a.im, b.im);
  return a;
}

static float cnorm(cfloat_t a) { return fadd(fmul(a.re, a.re), fmul(a.im, a.im)); }

/* Reciprocal and reciprocal square root */

static float recip_seed[256];
static float rsqrt_seed[2][256];
static int seeds_ready;

static void make_seeds(void) {
  int i;

  for (i = 0; i < 256; i++) {
    double m = 1.0 + (i + 0.5) / 256.0;
    recip_seed[i] = (float)(1.0 / m);
    rsqrt_seed[0][i] = (float)(1.0 / sqrt(m));
    rsqrt_seed[1][i] = (float)(1.0 / sqrt(2.0 * m));
  }
  seeds_ready = 1;
}

float smo_recip(float m) {
  uint32_t bits = float_bits(m);
  int exponent = (int)((bits >> 23) & 0xFF) - 127;
  float mant = bits_float((bits & 0x7FFFFF) | 0x3F800000u);
  float y;

  if (!seeds_ready) make_seeds();
  y = recip_seed[(bits >> 15) & 0xFF];
  y = fmul(y, fsub(2.0f, fmul(mant, y)));
  return flush(ldexpf(y, -exponent));
}

float smo_rsqrt(float m) {
  uint32_t bits = float_bits(m);
  int exponent = (int)((bits >> 23) & 0xFF) - 127;
  int odd = exponent & 1;
  float mant = bits_float((bits & 0x7FFFFF) | 0x3F800000u);
  float y;

  if (!seeds_ready) make_seeds();
  if (odd) mant = fmul(mant, 2.0f);
  y = rsqrt_seed[odd][(bits >> 15) & 0xFF];
  y = fmul(y, fsub(1.5f, fmul(fmul(fmul(0.5f, mant), y), y)));
  return flush(ldexpf(y, -((exponent - odd) / 2)));
}

/* Whitening factors */

void smo_whiten_factors(const uint32_t *noise, uint32_t port_mask, smo_whiten_t *out) {
  int k[SMO_PORTS];
  float f[SMO_PORTS];
  int kmin = -1;
  int p;

  for (p = 0; p < SMO_PORTS; p++) {
    uint32_t v = noise[p] ? noise[p] : 1;
    k[p] = (smo_bit_length(v) - 1) / 2;
    f[p] = ldexpf((float)v, -2 * k[p]);
    if ((port_mask >> p) & 1)
      if (kmin < 0 || k[p] < kmin) kmin = k[p];
  }
  out->kmin = kmin < 0 ? 0 : kmin;
  for (p = 0; p < SMO_PORTS; p++) {
    double w;
    if (!((port_mask >> p) & 1)) {
      out->wp[p] = 0;
      continue;
    }
    w = floor(ldexp((double)smo_rsqrt(f[p]), 15 - (k[p] - out->kmin)) + 0.5);
    out->wp[p] = w > 32767.0 ? 32767 : (int32_t)w;
  }
}

/* Modulation constants */

static float half_spacing(int qm) {
  switch (qm) {
    case 2: return bits_float(0x3F3504F3u);  /* 1/sqrt(2) */
    case 4: return bits_float(0x3EA1E89Bu);  /* 1/sqrt(10) */
    case 6: return bits_float(0x3E1E01B3u);  /* 1/sqrt(42) */
    default: return bits_float(0x3D9D130Eu); /* 1/sqrt(170) */
  }
}

/* Factorization, scalars and the scaled inverse of one PRB */

void smo_ldl_prb(int layers, const smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *qm,
                 uint16_t llr_scale, smo_ldl_out_t *out) {
  cfloat_t a[SMO_LAYERS][SMO_LAYERS];
  cfloat_t l[SMO_LAYERS][SMO_LAYERS];
  cfloat_t x[SMO_LAYERS][SMO_LAYERS];
  float d[SMO_LAYERS];
  float r[SMO_LAYERS];
  float aii[SMO_LAYERS];
  float u[SMO_LAYERS];
  cfloat_t m[SMO_LAYERS][SMO_LAYERS];
  float scale = ldexpf(1.0f, -2 * e);
  float s = ldexpf((float)llr_scale, -8);
  float largest = 0.0f;
  int unreliable = -1;
  int i, j, k;

  memset(out, 0, sizeof(*out));
  memset(l, 0, sizeof(l));
  memset(x, 0, sizeof(x));
  out->layers = layers;

  /* A from the Gram matrix */
  for (i = 0; i < layers; i++)
    for (j = i; j < layers; j++) {
      a[i][j].re = fmul((float)gram[i][j].re, scale);
      a[i][j].im = fmul((float)gram[i][j].im, scale);
      if (i == j) {
        a[i][i].re = fadd(a[i][i].re, 1.0f);
        a[i][i].im = 0.0f;
      }
      a[j][i] = cconj(a[i][j]);
    }

  /* LDL^H with pivot floor and reliability test */
  for (j = 0; j < layers; j++) {
    float dj = a[j][j].re;
    for (k = 0; k < j; k++) dj = fsub(dj, fmul(cnorm(l[j][k]), d[k]));
    if (ldexpf(dj, 12) < a[j][j].re) unreliable = j;
    d[j] = dj < 1.0f ? 1.0f : dj;
    r[j] = smo_recip(d[j]);
    l[j][j].re = 1.0f;
    for (i = j + 1; i < layers; i++) {
      cfloat_t v = a[i][j];
      for (k = 0; k < j; k++) v = csub(v, cscale(cmul(l[i][k], cconj(l[j][k])), d[k]));
      l[i][j] = cscale(v, r[j]);
    }
  }

  /* X = L^-1 by forward substitution */
  for (j = 0; j < layers; j++) {
    x[j][j].re = 1.0f;
    for (i = j + 1; i < layers; i++) {
      cfloat_t v = {0.0f, 0.0f};
      for (k = j; k < i; k++) v = cadd(v, cmul(l[i][k], x[k][j]));
      x[i][j].re = -v.re;
      x[i][j].im = -v.im;
    }
  }

  /* Inverse diagonal, gain, SINR, LLR scale and spacing */
  for (i = 0; i < layers; i++) {
    float ai = 0.0f;
    float lo, ri, dq;
    for (k = i; k < layers; k++) ai = fadd(ai, fmul(cnorm(x[k][i]), r[k]));
    aii[i] = a[i][i].re;
    lo = smo_recip(aii[i]);
    if (ai < lo) ai = lo;
    if (ai > 1.0f) ai = 1.0f;
    u[i] = fsub(1.0f, ai);
    ri = smo_recip(ai);
    dq = half_spacing(qm[i]);
    out->a[i] = ai;
    out->erased[i] = i <= unreliable;
    if (out->erased[i]) continue;
    out->sinr[i] = fmul(u[i], ri);
    out->lambda[i] = fmul(fmul(fmul(4.0f, dq), s), ri);
    {
      float b = fmul(fmul(fmul(2.0f, dq), out->lambda[i]), u[i]);
      double rb = floor((double)b + 0.5);
      out->beta[i] = rb > 262143.0 ? 262143u : (uint32_t)rb;
    }
  }

  /* M = diag(lambda) A^-1 */
  for (i = 0; i < layers; i++)
    for (j = 0; j < layers; j++) {
      cfloat_t v = {0.0f, 0.0f};
      int k0 = i > j ? i : j;
      if (out->erased[i]) {
        m[i][j] = v;
        continue;
      }
      for (k = k0; k < layers; k++) v = cadd(v, cscale(cmul(cconj(x[k][i]), x[k][j]), r[k]));
      m[i][j] = cscale(v, out->lambda[i]);
      if (fabsf(m[i][j].re) > largest) largest = fabsf(m[i][j].re);
      if (fabsf(m[i][j].im) > largest) largest = fabsf(m[i][j].im);
    }

  /* One exponent for the block */
  if (largest > 0.0f) {
    int exponent;
    frexpf(largest, &exponent);
    out->em = 15 - exponent;
  }
  for (i = 0; i < layers; i++)
    for (j = 0; j < layers; j++) {
      double re = round((double)ldexpf(m[i][j].re, out->em));
      double im = round((double)ldexpf(m[i][j].im, out->em));
      out->m16[i][j].re = (int64_t)(re > 32767.0 ? 32767.0 : re < -32767.0 ? -32767.0 : re);
      out->m16[i][j].im = (int64_t)(im > 32767.0 ? 32767.0 : im < -32767.0 ? -32767.0 : im);
    }
}

/* Weights of one PRB from M16 and the whitened channel */

void smo_weights_prb(const smo_ldl_out_t *ldl, const smo_whiten_t *whiten, const int16_t hw[SMO_PORTS][SMO_LAYERS][2],
                     smo_weights_t *out) {
  smo_cint_t wm[SMO_PORTS];
  int layers = ldl->layers;
  int i, j, p;

  out->layers = layers;
  for (i = 0; i < layers; i++) {
    uint64_t largest = 0;
    for (p = 0; p < SMO_PORTS; p++) {
      int64_t re = 0, im = 0;
      for (j = 0; j < layers; j++) {
        int64_t mr = ldl->m16[i][j].re, mi = ldl->m16[i][j].im;
        int64_t hr = hw[p][j][0], hi = -(int64_t)hw[p][j][1];
        re += mr * hr - mi * hi;
        im += mr * hi + mi * hr;
      }
      wm[p].re = re;
      wm[p].im = im;
      if ((uint64_t)llabs(re) > largest) largest = (uint64_t)llabs(re);
      if ((uint64_t)llabs(im) > largest) largest = (uint64_t)llabs(im);
    }
    out->sw[i] = smo_bit_length(largest) > 15 ? smo_bit_length(largest) - 15 : 0;
    for (p = 0; p < SMO_PORTS; p++) {
      int64_t w16re = smo_sat(smo_rnd(wm[p].re, out->sw[i]), 16);
      int64_t w16im = smo_sat(smo_rnd(wm[p].im, out->sw[i]), 16);
      out->wc[i][p].re = smo_sat(smo_rnd(w16re * whiten->wp[p], 15), 16);
      out->wc[i][p].im = smo_sat(smo_rnd(w16im * whiten->wp[p], 15), 16);
    }
  }
}

/* Max-log LLRs of one axis from the level metrics */

typedef struct {
  int count;
  int bits;
  int level[16];
  int label[16];
} pam_t;

static pam_t pam_table[5];
static int pam_ready;

static void make_pam(void) {
  int n, c, i;

  for (n = 1; n <= 4; n++) {
    pam_t *t = &pam_table[n];
    t->bits = n;
    t->count = 1 << n;
    for (c = 0; c < t->count; c++) {
      int inner = 1;
      for (i = n - 1; i >= 1; i--) inner = (1 << (n - i)) - (1 - 2 * ((c >> i) & 1)) * inner;
      t->level[c] = (1 - 2 * (c & 1)) * inner;
      t->label[c] = c;
    }
  }
  pam_ready = 1;
}

/* Writes qm/2 LLRs of one axis, axis bit i being b(2i) or b(2i+1) of the symbol */
int smo_llr_axis(int qm, uint32_t beta, int32_t x, int8_t *llr) {
  const pam_t *t;
  int64_t metric[16];
  int c, i;

  if (!pam_ready) make_pam();
  t = &pam_table[qm / 2];
  for (c = 0; c < t->count; c++) {
    int64_t lv = t->level[c];
    metric[c] = lv * lv * (int64_t)beta - 4 * lv * (int64_t)x;
  }
  for (i = 0; i < t->bits; i++) {
    int64_t best[2] = {INT64_MAX, INT64_MAX};
    int64_t v;
    for (c = 0; c < t->count; c++) {
      int bit = (t->label[c] >> i) & 1;
      if (metric[c] < best[bit]) best[bit] = metric[c];
    }
    v = (best[1] - best[0]) / 8;
    llr[i] = (int8_t)smo_sat(v, 8);
  }
  return t->bits;
}

/* Quantized error of one axis against the hard decision, -1 when beta is 0 */
int smo_evm_axis(int qm, uint32_t beta, int32_t x) {
  const pam_t *t;
  int64_t best_err = INT64_MAX;
  int best_level = 0;
  int64_t e2, q;
  int c;

  if (beta == 0) return -1;
  if (!pam_ready) make_pam();
  t = &pam_table[qm / 2];
  for (c = 0; c < t->count; c++) {
    int64_t lv = t->level[c];
    int64_t err = llabs(2 * (int64_t)x - lv * (int64_t)beta);
    if (err < best_err || (err == best_err && llabs(lv) < llabs(best_level))) {
      best_err = err;
      best_level = (int)lv;
    }
  }
  e2 = 2 * (int64_t)x - best_level * (int64_t)beta;
  q = 32 * llabs(e2) / (int64_t)beta;
  return (int)(q > 63 ? 63 : q);
}

/* Report means */

float smo_report_sinr(float sum, uint32_t count) {
  if (!count) return 0.0f;
  return fmul(sum, smo_recip((float)count));
}

float smo_report_mse(uint64_t err_sum, uint32_t re_count, int qm) {
  float dq = half_spacing(qm);
  if (!re_count) return 0.0f;
  return fmul(fmul((float)err_sum, fmul(dq, dq)), smo_recip(fmul((float)re_count, 1024.0f)));
}
