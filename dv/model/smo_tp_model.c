/* Transform-precoded UEs: sizes, scalars, the two IDFT passes and the time-domain demapper */
#include <float.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smo_arith.h"
#include "smo_tp_model.h"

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

/* Split and plans of every size */

static const smo_tp_size_t sizes[SMO_TP_SIZES] = {
    {1, 12, 1, "", "12"},
    {2, 24, 1, "", "3 x 8"},
    {3, 36, 1, "", "6 * 6"},
    {4, 48, 1, "", "6 * 8"},
    {5, 60, 1, "", "3 x 4 x 5"},
    {6, 12, 6, "6", "12"},
    {8, 16, 6, "6", "16"},
    {9, 9, 12, "12", "9"},
    {10, 15, 8, "8", "15"},
    {12, 12, 12, "12", "12"},
    {15, 15, 12, "12", "15"},
    {16, 16, 12, "12", "16"},
    {18, 9, 24, "3 x 8", "9"},
    {20, 15, 16, "16", "15"},
    {24, 12, 24, "3 x 8", "12"},
    {25, 15, 20, "4 x 5", "15"},
    {27, 9, 36, "6 * 6", "9"},
    {30, 15, 24, "3 x 8", "15"},
    {32, 48, 8, "8", "6 * 8"},
    {36, 36, 12, "12", "6 * 6"},
    {40, 30, 16, "16", "5 x 6"},
    {45, 36, 15, "15", "6 * 6"},
    {48, 36, 16, "16", "6 * 6"},
    {50, 40, 15, "15", "5 x 8"},
    {54, 54, 12, "12", "3 * (3 * 6)"},
    {60, 48, 15, "15", "6 * 8"},
    {64, 48, 16, "16", "6 * 8"},
    {72, 36, 24, "3 x 8", "6 * 6"},
    {75, 60, 15, "15", "3 x 4 x 5"},
    {80, 60, 16, "16", "3 x 4 x 5"},
    {81, 36, 27, "3 * (3 * 3)", "6 * 6"},
    {90, 36, 30, "5 x 6", "6 * 6"},
    {96, 48, 24, "3 x 8", "6 * 8"},
    {100, 30, 40, "5 x 8", "5 x 6"},
    {108, 54, 24, "3 x 8", "3 * (3 * 6)"},
    {120, 48, 30, "5 x 6", "6 * 8"},
    {125, 50, 30, "5 x 6", "2 x (5 * 5)"},
    {128, 64, 24, "3 x 8", "8 * 8"},
    {135, 54, 30, "5 x 6", "3 * (3 * 6)"},
    {144, 36, 48, "6 * 8", "6 * 6"},
    {150, 60, 30, "5 x 6", "3 x 4 x 5"},
    {160, 48, 40, "5 x 8", "6 * 8"},
    {162, 54, 36, "6 * 6", "3 * (3 * 6)"},
    {180, 36, 60, "3 x 4 x 5", "6 * 6"},
    {192, 48, 48, "6 * 8", "6 * 8"},
    {200, 60, 40, "5 x 8", "3 x 4 x 5"},
    {216, 54, 48, "6 * 8", "3 * (3 * 6)"},
    {225, 45, 60, "3 x 4 x 5", "3 * (3 x 5)"},
    {240, 60, 48, "6 * 8", "3 x 4 x 5"},
    {243, 54, 54, "3 * (3 * 6)", "3 * (3 * 6)"},
    {250, 50, 60, "3 x 4 x 5", "2 x (5 * 5)"},
    {256, 48, 64, "8 * 8", "6 * 8"},
    {270, 54, 60, "3 x 4 x 5", "3 * (3 * 6)"},
};

const smo_tp_size_t *smo_tp_size(int prbs) {
  int i;

  for (i = 0; i < SMO_TP_SIZES; i++)
    if (sizes[i].prbs == prbs) return &sizes[i];
  return NULL;
}

