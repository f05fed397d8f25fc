/* SSOR approximate inverse of one PRB, bit-exact to doc/ssor.rst */
#include <float.h>
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "smo_ssor_model.h"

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

#define N_MAX SMO_LAYERS
#define SQUARINGS 6
#define WIDE_BITS 120

__extension__ typedef __int128 wide_t;

/* Exact matrix: entry (a, b) is (re + j im) * 2^-e[a][b] */
typedef struct {
  wide_t re[N_MAX][N_MAX];
  wide_t im[N_MAX][N_MAX];
  int e[N_MAX][N_MAX];
} exact_t;

/* Block floating point: entry (a, b) is (re + j im) * 2^-(row[a] + col[b]) */
typedef struct {
  int32_t re[N_MAX][N_MAX];
  int32_t im[N_MAX][N_MAX];
  int row[N_MAX];
  int col[N_MAX];
} block_t;

static unsigned long ssor_errors;

/* Intermediate matrices of the last PRB, for the cross-check's diagnosis */
enum { STAGE_AM, STAGE_AH, STAGE_AW, STAGE_T, STAGE_T0, STAGE_C, STAGE_P, STAGES };
static block_t last_stage[STAGES];

unsigned long smo_ssor_error_count(void) { return ssor_errors; }

static void ssor_error(const char *what, long value) {
  ssor_errors++;
  if (ssor_errors <= 20) printf("smo_ssor_model: ERROR %s (%ld)\n", what, value);
}

/* Integer helpers on wide values */

static wide_t wide_abs(wide_t v) { return v < 0 ? -v : v; }

static int wide_bits(wide_t v) {
  int n = 0;
  v = wide_abs(v);
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

/* rnd(v, s) for s > 0, an exact left shift for s < 0 */
static wide_t wide_shift(wide_t v, int s) {
  if (v == 0 || s == 0) return v;
  if (s < 0) {
    if (wide_bits(v) - s > WIDE_BITS) ssor_error("exact value too wide", wide_bits(v) - s);
    return v * ((wide_t)1 << -s);
  }
  if (s > wide_bits(v) + 1) return 0;
  return (v + ((wide_t)1 << (s - 1))) >> s;
}

static int32_t sat16(wide_t v) {
  if (v > 32767) return 32767;
  if (v < -32767) return -32767;
  return (int32_t)v;
}

static int floor_half(int v) { return v >= 0 ? v / 2 : -((1 - v) / 2); }

/* binary32 helpers, each one rounding, subnormal results flushed to +0 */

static float flush(float v) {
  if (v != 0.0f && fabsf(v) < FLT_MIN) return 0.0f;
  return v;
}

static float fmul(float a, float b) { return flush(a * b); }

static float scale2(float v, int k) { return flush(ldexpf(v, k)); }

static int unbiased_exponent(float v) {
  uint32_t bits;
  memcpy(&bits, &v, 4);
  return (int)((bits >> 23) & 0xFF) - 127;
}

static float wide_to_float(wide_t v) {
  if (wide_bits(v) > 62) ssor_error("statistic sum too wide", wide_bits(v));
  return (float)(int64_t)v;
}

static float rsqrt_any(float x) {
  int q = floor_half(unbiased_exponent(x));
  return scale2(smo_rsqrt(scale2(x, -2 * q)), -q);
}

/* Matrix formats */

static void exact_zero(exact_t *x) { memset(x, 0, sizeof(*x)); }

static void block_zero(block_t *x) { memset(x, 0, sizeof(*x)); }

static void exact_from_block(exact_t *x, const block_t *b, int n) {
  int i, j;
  exact_zero(x);
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      x->re[i][j] = b->re[i][j];
      x->im[i][j] = b->im[i][j];
      x->e[i][j] = b->row[i] + b->col[j];
    }
}

/* value * I with exponent e */
static void exact_diag(exact_t *x, int n, wide_t value, int e) {
  int i;
  exact_zero(x);
  for (i = 0; i < n; i++) {
    x->re[i][i] = value;
    x->e[i][i] = e;
  }
}

static void add_entry(wide_t *re, wide_t *im, int *e, wide_t bre, wide_t bim, int be, int sign) {
  int common;
  if (bre == 0 && bim == 0) return;
  if (*re == 0 && *im == 0) {
    *re = sign * bre;
    *im = sign * bim;
    *e = be;
    return;
  }
  common = *e > be ? *e : be;
  *re = wide_shift(*re, *e - common) + sign * wide_shift(bre, be - common);
  *im = wide_shift(*im, *e - common) + sign * wide_shift(bim, be - common);
  *e = common;
}

