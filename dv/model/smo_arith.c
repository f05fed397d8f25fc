/* Bit-exact arithmetic of one detection job */
#include <float.h>
#include <math.h>
#include <stdio.h>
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

/* Range errors fail the run: the test runner fails on any ERROR line */

static unsigned long range_errors;

void smo_range_error(const char *what, long value) {
  range_errors++;
  if (range_errors <= 20) fprintf(stderr, "smo_model: ERROR %s (%ld)\n", what, value);
}

unsigned long smo_range_error_count(void) { return range_errors; }

/* Column shifts: the tile exponent rule on each layer column of Hw, 0 at or above the layer count */

void smo_column_shifts(int layers, const int16_t hw[SMO_PORTS][SMO_LAYERS][2], int *col_shift) {
  int16_t column[SMO_PORTS * 2];
  int j, p;

  for (j = 0; j < SMO_LAYERS; j++) {
    col_shift[j] = 0;
    if (j >= layers) continue;
    for (p = 0; p < SMO_PORTS; p++) {
      column[2 * p] = hw[p][j][0];
      column[2 * p + 1] = hw[p][j][1];
    }
    col_shift[j] = smo_tile_exponent(column, SMO_PORTS * 2);
  }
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

static cfloat_t cadd(cfloat_t a, cfloat_t b) {
  a.re = fadd(a.re, b.re);
  a.im = fadd(a.im, b.im);
  return a;
}


/* Reciprocal and reciprocal square root */

static float recip_table[256];
static float rsqrt_table[256];
static int tables_ready;

/* Nearest integer to sqrt(num / den), found exactly (num <= 2^56, den < 512, so no product overflows) */
static uint64_t round_sqrt(uint64_t num, uint64_t den) {
  uint64_t c = (uint64_t)sqrt((double)num / (double)den);

  while ((c + 1) * (c + 1) * den <= num) c++;
  while (c * c * den > num) c--;
  if ((2 * c + 1) * (2 * c + 1) * den < 4 * num) c++;
  return c;
}

/* Each entry is the binary32 value nearest to the exact seed, a 24-bit mantissa times 2^-24 */
static void make_tables(void) {
  uint64_t num = 1ull << 33;
  int i;

  for (i = 0; i < 256; i++) {
    uint64_t den = 513 + 2 * (uint64_t)i;
    uint64_t mant = num / den;
    if (2 * (num % den) > den) mant++;
    recip_table[i] = ldexpf((float)mant, -24);
    if (i < 128)
      rsqrt_table[i] = ldexpf((float)round_sqrt(1ull << 56, 257 + 2 * (uint64_t)i), -24);
    else
      rsqrt_table[i] = ldexpf((float)round_sqrt(1ull << 55, 257 + 2 * (uint64_t)(i - 128)), -24);
  }
  tables_ready = 1;
}

float smo_table_entry(int which, int index) {
  if (!tables_ready) make_tables();
  return which ? rsqrt_table[index & 255] : recip_table[index & 255];
}

float smo_recip(float x) {
  uint32_t bits = float_bits(x);
  int exponent = (int)((bits >> 23) & 0xFF) - 127;
  float m, y0, t, u, y1;

  if (!tables_ready) make_tables();
  if ((bits >> 31) || !((bits >> 23) & 0xFF)) return 0.0f;
  m = bits_float((bits & 0x7FFFFF) | 0x3F800000u);
  y0 = recip_table[(bits >> 15) & 0xFF];
  t = fmul(m, y0);
  u = fsub(2.0f, t);
  y1 = fmul(y0, u);
  return flush(ldexpf(y1, -exponent));
}

/* Only for f in [1, 4) */
float smo_rsqrt(float f) {
  uint32_t bits = float_bits(f);
  int index = (int)((bits >> 16) & 0x7F) + (f >= 2.0f ? 128 : 0);
  float h = ldexpf(f, -1);
  float y0, t, t2, u;

  if (!tables_ready) make_tables();
  y0 = rsqrt_table[index];
  t = fmul(y0, y0);
  t2 = fmul(h, t);
  u = fsub(1.5f, t2);
  return fmul(y0, u);
}

/* Whitening factors */

void smo_whiten_factors(const uint32_t *noise, uint32_t port_mask, smo_whiten_t *out) {
  int k[SMO_PORTS];
  float f[SMO_PORTS];
  int count[16] = {0};
  int enabled = 0;
  int kref = 0, kfloor, below = 0;
  int kmin = -1;
  int p;

  for (p = 0; p < SMO_PORTS; p++) {
    uint32_t v = noise[p] ? noise[p] : 1;
    float x;
    int exponent;
    if (v > 0xFFFFFF00u) v = 0xFFFFFF00u;
    x = (float)v;
    exponent = (int)((float_bits(x) >> 23) & 0xFF) - 127;
    k[p] = exponent / 2;
    f[p] = ldexpf(x, -2 * k[p]);
    if ((port_mask >> p) & 1) {
      count[k[p]]++;
      enabled++;
    }
  }

  /* Lower median of k over the enabled ports, and the floor below it */
  if (enabled) {
    while (below + count[kref] < (enabled + 1) / 2) below += count[kref++];
  }
  kfloor = kref - SMO_NOISE_FLOOR_STEPS > 0 ? kref - SMO_NOISE_FLOOR_STEPS : 0;

  for (p = 0; p < SMO_PORTS; p++) {
    if (!((port_mask >> p) & 1)) continue;
    if (k[p] < kfloor) {
      k[p] = kfloor;
      f[p] = 1.0f;
    }
    if (kmin < 0 || k[p] < kmin) kmin = k[p];
  }
  out->kmin = kmin < 0 ? 0 : kmin;
  for (p = 0; p < SMO_PORTS; p++) {
    double w;
    if (!((port_mask >> p) & 1)) {
      out->wp[p] = 0;
      continue;
    }
    /* exact in double: rsqrt has 24 significant bits */
    w = floor(ldexp((double)smo_rsqrt(f[p]), 15 - (k[p] - out->kmin)) + 0.5);
    out->wp[p] = (int32_t)(w > 32767.0 ? 32767.0 : w);
  }
}

/* Rows of M: column j scaled by 2^-c_j, one exponent per row, parts rounded half away from zero. The scaling is
   done in double, where it is exact, so a part far below the row's largest rounds to zero without a binary32
   intermediate. */

void smo_m_rows(int layers, const float m[SMO_LAYERS][SMO_LAYERS][2], const int *col_shift, int *em,
                smo_cint_t m16[SMO_LAYERS][SMO_LAYERS]) {
  int i, j, part;

  for (i = 0; i < SMO_LAYERS; i++) {
    int found = 0, top = 0;
    em[i] = 0;
    for (j = 0; j < SMO_LAYERS; j++) {
      m16[i][j].re = 0;
      m16[i][j].im = 0;
    }
    if (i >= layers) continue;
    for (j = 0; j < layers; j++)
      for (part = 0; part < 2; part++) {
        int exponent;
        if (m[i][j][part] == 0.0f) continue;
        frexpf(m[i][j][part], &exponent);
        exponent -= 1 + col_shift[j];
        if (!found || exponent > top) top = exponent;
        found = 1;
      }
    if (found) em[i] = 14 - top;
    if (em[i] < -128 || em[i] > 127) smo_range_error("em outside its signed 8-bit field", em[i]);
    for (j = 0; j < layers; j++) {
      double re = round(ldexp((double)m[i][j][0], em[i] - col_shift[j]));
      double im = round(ldexp((double)m[i][j][1], em[i] - col_shift[j]));
      m16[i][j].re = (int64_t)(re > 32767.0 ? 32767.0 : re < -32767.0 ? -32767.0 : re);
      m16[i][j].im = (int64_t)(im > 32767.0 ? 32767.0 : im < -32767.0 ? -32767.0 : im);
    }
  }
}

/* Modulation constants: d_Q, c_Q = 4 d_Q, e_Q = 2 d_Q and dd_Q, the value nearest d_Q^2 */

static int qm_index(int qm) { return qm == 2 ? 0 : qm == 4 ? 1 : qm == 6 ? 2 : 3; }

static const uint32_t d_q_bits[4] = {0x3F3504F3u, 0x3EA1E89Bu, 0x3E1E01B3u, 0x3D9D130Eu};
static const uint32_t c_q_bits[4] = {0x403504F3u, 0x3FA1E89Bu, 0x3F1E01B3u, 0x3E9D130Eu};
static const uint32_t e_q_bits[4] = {0x3FB504F3u, 0x3F21E89Bu, 0x3E9E01B3u, 0x3E1D130Eu};
static const uint32_t dd_q_bits[4] = {0x3F000000u, 0x3DCCCCCDu, 0x3CC30C31u, 0x3BC0C0C1u};

/* Cap on lambda, 2^16 / ((2^(Qm/2) - 1) d_Q) to the nearest binary32 */
static const uint32_t lambda_max_bits[4] = {0x47B504F3u, 0x4786EC81u, 0x476D028Cu, 0x475E85A9u};

float smo_half_spacing(int qm) { return bits_float(d_q_bits[qm_index(qm)]); }

float smo_lambda_cap(int qm, float lambda) {
  float limit = bits_float(lambda_max_bits[qm_index(qm)]);
  return lambda > limit ? limit : lambda;
}

/* Factorization, scalars and the scaled inverse of one PRB */

void smo_ldl_prb(int layers, smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *col_shift, const int *qm,
                 uint16_t llr_scale, smo_ldl_out_t *out) {
  cfloat_t s[SMO_LAYERS][SMO_LAYERS];
  cfloat_t neg[SMO_LAYERS][SMO_LAYERS];
  cfloat_t z[SMO_LAYERS][SMO_LAYERS];
  cfloat_t pz[SMO_LAYERS][SMO_LAYERS];
  cfloat_t b[SMO_LAYERS][SMO_LAYERS];
  float m[SMO_LAYERS][SMO_LAYERS][2];
  float a_diag[SMO_LAYERS];
  float r[SMO_LAYERS];
  float scale_2e = ldexpf(1.0f, -2 * e);
  float llr_s = ldexpf((float)llr_scale, -8);
  int unreliable = -1;
  int overgain = 0;
  int n = layers;
  int i, j, k, t;

  memset(out, 0, sizeof(*out));
  memset(s, 0, sizeof(s));
  memset(neg, 0, sizeof(neg));
  memset(z, 0, sizeof(z));
  memset(m, 0, sizeof(m));
  out->layers = n;

  /* Conversion of the Gram entries */
  for (i = 0; i < n; i++) {
    a_diag[i] = fadd(fmul((float)gram[i][i].re, scale_2e), 1.0f);
    s[i][i].re = a_diag[i];
    for (j = i + 1; j < n; j++) {
      s[i][j].re = fmul((float)gram[i][j].re, scale_2e);
      s[i][j].im = fmul((float)gram[i][j].im, scale_2e);
    }
  }

  /* LDL^H in place on the upper triangle */
  for (j = 0; j < n; j++) {
    float p = s[j][j].re;
    if (!(fmul(p, 4096.0f) >= a_diag[j]) || p <= 0.0f) unreliable = j;
    r[j] = smo_recip(p >= 1.0f ? p : 1.0f);
    for (t = j + 1; t < n; t++) {
      cfloat_t v = cscale(s[j][t], r[j]);
      neg[j][t].re = -v.re;
      neg[j][t].im = -v.im;
    }
    for (i = j + 1; i < n; i++)
      for (t = i; t < n; t++) {
        s[i][t] = cadd(s[i][t], cmul(cconj(s[j][i]), neg[j][t]));
        if (t == i) s[i][i].im = 0.0f;
      }
  }

  /* Z, the inverse of L^H */
  for (t = 0; t < n; t++)
    for (i = 0; i < t; i++) {
      cfloat_t v = neg[i][t];
      for (k = i + 1; k < t; k++) v = cadd(v, cmul(z[i][k], neg[k][t]));
      z[i][t] = v;
    }

  /* B = Z D^-1 Z^H on and above the diagonal */
  for (i = 0; i < n; i++) {
    pz[i][i].re = r[i];
    pz[i][i].im = 0.0f;
    for (k = i + 1; k < n; k++) pz[i][k] = cscale(z[i][k], r[k]);
  }
  for (i = 0; i < n; i++)
    for (j = i; j < n; j++) {
      cfloat_t v = pz[i][j];
      for (k = j + 1; k < n; k++) v = cadd(v, cmul(pz[i][k], cconj(z[j][k])));
      b[i][j] = v;
    }

  /* A kept layer with A_ii a_i' above 2^12 erases the whole PRB */
  for (i = 0; i < n; i++) {
    if (i > unreliable && b[i][i].re > ldexpf(smo_recip(a_diag[i]), 12)) overgain = 1;
  }

  /* Per-layer scalars */
  for (i = 0; i < n; i++) {
    int q = qm_index(qm[i]);
    float floor_a = smo_recip(a_diag[i]);
    float ai = b[i][i].re;
    float u, ra, kq, product;
    double rounded;
    if (ai < floor_a) ai = floor_a;
    if (ai > 1.0f) ai = 1.0f;
    u = fsub(1.0f, ai);
    ra = smo_recip(ai);
    out->erased[i] = i <= unreliable || overgain;
    out->a[i] = ai;
    out->gain[i] = u;
    out->sinr[i] = fmul(u, ra);
    kq = out->erased[i] ? 0.0f : fmul(bits_float(c_q_bits[q]), llr_s);
    out->lambda[i] = smo_lambda_cap(qm[i], fmul(kq, ra));
    product = fmul(fmul(out->lambda[i], u), bits_float(e_q_bits[q]));
    rounded = floor((double)product + 0.5);
    out->beta[i] = rounded > 262143.0 ? 262143u : (uint32_t)rounded;
  }

  /* Rows of M, each with its own exponent */
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      cfloat_t v = {0.0f, 0.0f};
      if (i < j)
        v = cscale(b[i][j], out->lambda[i]);
      else if (i > j)
        v = cscale(cconj(b[j][i]), out->lambda[i]);
      else
        v.re = fmul(out->lambda[i], out->a[i]);
      m[i][j][0] = v.re;
      m[i][j][1] = v.im;
    }
  smo_m_rows(n, (const float(*)[SMO_LAYERS][2])m, col_shift, out->em, out->m16);
}

/* Weights of one PRB from M16 and the whitened channel, column j read shifted left by c_j */

void smo_weights_prb(const smo_ldl_out_t *ldl, const smo_whiten_t *whiten, int16_t hw[SMO_PORTS][SMO_LAYERS][2],
                     const int *col_shift, smo_weights_t *out) {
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
        int64_t hr = (int64_t)hw[p][j][0] * (1 << col_shift[j]);
        int64_t hi = -(int64_t)hw[p][j][1] * (1 << col_shift[j]);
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

/* Report arithmetic */

float smo_fadd(float a, float b) { return fadd(a, b); }

float smo_report_sinr(float sum, uint32_t count) {
  if (!count) return 0.0f;
  return fmul(sum, smo_recip((float)count));
}

float smo_report_mse(uint64_t err_sum, uint32_t re_count, int qm) {
  float dd = bits_float(dd_q_bits[qm_index(qm)]);
  if (!re_count) return 0.0f;
  return fmul(fmul((float)err_sum, dd), smo_recip(ldexpf((float)re_count, 10)));
}