int smo_tp_size_at(int index, int *prbs, int *m1, int *m2) {
  if (index < 0 || index >= SMO_TP_SIZES) return 0;
  *prbs = sizes[index].prbs;
  *m1 = sizes[index].m1;
  *m2 = sizes[index].m2;
  return 1;
}

/* Scratch layout: sixteen k1 of one row make a beat, and the column groups follow each other */

int64_t smo_tp_symbol_bytes(int prbs) {
  const smo_tp_size_t *size = smo_tp_size(prbs);

  if (!size) return 0;
  return 64 * (int64_t)size->m2 * ((size->m1 + 15) / 16);
}

int64_t smo_tp_sample_offset(int prbs, int k) {
  const smo_tp_size_t *size = smo_tp_size(prbs);
  int k1, k2;

  if (!size) return 0;
  k1 = k % size->m1;
  k2 = k / size->m1;
  return 64 * ((int64_t)size->m2 * (k1 / 16) + k2) + 4 * (k1 % 16);
}

/* binary32 helpers, one rounding each, subnormal results flushed to +0 */

static float flush(float v) {
  if (v != 0.0f && fabsf(v) < FLT_MIN) return 0.0f;
  return v;
}

static float fmul(float a, float b) { return flush(a * b); }
static float fadd(float a, float b) { return flush(a + b); }
static float fsub(float a, float b) { return flush(a - b); }

static float bits_float(uint32_t bits) {
  float v;
  memcpy(&v, &bits, 4);
  return v;
}

static int unbiased_exponent(float v) {
  uint32_t bits;
  memcpy(&bits, &v, 4);
  return (int)((bits >> 23) & 0xFF) - 127;
}

static int floor_half(int v) { return v >= 0 ? v / 2 : -((1 - v) / 2); }

static float rsqrt_any(float a) {
  int k;

  if (!(a > 0.0f) || a < FLT_MIN) return 0.0f;
  k = floor_half(unbiased_exponent(a));
  return flush(ldexpf(smo_rsqrt(ldexpf(a, -2 * k)), -k));
}

/* Scalars of a UE */

static const uint32_t lambda_cap_bits[4] = {0x47B504F3u, 0x4786EC81u, 0x476D028Cu, 0x475E85A9u};

float smo_tp_lambda_cap(int qm) {
  int index = qm <= 2 ? 0 : qm == 4 ? 1 : qm == 6 ? 2 : 3;
  return bits_float(lambda_cap_bits[index]);
}

void smo_tp_start(float lambda, int m, int *x0, int *el) {
  float lam_m = fmul(lambda, rsqrt_any((float)m));
  float lam_c = fmul(lam_m, bits_float(SMO_TP_KINV_BITS));
  int start;

  if (lam_c == 0.0f) {
    *x0 = 0;
    *el = 0;
    return;
  }
  *el = 14 - unbiased_exponent(lam_m);
  start = (int)floor(ldexp((double)lam_c, *el) + 0.5);
  *x0 = start > SMO_TP_UNIT_START ? SMO_TP_UNIT_START : start;
}

static void finish_scalars(int prbs, int qm, uint16_t llr_scale, float mubar, float ratio, smo_tp_scalars_t *out) {
  float k = fmul(smo_llr_constant(qm), ldexpf((float)llr_scale, -8));
  float cap = smo_tp_lambda_cap(qm);
  double rounded;

  out->mubar = mubar;
  out->sinr = fmul(mubar, ratio);
  out->lambda = fmul(k, ratio);
  if (out->lambda > cap) out->lambda = cap;
  rounded = floor((double)fmul(fmul(out->lambda, mubar), smo_beta_constant(qm)) + 0.5);
  out->beta = rounded > 262143.0 ? 262143u : (uint32_t)rounded;
  smo_tp_start(out->lambda, 12 * prbs, &out->x0, &out->el);
}