/* x += sign * y, exactly */
static void exact_add(exact_t *x, const exact_t *y, int n, int sign) {
  int i, j;
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++)
      add_entry(&x->re[i][j], &x->im[i][j], &x->e[i][j], y->re[i][j], y->im[i][j], y->e[i][j], sign);
}

/* One array pass: C = X Y, exact; the exponent of every term of an entry is the same */
static void product(exact_t *c, const block_t *x, const block_t *y, int n) {
  int a, b, k;
  exact_zero(c);
  for (k = 1; k < n; k++)
    if (x->col[k] + y->row[k] != x->col[0] + y->row[0]) ssor_error("pass with mixed inner exponents", k);
  for (a = 0; a < n; a++)
    for (b = 0; b < n; b++) {
      wide_t re = 0, im = 0;
      for (k = 0; k < n; k++) {
        wide_t xr = x->re[a][k], xi = x->im[a][k], yr = y->re[k][b], yi = y->im[k][b];
        re += xr * yr - xi * yi;
        im += xr * yi + xi * yr;
      }
      c->re[a][b] = re;
      c->im[a][b] = im;
      c->e[a][b] = x->row[a] + x->col[0] + y->row[0] + y->col[b];
    }
}

/* nrm of the whole matrix (rows = 0) or of each row (rows = 1) */
static void normalize(block_t *out, const exact_t *x, int n, int rows) {
  int top[N_MAX];
  int any[N_MAX];
  int i, j;

  block_zero(out);
  for (i = 0; i < n; i++) {
    any[i] = 0;
    top[i] = 0;
    for (j = 0; j < n; j++) {
      wide_t parts[2] = {x->re[i][j], x->im[i][j]};
      int k;
      for (k = 0; k < 2; k++) {
        int t;
        if (!parts[k]) continue;
        t = wide_bits(parts[k]) - x->e[i][j];
        if (!any[i] || t > top[i]) top[i] = t;
        any[i] = 1;
      }
    }
  }
  if (!rows) {
    int whole = 0, found = 0;
    for (i = 0; i < n; i++)
      if (any[i] && (!found || top[i] > whole)) {
        whole = top[i];
        found = 1;
      }
    for (i = 0; i < n; i++) {
      any[i] = found;
      top[i] = whole;
    }
  }
  for (i = 0; i < n; i++) {
    int e = any[i] ? 15 - top[i] : 0;
    out->row[i] = e;
    for (j = 0; j < n; j++) {
      out->re[i][j] = any[i] ? sat16(wide_shift(x->re[i][j], x->e[i][j] - e)) : 0;
      out->im[i][j] = any[i] ? sat16(wide_shift(x->im[i][j], x->e[i][j] - e)) : 0;
    }
  }
}

static void conj_transpose(block_t *out, const block_t *x) {
  int i, j;
  block_zero(out);
  for (i = 0; i < N_MAX; i++) {
    out->row[i] = x->col[i];
    out->col[i] = x->row[i];
    for (j = 0; j < N_MAX; j++) {
      out->re[i][j] = x->re[j][i];
      out->im[i][j] = -x->im[j][i];
    }
  }
}

/* nrm(I + sign * X) */
static void identity_plus(block_t *out, const block_t *x, int n, int sign) {
  exact_t sum, term;
  exact_diag(&sum, n, 1, 0);
  exact_from_block(&term, x, n);
  exact_add(&sum, &term, n, sign);
  normalize(out, &sum, n, 0);
}

/* Fac(S) = (I - N)(I + N^2)(I + N^4), N the strictly lower part of S */
static void factor(block_t *out, const block_t *s, int n) {
  block_t strict, n2, n4, left, right, fa;
  exact_t exact;
  int i, j;

  block_zero(&strict);
  for (i = 0; i < n; i++) {
    strict.row[i] = s->row[i];
    for (j = 0; j < i; j++) {
      strict.re[i][j] = s->re[i][j];
      strict.im[i][j] = s->im[i][j];
    }
  }
  product(&exact, &strict, &strict, n);
  normalize(&n2, &exact, n, 0);
  product(&exact, &n2, &n2, n);
  normalize(&n4, &exact, n, 0);
  identity_plus(&left, &strict, n, -1);
  identity_plus(&right, &n2, n, 1);
  product(&exact, &left, &right, n);
  normalize(&fa, &exact, n, 0);
  identity_plus(&right, &n4, n, 1);
  product(&exact, &fa, &right, n);
  normalize(out, &exact, n, 0);
}