void smo_tp_scalars_exact(int prbs, const float *a, const int *erased, int qm, uint16_t llr_scale,
                          smo_tp_scalars_t *out) {
  float asum = 0.0f, rn, abar;
  int p, kept = 0;

  for (p = 0; p < prbs; p++) {
    asum = fadd(asum, erased[p] ? 1.0f : a[p]);
    if (!erased[p]) kept++;
  }
  rn = smo_recip((float)prbs);
  abar = fmul(asum, rn);

  /* With every PRB erased, abar is set to 1 rather than formed, because recip(N) lies below 1/N and the mean of
     N ones would report a SINR of a few millionths */
  if (abar > 1.0f || !kept) abar = 1.0f;
  finish_scalars(prbs, qm, llr_scale, fsub(1.0f, abar), smo_recip(abar), out);
}

void smo_tp_scalars_ssor(int prbs, const float *g, const float *v, const int *erased, int qm, uint16_t llr_scale,
                         smo_tp_scalars_t *out) {
  float gsum = 0.0f, qsum = 0.0f, vsum = 0.0f;
  float rn, mubar, spread, npi;
  int p;

  for (p = 0; p < prbs; p++) {
    if (erased[p]) continue;
    gsum = fadd(gsum, g[p]);
    qsum = fadd(qsum, fmul(g[p], g[p]));
    vsum = fadd(vsum, v[p]);
  }
  rn = smo_recip((float)prbs);
  mubar = fmul(gsum, rn);
  spread = fsub(fmul(qsum, rn), fmul(mubar, mubar));
  if (!(spread > 0.0f)) spread = 0.0f;
  npi = fadd(fmul(vsum, rn), spread);
  finish_scalars(prbs, qm, llr_scale, mubar, fmul(mubar, smo_recip(npi)), out);
}

/* Twiddle generator */

static const int32_t step_angle[16] = {536870912, 316933406, 167458907, 85004756, 42667331, 21354465,
                                       10679838,  5340245,   2670163,   1335087,  667544,   333772,
                                       166886,    83443,     41722,     20861};

static int64_t shift_right(int64_t v, int s) { return v >= 0 ? v >> s : -((-v - 1) >> s) - 1; }

uint32_t smo_tp_angle_step(int m) { return (uint32_t)(((1ull << 33) + (uint64_t)m) / (2ull * (uint64_t)m)); }

void smo_tp_twiddle(int m, int start, int j, int32_t *re, int32_t *im) {
  uint32_t angle = (uint32_t)((uint64_t)j * smo_tp_angle_step(m));
  uint64_t shifted = (uint64_t)angle + (1u << 29);
  int quarter = (int)((shifted >> 30) & 3);
  int64_t z = (int64_t)(shifted & ((1u << 30) - 1)) - (1 << 29);
  int64_t x = 16 * (int64_t)start, y = 0;
  int64_t tr, ti, t;
  int i;

  for (i = 0; i < 16; i++) {
    int64_t xs = shift_right(x, i), ys = shift_right(y, i);
    if (z >= 0) {
      x -= ys;
      y += xs;
      z -= step_angle[i];
    } else {
      x += ys;
      y -= xs;
      z += step_angle[i];
    }
    if (x < -(1 << 19) || x >= (1 << 19) || y < -(1 << 19) || y >= (1 << 19))
      smo_range_error("twiddle rotation leaves 20 bits", (long)(llabs(x) > llabs(y) ? x : y));
    if (z < -(1ll << 30) || z >= (1ll << 30)) smo_range_error("twiddle angle leaves 31 bits", (long)z);
  }
  tr = smo_rnd(x, 4);
  ti = smo_rnd(y, 4);
  for (i = 0; i < quarter; i++) {
    t = tr;
    tr = -ti;
    ti = t;
  }
  *re = (int32_t)tr;
  *im = (int32_t)ti;
}

/* Plans */

enum { PLAN_LEAF, PLAN_SPLIT, PLAN_PRIME };