/* nrm(X + F nrm(diag - S X)), the residual's diagonal term given as an exact matrix */
static void refine(block_t *out, const block_t *x, const block_t *f, const block_t *s, const exact_t *diag, int n) {
  exact_t residual, exact, sum;
  block_t r;

  product(&exact, s, x, n);
  residual = *diag;
  exact_add(&residual, &exact, n, -1);
  normalize(&r, &residual, n, 0);
  product(&exact, f, &r, n);
  exact_from_block(&sum, x, n);
  exact_add(&sum, &exact, n, 1);
  normalize(out, &sum, n, 0);
}

int smo_ssor_stage(int stage, int i, int j, int *re, int *im, int *e) {
  if (stage < 0 || stage >= STAGES || i < 0 || i >= N_MAX || j < 0 || j >= N_MAX) return 0;
  *re = last_stage[stage].re[i][j];
  *im = last_stage[stage].im[i][j];
  *e = last_stage[stage].row[i] + last_stage[stage].col[j];
  return 1;
}

void smo_ssor_prb(int layers, smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *col_shift, const int *qm,
                  uint16_t llr_scale, int sweeps, int omega, smo_ldl_out_t *out) {
  int n = layers;
  int t[N_MAX] = {0};
  int32_t r[N_MAX] = {0};
  block_t am, rd, y, ah, wd, aw, f, fh, f1, f1h, x, t0, c, p, rg, z, pr, vb, vh, cd, m16;
  exact_t exact, sum, ident, omega_ident;
  float rf[N_MAX], g[N_MAX], v[N_MAX];
  float llr_s = scale2((float)llr_scale, -8);
  int i, j, k;

  memset(out, 0, sizeof(*out));
  out->layers = n;
  if (n < 1) return;

  /* Input scaling */
  block_zero(&am);
  for (i = 0; i < n; i++) {
    wide_t diag = (wide_t)gram[i][i].re + ((wide_t)1 << (2 * e));
    t[i] = floor_half(wide_bits(diag) - 14);
  }
  for (i = 0; i < n; i++)
    for (j = i; j < n; j++) {
      wide_t re = j == i ? (wide_t)gram[i][i].re + ((wide_t)1 << (2 * e)) : (wide_t)gram[i][j].re;
      wide_t im = j == i ? 0 : (wide_t)gram[i][j].im;
      am.re[i][j] = sat16(wide_shift(re, t[i] + t[j]));
      am.im[i][j] = sat16(wide_shift(im, t[i] + t[j]));
      am.re[j][i] = am.re[i][j];
      am.im[j][i] = -am.im[i][j];
    }

  /* Unit diagonal */
  block_zero(&rd);
  for (i = 0; i < n; i++) {
    float yi = rsqrt_any((float)am.re[i][i]);
    r[i] = (int32_t)floor(ldexp((double)yi, 21) + 0.5);
    rd.re[i][i] = r[i];
    rd.row[i] = 21;
    rf[i] = (float)r[i];
  }
  product(&exact, &am, &rd, n);
  normalize(&y, &exact, n, 0);
  product(&exact, &rd, &y, n);
  for (i = 0; i < n; i++) {
    exact.im[i][i] = 0;
    for (j = i + 1; j < n; j++) {
      exact.re[i][j] = exact.re[j][i];
      exact.im[i][j] = -exact.im[j][i];
      exact.e[i][j] = exact.e[j][i];
    }
  }
  normalize(&ah, &exact, n, 0);
  block_zero(&wd);
  for (i = 0; i < n; i++) {
    wd.re[i][i] = omega;
    wd.row[i] = 7;
  }
  product(&exact, &wd, &ah, n);
  normalize(&aw, &exact, n, 0);
  last_stage[STAGE_AM] = am;
  last_stage[STAGE_AH] = ah;
  last_stage[STAGE_AW] = aw;

  /* Sweep operator of the job */
  factor(&f, &aw, n);
  conj_transpose(&fh, &f);
  exact_diag(&ident, n, 1, 0);
  exact_diag(&omega_ident, n, omega, 7);
  exact_diag(&sum, n, 1 << 14, 14);
  normalize(&x, &sum, n, 0);
  for (k = 0; k < sweeps; k++) {
    block_t next;
    refine(&next, &x, &f, &aw, &omega_ident, n);
    refine(&x, &next, &fh, &aw, &omega_ident, n);
  }

  /* Fixed operator, squarings and the correction of T */
  factor(&f1, &ah, n);
  conj_transpose(&f1h, &f1);
  product(&exact, &f1h, &f1, n);
  normalize(&t0, &exact, n, 0);
  c = t0;
  for (k = 0; k < SQUARINGS; k++) {
    block_t next;
    refine(&next, &c, &c, &ah, &ident, n);
    c = next;
  }
  refine(&p, &x, &c, &ah, &ident, n);
  last_stage[STAGE_T] = x;
  last_stage[STAGE_T0] = t0;
  last_stage[STAGE_C] = c;
  last_stage[STAGE_P] = p;

  /* Z, PR and V */
  conj_transpose(&vh, &y);
  exact_from_block(&sum, &vh, n);
  exact_zero(&exact);
  for (i = 0; i < n; i++) {
    exact.re[i][i] = r[i];
    exact.e[i][i] = 21 - (2 * e - 2 * t[i]);
  }
  exact_add(&sum, &exact, n, -1);
  normalize(&rg, &sum, n, 0);
  {
    exact_t zx, vs, vx, term;
    product(&zx, &p, &rg, n);
    normalize(&z, &zx, n, 1);
    product(&exact, &p, &rd, n);
    normalize(&pr, &exact, n, 0);
    exact_from_block(&vx, &pr, n);
    exact_from_block(&term, &z, n);
    for (i = 0; i < n; i++) {
      term.re[i][i] = 0;
      term.im[i][i] = 0;
      for (j = 0; j < n; j++) term.e[i][j] -= 2 * t[j] - 2 * e;
    }
    exact_add(&vx, &term, n, 1);
    normalize(&vb, &vx, n, 1);
    conj_transpose(&vh, &vb);
    product(&vs, &z, &vh, n);

    for (i = 0; i < n; i++) {
      float q = fmul(rf[i], rf[i]);
      g[i] = scale2(fmul(rf[i], wide_to_float(zx.re[i][i])), -21 - zx.e[i][i]);
      v[i] = scale2(fmul(q, wide_to_float(vs.re[i][i])), 2 * e - 42 - 2 * t[i] - vs.e[i][i]);
    }
  }

  /* Per-layer scalars */
  block_zero(&cd);
  for (i = 0; i < n; i++) {
    float d_q = smo_half_spacing(qm[i]);
    float c_q = scale2(d_q, 2), e_q = scale2(d_q, 1);
    float rv, gr, kq, lambda, product_beta, ci;
    double rounded;
    int pexp;
    int32_t cm;

    out->erased[i] = g[i] < ldexpf(1.0f, -10) || v[i] <= 0.0f;
    if (out->erased[i]) continue;
    rv = smo_recip(v[i]);
    gr = fmul(g[i], rv);
    out->sinr[i] = fmul(g[i], gr);
    kq = fmul(c_q, llr_s);
    lambda = smo_lambda_cap(qm[i], fmul(kq, gr));
    product_beta = fmul(fmul(lambda, g[i]), e_q);
    rounded = floor((double)product_beta + 0.5);
    out->beta[i] = rounded > 262143.0 ? 262143u : (uint32_t)rounded;
    out->lambda[i] = lambda;
    out->gain[i] = g[i];
    out->a[i] = smo_recip(gr);
    ci = fmul(lambda, rf[i]);

    /* c_i as a 15-bit mantissa and a row exponent; a zero c_i (llr_scale 0) gives a zero row */
    if (ci <= 0.0f) continue;
    pexp = unbiased_exponent(ci);
    cm = (int32_t)floor(ldexp((double)ci, 14 - pexp) + 0.5);
    if (cm == 1 << 15) {
      cm = 1 << 14;
      pexp++;
    }
    cd.re[i][i] = cm;
    cd.row[i] = 14 - pexp;
  }

  /* Rows of M, column j scaled by 2^-c_j */
  product(&exact, &cd, &pr, n);
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) exact.e[i][j] += 21 - 2 * e + t[i] + t[j] + col_shift[j];
  normalize(&m16, &exact, n, 1);
  for (i = 0; i < n; i++) {
    out->em[i] = m16.row[i];
    if (out->em[i] < -128 || out->em[i] > 127) ssor_error("em outside its signed 8-bit field", out->em[i]);
  }
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      out->m16[i][j].re = m16.re[i][j];
      out->m16[i][j].im = m16.im[i][j];
    }
}