typedef struct plan {
  int kind;
  int points;
  const struct plan *first;
  const struct plan *second;
} plan_t;

typedef struct {
  plan_t nodes[16];
  int used;
  const char *text;
} plan_pool_t;

static const plan_t *parse_plan(plan_pool_t *pool);

static void skip_spaces(plan_pool_t *pool) {
  while (*pool->text == ' ') pool->text++;
}

static const plan_t *parse_term(plan_pool_t *pool) {
  const plan_t *inner;
  plan_t *leaf;

  skip_spaces(pool);
  if (*pool->text == '(') {
    pool->text++;
    inner = parse_plan(pool);
    skip_spaces(pool);
    if (*pool->text != ')') return NULL;
    pool->text++;
    return inner;
  }
  if (*pool->text < '0' || *pool->text > '9' || pool->used == 16) return NULL;
  leaf = &pool->nodes[pool->used++];
  leaf->kind = PLAN_LEAF;
  leaf->points = 0;
  while (*pool->text >= '0' && *pool->text <= '9') leaf->points = 10 * leaf->points + *pool->text++ - '0';
  leaf->first = leaf->second = NULL;
  return leaf;
}

/* A chain splits its first factor against the rest */
static const plan_t *parse_plan(plan_pool_t *pool) {
  const plan_t *first = parse_term(pool);
  plan_t *node;
  char op;

  skip_spaces(pool);
  op = *pool->text;
  if (!first || (op != 'x' && op != '*')) return first;
  pool->text++;
  if (pool->used == 16) return NULL;
  node = &pool->nodes[pool->used++];
  node->kind = op == 'x' ? PLAN_PRIME : PLAN_SPLIT;
  node->first = first;
  node->second = parse_plan(pool);
  if (!node->second) return NULL;
  node->points = first->points * node->second->points;
  return node;
}

/* Leaf coefficients, rounded from the exact cosine and sine */

static int32_t leaf_coef[17][16][2];
static int leaf_ready[17];

static void make_leaf(int r) {
  int t;

  for (t = 0; t < r; t++) {
    double angle = 2.0 * 3.14159265358979323846 * t / r;
    leaf_coef[r][t][0] = (int32_t)floor(16384.0 * cos(angle) + 0.5);
    leaf_coef[r][t][1] = (int32_t)floor(16384.0 * sin(angle) + 0.5);
  }
  leaf_ready[r] = 1;
}

/* Leaf shifts and end scale of every block of the last symbol, for the error bound of the model's own check */
#define TRACE_BLOCKS (4 + 64)
#define TRACE_STEPS 8

static int trace_block;
static int trace_steps[TRACE_BLOCKS];
static int trace_shift[TRACE_BLOCKS][TRACE_STEPS];
static int trace_sigma[TRACE_BLOCKS];

int smo_tp_trace(int block, int *shifts, int *sigma) {
  int i;

  if (block < 0 || block >= TRACE_BLOCKS) return -1;
  for (i = 0; i < trace_steps[block]; i++) shifts[i] = trace_shift[block][i];
  *sigma = trace_sigma[block];
  return trace_steps[block];
}

static int leaf_guard(int r) { return r == 2 ? 1 : r <= 5 ? 2 : r <= 11 ? 3 : 4; }

/* A block: count vectors of one length, stored one after the other, with one scale */
typedef struct {
  int64_t *re;
  int64_t *im;
  int count;
  int sigma;
} block_t;

typedef struct {
  int m;
} pass_ctx_t;

static int block_bits(const block_t *b, int points) {
  uint64_t largest = 0;
  int i, total = b->count * points;

  for (i = 0; i < total; i++) {
    if ((uint64_t)llabs(b->re[i]) > largest) largest = (uint64_t)llabs(b->re[i]);
    if ((uint64_t)llabs(b->im[i]) > largest) largest = (uint64_t)llabs(b->im[i]);
  }
  return smo_bit_length(largest);
}

static void leaf_step(block_t *b, int r, int last) {
  int64_t out_re[16], out_im[16];
  int shift = block_bits(b, r) + leaf_guard(r);
  int c, n, k;

  if (!leaf_ready[r]) make_leaf(r);
  for (c = 0; c < b->count; c++) {
    int64_t *vre = b->re + (int64_t)c * r, *vim = b->im + (int64_t)c * r;
    for (n = 0; n < r; n++) {
      int64_t sre = 0, sim = 0;
      for (k = 0; k < r; k++) {
        int64_t cr = leaf_coef[r][n * k % r][0], ci = leaf_coef[r][n * k % r][1];
        sre += cr * vre[k] - ci * vim[k];
        sim += cr * vim[k] + ci * vre[k];
      }
      out_re[n] = last ? sre : smo_rnd(sre, shift);
      out_im[n] = last ? sim : smo_rnd(sim, shift);
      if (!last && out_re[n] * out_re[n] + out_im[n] * out_im[n] > (1ll << 30))
        smo_range_error("IDFT leaf output above 2^15", (long)(llabs(out_re[n]) > llabs(out_im[n]) ? out_re[n]
                                                                                                     : out_im[n]));
    }
    memcpy(vre, out_re, (size_t)r * sizeof(int64_t));
    memcpy(vim, out_im, (size_t)r * sizeof(int64_t));
  }
  b->sigma += last ? 14 : 14 - shift;
  if (trace_steps[trace_block] < TRACE_STEPS) trace_shift[trace_block][trace_steps[trace_block]++] = last ? 0 : shift;
  trace_sigma[trace_block] = b->sigma;
}

static void twiddle_product(int64_t *re, int64_t *im, int32_t tre, int32_t tim) {
  int64_t pr = *re * tre - *im * tim, pi = *re * tim + *im * tre;
  int64_t r = smo_rnd(pr, 15), i = smo_rnd(pi, 15);

  if (llabs(r) > 32767 || llabs(i) > 32767)
    smo_range_error("IDFT twiddle step saturates", (long)(llabs(r) > llabs(i) ? r : i));
  *re = smo_sat(r, 16);
  *im = smo_sat(i, 16);
}

static void run_plan(const plan_t *plan, block_t *b, const pass_ctx_t *ctx, int last) {
  int points = plan->points, f, s, c, kf, ks, n;
  int64_t *grid_re, *grid_im;
  block_t part;

  if (plan->kind == PLAN_LEAF) {
    leaf_step(b, points, last);
    return;
  }
  f = plan->first->points;
  s = plan->second->points;
  grid_re = (int64_t *)malloc((size_t)b->count * points * sizeof(int64_t));
  grid_im = (int64_t *)malloc((size_t)b->count * points * sizeof(int64_t));

  /* Columns over kf, one per ks */
  for (c = 0; c < b->count; c++)
    for (ks = 0; ks < s; ks++)
      for (kf = 0; kf < f; kf++) {
        int64_t at = (int64_t)c * points +
                     (plan->kind == PLAN_SPLIT ? ks + s * kf : ((int64_t)s * kf + (int64_t)f * ks) % points);
        int64_t to = ((int64_t)c * s + ks) * f + kf;
        grid_re[to] = b->re[at];
        grid_im[to] = b->im[at];
      }
  part.re = grid_re;
  part.im = grid_im;
  part.count = b->count * s;
  part.sigma = b->sigma;
  run_plan(plan->first, &part, ctx, 0);

  /* Twiddles of a Cooley-Tukey split, and rows over ks, one per nf */
  for (c = 0; c < b->count; c++)
    for (kf = 0; kf < f; kf++)
      for (ks = 0; ks < s; ks++) {
        int64_t from = ((int64_t)c * s + ks) * f + kf;
        int64_t to = ((int64_t)c * f + kf) * s + ks;
        b->re[to] = grid_re[from];
        b->im[to] = grid_im[from];
        if (plan->kind == PLAN_SPLIT) {
          int32_t tre, tim;
          smo_tp_twiddle(ctx->m, SMO_TP_UNIT_START, (kf * ks % points) * (ctx->m / points), &tre, &tim);
          twiddle_product(&b->re[to], &b->im[to], tre, tim);
        }
      }
  part.re = b->re;
  part.im = b->im;
  part.count = b->count * f;
  run_plan(plan->second, &part, ctx, last);
  b->sigma = part.sigma;

  /* Row nf, column ns back to the output index */
  memcpy(grid_re, b->re, (size_t)b->count * points * sizeof(int64_t));
  memcpy(grid_im, b->im, (size_t)b->count * points * sizeof(int64_t));
  for (c = 0; c < b->count; c++)
    for (n = 0; n < points; n++) {
      int nf = n % f;
      int ns = plan->kind == PLAN_SPLIT ? n / f : n % s;
      int64_t from = ((int64_t)c * f + nf) * s + ns;
      b->re[(int64_t)c * points + n] = grid_re[from];
      b->im[(int64_t)c * points + n] = grid_im[from];
    }
  free(grid_re);
  free(grid_im);
}

static int32_t shift_out(int64_t acc, int s) {
  if (s >= 0) return (int32_t)smo_sat(smo_rnd(acc, s > 62 ? 62 : s), 18);
  if (-s > 24) s = -24;
  return (int32_t)smo_sat(acc * ((int64_t)1 << -s), 18);
}

/* One data symbol: q and w hold I, Q of frequency index k = k1 + M1 k2 (w of (k1, n2) at k1 + M1 n2), x of time
   index n. w may be NULL. Returns 0 for a size without a plan. */
int smo_tp_idft(int prbs, int x0, int el, const int16_t *q, int32_t *x, int16_t *w) {
  const smo_tp_size_t *size = smo_tp_size(prbs);
  plan_pool_t pool1, pool2;
  const plan_t *plan1 = NULL, *plan2;
  pass_ctx_t ctx;
  int64_t *mid_re, *mid_im;
  int *mid_sigma;
  int m1, m2, m, groups, smin = 0, g, k1, k2, n1, n2;
  int64_t vec_re[64], vec_im[64];
  block_t b;

  if (!size) return 0;
  m1 = size->m1;
  m2 = size->m2;
  m = m1 * m2;
  groups = (m1 + 15) / 16;
  ctx.m = m;
  memset(&pool1, 0, sizeof(pool1));
  memset(&pool2, 0, sizeof(pool2));
  pool2.text = size->pass2;
  plan2 = parse_plan(&pool2);
  if (m2 > 1) {
    pool1.text = size->pass1;
    plan1 = parse_plan(&pool1);
  }
  if (!plan2 || plan2->points != m1 || (m2 > 1 && (!plan1 || plan1->points != m2))) return 0;

  mid_re = (int64_t *)calloc((size_t)m, sizeof(int64_t));
  mid_im = (int64_t *)calloc((size_t)m, sizeof(int64_t));
  mid_sigma = (int *)calloc((size_t)groups, sizeof(int));

  /* First pass, one panel of sixteen k1 at a time, ending with the UE's twiddles */
  for (g = 0; g < groups; g++) {
    int first = 16 * g, count = m1 - first < 16 ? m1 - first : 16;
    int64_t panel_re[16 * 64], panel_im[16 * 64];
    int c;

    for (c = 0; c < count; c++)
      for (k2 = 0; k2 < m2; k2++) {
        int k = first + c + m1 * k2;
        panel_re[c * m2 + k2] = q[2 * k];
        panel_im[c * m2 + k2] = q[2 * k + 1];
      }
    b.re = panel_re;
    b.im = panel_im;
    b.count = count;
    b.sigma = 0;
    trace_block = g;
    trace_steps[g] = 0;
    if (m2 > 1) run_plan(plan1, &b, &ctx, 0);
    for (c = 0; c < count; c++)
      for (n2 = 0; n2 < m2; n2++) {
        int32_t tre, tim;
        k1 = first + c;
        smo_tp_twiddle(m, x0, (int)((int64_t)n2 * k1 % m), &tre, &tim);
        twiddle_product(&panel_re[c * m2 + n2], &panel_im[c * m2 + n2], tre, tim);
        mid_re[k1 + m1 * n2] = panel_re[c * m2 + n2];
        mid_im[k1 + m1 * n2] = panel_im[c * m2 + n2];
        if (w) {
          w[2 * (k1 + m1 * n2)] = (int16_t)panel_re[c * m2 + n2];
          w[2 * (k1 + m1 * n2) + 1] = (int16_t)panel_im[c * m2 + n2];
        }
      }
    mid_sigma[g] = b.sigma + el - 15;
    trace_sigma[g] = mid_sigma[g];
    if (g == 0 || mid_sigma[g] < smin) smin = mid_sigma[g];
  }

  /* Second pass, one vector of M1 points per n2, aligned to the smallest panel scale */
  for (n2 = 0; n2 < m2; n2++) {
    for (k1 = 0; k1 < m1; k1++) {
      int shift = mid_sigma[k1 / 16] - smin;
      vec_re[k1] = smo_rnd(mid_re[k1 + m1 * n2], shift);
      vec_im[k1] = smo_rnd(mid_im[k1 + m1 * n2], shift);
    }
    b.re = vec_re;
    b.im = vec_im;
    b.count = 1;
    b.sigma = smin;
    trace_block = 4 + n2;
    trace_steps[trace_block] = 0;
    run_plan(plan2, &b, &ctx, 1);
    for (n1 = 0; n1 < m1; n1++) {
      int n = m2 * n1 + n2;
      x[2 * n] = shift_out(vec_re[n1], b.sigma + 13);
      x[2 * n + 1] = shift_out(vec_im[n1], b.sigma + 13);
    }
  }

  free(mid_re);
  free(mid_im);
  free(mid_sigma);
  return 1;
}

/* LLRs and EVM sample of one time sample; sample is -1 when beta is 0. Returns the LLR count. */
int smo_tp_demap(int qm, uint32_t beta, int n, int32_t xre, int32_t xim, int8_t *llr, int *sample) {
  int8_t llr_re[4], llr_im[4];
  int half, b, qre, qim;

  if (qm == 1) {
    int64_t soft = (n & 1) ? (int64_t)xim - xre : (int64_t)xre + xim;
    int bit = soft < 0;
    int64_t level_re = (n & 1) ? -1 : 1, level_im = 1;
    int64_t e_re, e_im, q_re, q_im;

    llr[0] = (int8_t)smo_sat(soft, 8);
    *sample = -1;
    if (!beta) return 1;
    if (bit) {
      level_re = -level_re;
      level_im = -level_im;
    }
    e_re = 2 * (int64_t)xre - level_re * beta;
    e_im = 2 * (int64_t)xim - level_im * beta;
    q_re = 32 * llabs(e_re) / beta;
    q_im = 32 * llabs(e_im) / beta;
    if (q_re > 63) q_re = 63;
    if (q_im > 63) q_im = 63;
    *sample = (int)(q_re * q_re + q_im * q_im);
    return 1;
  }

  half = smo_llr_axis(qm, beta, xre, llr_re);
  smo_llr_axis(qm, beta, xim, llr_im);
  for (b = 0; b < half; b++) {
    llr[2 * b] = llr_re[b];
    llr[2 * b + 1] = llr_im[b];
  }
  qre = smo_evm_axis(qm, beta, xre);
  qim = smo_evm_axis(qm, beta, xim);
  *sample = qre < 0 ? -1 : qre * qre + qim * qim;
  return 2 * half;
}
