/* Reference model of a precoding job, written from doc/precoder.rst and the precoding parts of doc/interface.rst */
#include <float.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smo_arith.h"
#include "smo_mem.h"
#include "smo_prec_model.h"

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

#define BASE_MASK 0xFFFFFFFFFFC0ull
#define MAX_GROUPS 64
#define MAX_UES 32
#define MAX_PRB 273
#define GRID_RUN_BYTES 1536
#define LAYER_TILE_BYTES 384

enum { STATUS_OK = 0, STATUS_DESC_ERROR = 1, STATUS_UNSUPPORTED = 5 };

enum {
  RULE_GROUP_COUNT = 1,
  RULE_UE_COUNT = 2,
  RULE_GROUP_NO_PRB = 3,
  RULE_GROUP_UE_COUNT = 4,
  RULE_GROUP_ORDER = 5,
  RULE_PRB_RANGE = 6,
  RULE_UE_INDEX = 7,
  RULE_UE_REPEATED = 8,
  RULE_GROUP_LAYERS = 9,
  RULE_UE_LAYERS = 10,
  RULE_TOTAL_LAYERS = 13,
  RULE_OMEGA = 14,
  RULE_SWEEPS = 15,
  RULE_NO_SYMBOL = 16,
  RULE_JOB_TYPE = 17,
  RULE_ALPHA = 18,
  RULE_PRECODE_SSOR = 19,
  RULE_GRID_STRIDE = 20
};

typedef struct {
  uint64_t symbols_base;
  uint64_t chan_base;
  uint32_t alpha_bits;
  int out_shift;
  uint64_t group_base;
  uint64_t ue_base;
  uint64_t grid_base;
  uint32_t symbols_stride;
  uint32_t port_mask;
  uint16_t symbol_mask;
  int n_groups;
  int n_ues;
  int job_type;
  int ssor;
  int sweeps;
  int omega;
  uint32_t grid_stride;
} prec_desc_t;

typedef struct {
  int first_prb;
  int prb_count;
  int n_ue;
  int ue[8];
} prec_group_t;

/* Trace of the last job, for the checks */
typedef struct {
  int layers;
  int32_t w16[SMO_LAYERS][2 * SMO_PORTS];
  int32_t wn[SMO_LAYERS][2 * SMO_PORTS];
  int64_t norm[SMO_LAYERS];
  uint32_t g_bits[SMO_LAYERS];
  int32_t q[SMO_LAYERS];
  int32_t t[SMO_LAYERS];
  int32_t erased[SMO_LAYERS];
} prec_trace_t;

static prec_trace_t *trace;
static int trace_count;
static smo_prec_result_t last_result;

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

/* RSQRT of the scalar service, for a positive normal x */
static float rsqrt_any(float x) {
  int exponent = (int)((float_bits(x) >> 23) & 0xFF) - 127;
  int k = exponent >= 0 ? exponent / 2 : -((1 - exponent) / 2);
  return ldexpf(smo_rsqrt(ldexpf(x, -2 * k)), -k);
}

/* Memory fields */

static uint16_t get16(const uint8_t *b) { return (uint16_t)(b[0] | (b[1] << 8)); }
static uint32_t get32(const uint8_t *b) { return (uint32_t)get16(b) | ((uint32_t)get16(b + 2) << 16); }
static uint64_t get64(const uint8_t *b) { return (uint64_t)get32(b) | ((uint64_t)get32(b + 4) << 32); }

static void parse_desc(const uint8_t *b, prec_desc_t *d) {
  uint64_t noise = get64(b + 0x10);

  d->symbols_base = get64(b + 0x00) & BASE_MASK;
  d->chan_base = get64(b + 0x08) & BASE_MASK;
  d->alpha_bits = (uint32_t)noise;
  d->out_shift = (int)((noise >> 32) & 0xF);
  d->group_base = get64(b + 0x18) & BASE_MASK;
  d->ue_base = get64(b + 0x20) & BASE_MASK;
  d->grid_base = get64(b + 0x28) & BASE_MASK;
  d->symbols_stride = get32(b + 0x30) & ~63u;
  d->port_mask = get32(b + 0x34);
  d->symbol_mask = get16(b + 0x38) & 0x3FFF;
  d->n_groups = b[0x3A];
  d->n_ues = b[0x3B];
  d->job_type = b[0x3C] & 3;
  d->ssor = (b[0x3C] >> 2) & 1;
  d->sweeps = (b[0x3C] >> 4) & 7;
  d->omega = b[0x3D];
  d->grid_stride = 64u * get16(b + 0x3E);
}

static void parse_group(const uint8_t *b, prec_group_t *g) {
  int i;

  g->first_prb = get16(b);
  g->prb_count = get16(b + 2);
  g->n_ue = b[4];
  for (i = 0; i < 8; i++) g->ue[i] = b[8 + i];
}

/* Validation steps, each giving the mask of its failing rules */

static uint32_t check_desc(const prec_desc_t *d) {
  uint32_t mask = 0;
  int alpha_exponent = (int)((d->alpha_bits >> 23) & 0xFF);

  if (d->n_groups == 0 || d->n_groups > MAX_GROUPS) mask |= 1u << RULE_GROUP_COUNT;
  if (d->n_ues == 0 || d->n_ues > MAX_UES) mask |= 1u << RULE_UE_COUNT;
  if (d->ssor && d->omega == 0) mask |= 1u << RULE_OMEGA;
  if (d->ssor && (d->sweeps == 0 || d->sweeps > 4)) mask |= 1u << RULE_SWEEPS;
  if (d->symbol_mask == 0) mask |= 1u << RULE_NO_SYMBOL;
  if ((d->alpha_bits >> 31) || alpha_exponent < 127 || alpha_exponent > 190) mask |= 1u << RULE_ALPHA;
  if (d->ssor) mask |= 1u << RULE_PRECODE_SSOR;
  return mask;
}

static uint32_t check_ues(const int *layers, int n_ues) {
  uint32_t mask = 0;
  int total = 0;
  int u;

  for (u = 0; u < n_ues; u++) {
    if (layers[u] == 0 || layers[u] > 8) mask |= 1u << RULE_UE_LAYERS;
    total += layers[u];
  }
  if (total > 64) mask |= 1u << RULE_TOTAL_LAYERS;
  return mask;
}

static uint32_t check_groups(const prec_group_t *groups, int n_groups, const int *layers, int n_ues) {
  uint32_t mask = 0;
  int g, i, k;

  for (g = 0; g < n_groups; g++) {
    const prec_group_t *gr = &groups[g];
    int listed = gr->n_ue < 8 ? gr->n_ue : 8;
    int sum = 0;
    if (gr->prb_count == 0) mask |= 1u << RULE_GROUP_NO_PRB;
    if (gr->n_ue == 0 || gr->n_ue > 8) mask |= 1u << RULE_GROUP_UE_COUNT;
    if (g > 0 && gr->first_prb < groups[g - 1].first_prb + groups[g - 1].prb_count) mask |= 1u << RULE_GROUP_ORDER;
    if (gr->first_prb + gr->prb_count > MAX_PRB) mask |= 1u << RULE_PRB_RANGE;
    for (i = 0; i < listed; i++) {
      if (gr->ue[i] >= n_ues) {
        mask |= 1u << RULE_UE_INDEX;
        continue;
      }
      for (k = 0; k < i; k++)
        if (gr->ue[k] == gr->ue[i]) mask |= 1u << RULE_UE_REPEATED;
      sum += layers[gr->ue[i]];
    }
    if (sum > 8) mask |= 1u << RULE_GROUP_LAYERS;
  }
  return mask;
}

static int lowest_rule(uint32_t mask) {
  int rule;
  for (rule = 1; rule < 32; rule++)
    if ((mask >> rule) & 1) return rule;
  return 0;
}

/* Factorization of A_a = G' 2^-2E + alpha I and the rows of M = diag(1/a) A_a^-1 */

typedef struct {
  int em[SMO_LAYERS];
  int erased[SMO_LAYERS];
  int64_t m16[SMO_LAYERS][SMO_LAYERS][2];
} prec_ldl_t;

static void factor_prb(int n, const smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *col_shift,
                       float alpha, prec_ldl_t *out) {
  cfloat_t s[SMO_LAYERS][SMO_LAYERS];
  cfloat_t neg[SMO_LAYERS][SMO_LAYERS];
  cfloat_t z[SMO_LAYERS][SMO_LAYERS];
  cfloat_t pz[SMO_LAYERS][SMO_LAYERS];
  cfloat_t b[SMO_LAYERS][SMO_LAYERS];
  float m[SMO_LAYERS][SMO_LAYERS][2];
  smo_cint_t m16[SMO_LAYERS][SMO_LAYERS];
  float a_diag[SMO_LAYERS];
  float r[SMO_LAYERS];
  float a[SMO_LAYERS];
  float lambda[SMO_LAYERS];
  float scale_2e = ldexpf(1.0f, -2 * e);
  float ceiling = smo_recip(alpha);
  int unreliable = -1;
  int i, j, k, t;

  memset(out, 0, sizeof(*out));
  memset(s, 0, sizeof(s));
  memset(neg, 0, sizeof(neg));
  memset(z, 0, sizeof(z));
  memset(m, 0, sizeof(m));

  /* Conversion, alpha on the diagonal */
  for (i = 0; i < n; i++) {
    a_diag[i] = fadd(fmul((float)gram[i][i].re, scale_2e), alpha);
    s[i][i].re = a_diag[i];
    for (j = i + 1; j < n; j++) {
      s[i][j].re = fmul((float)gram[i][j].re, scale_2e);
      s[i][j].im = fmul((float)gram[i][j].im, scale_2e);
    }
  }

  /* LDL^H with the pivot floor at alpha */
  for (j = 0; j < n; j++) {
    float p = s[j][j].re;
    if (!(fmul(p, 4096.0f) >= a_diag[j]) || p <= 0.0f) unreliable = j;
    r[j] = smo_recip(p >= alpha ? p : alpha);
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

  /* Per-layer scalars */
  for (i = 0; i < n; i++) {
    float floor_a = smo_recip(a_diag[i]);
    float ai = b[i][i].re;
    if (ai < floor_a) ai = floor_a;
    if (ai > ceiling) ai = ceiling;
    a[i] = ai;
    out->erased[i] = i <= unreliable;
    lambda[i] = out->erased[i] ? 0.0f : smo_recip(ai);
  }

  /* Rows of M, each with its own exponent */
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      cfloat_t v = {0.0f, 0.0f};
      if (i < j)
        v = cscale(b[i][j], lambda[i]);
      else if (i > j)
        v = cscale(cconj(b[j][i]), lambda[i]);
      else
        v.re = fmul(lambda[i], a[i]);
      m[i][j][0] = v.re;
      m[i][j][1] = v.im;
    }
  smo_m_rows(n, (const float(*)[SMO_LAYERS][2])m, col_shift, out->em, m16);
  for (i = 0; i < SMO_LAYERS; i++)
    for (j = 0; j < SMO_LAYERS; j++) {
      out->m16[i][j][0] = m16[i][j].re;
      out->m16[i][j][1] = m16[i][j].im;
    }
}

/* Weights, norms and the normalized weights Wn of one PRB */

static void normalize_prb(int n, const prec_ldl_t *ldl, const int64_t hm[SMO_PORTS][SMO_LAYERS][2],
                          const int *col_shift, prec_trace_t *tr) {
  int i, j, p;

  tr->layers = n;
  for (i = 0; i < n; i++) {
    int64_t wm[SMO_PORTS][2];
    uint64_t largest = 0;
    int sw;
    int64_t norm = 0;

    for (p = 0; p < SMO_PORTS; p++) {
      int64_t re = 0, im = 0;
      for (j = 0; j < n; j++) {
        int64_t mr = ldl->m16[i][j][0], mi = ldl->m16[i][j][1];
        int64_t hr = hm[p][j][0] * (1 << col_shift[j]), hi = -hm[p][j][1] * (1 << col_shift[j]);
        re += mr * hr - mi * hi;
        im += mr * hi + mi * hr;
      }
      wm[p][0] = re;
      wm[p][1] = im;
      if ((uint64_t)llabs(re) > largest) largest = (uint64_t)llabs(re);
      if ((uint64_t)llabs(im) > largest) largest = (uint64_t)llabs(im);
    }
    sw = smo_bit_length(largest) > 15 ? smo_bit_length(largest) - 15 : 0;
    for (p = 0; p < SMO_PORTS; p++) {
      int64_t re = smo_sat(smo_rnd(wm[p][0], sw), 16);
      int64_t im = smo_sat(smo_rnd(wm[p][1], sw), 16);
      tr->w16[i][2 * p] = (int32_t)re;
      tr->w16[i][2 * p + 1] = (int32_t)im;
      norm += re * re + im * im;
    }

    tr->norm[i] = norm;
    tr->erased[i] = ldl->erased[i];
    tr->g_bits[i] = 0;
    tr->q[i] = 0;
    tr->t[i] = 0;
    if (norm > 0) {
      uint32_t g = float_bits(rsqrt_any((float)norm));
      uint32_t significand = (g & 0x7FFFFFu) | 0x800000u;
      uint32_t q = (significand + 256u) >> 9;
      tr->g_bits[i] = g;
      tr->q[i] = (int32_t)(q > 32767u ? 32767u : q);
      tr->t[i] = -((int32_t)((g >> 23) & 0xFF) - 127) - 1;
    }
    for (p = 0; p < 2 * SMO_PORTS; p++) {
      int64_t v = (int64_t)tr->w16[i][p] * tr->q[i];
      v = tr->t[i] >= 0 ? smo_rnd(v, tr->t[i]) : v * ((int64_t)1 << -tr->t[i]);
      tr->wn[i][p] = (int32_t)smo_sat(v, 16);
    }
  }
}

/* Grid of one job that passed validation */

static void run_grid(const prec_desc_t *d, const prec_group_t *groups, const int *layers, smo_prec_result_t *out) {
  float alpha = bits_float(d->alpha_bits);
  int symbols[SMO_PREC_SYMBOLS];
  int n_symbols = 0;
  int first = groups[0].first_prb;
  int end = groups[d->n_groups - 1].first_prb + groups[d->n_groups - 1].prb_count;
  int total_prbs = 0;
  int seq = 0;
  int g, l, s;

  for (l = 0; l < SMO_PREC_SYMBOLS; l++)
    if ((d->symbol_mask >> l) & 1) symbols[n_symbols++] = l;
  for (g = 0; g < d->n_groups; g++) total_prbs += groups[g].prb_count;

  out->n_ranges = n_symbols;
  for (s = 0; s < n_symbols; s++) {
    smo_prec_range_t *r = &out->ranges[s];
    r->base = d->grid_base + (uint64_t)symbols[s] * d->grid_stride + (uint64_t)first * GRID_RUN_BYTES;
    r->size = (uint64_t)(end - first) * GRID_RUN_BYTES;
    r->bytes = (uint8_t *)calloc(r->size, 1);
    r->written = (uint8_t *)calloc(r->size, 1);
  }
  out->grid_bytes = (uint32_t)((uint64_t)total_prbs * n_symbols * GRID_RUN_BYTES);

  free(trace);
  trace = (prec_trace_t *)calloc((size_t)total_prbs, sizeof(prec_trace_t));
  trace_count = total_prbs;

  for (g = 0; g < d->n_groups; g++) {
    const prec_group_t *gr = &groups[g];
    int n = 0;
    int prb, i;

    for (i = 0; i < gr->n_ue; i++) n += layers[gr->ue[i]];

    for (prb = gr->first_prb; prb < gr->first_prb + gr->prb_count; prb++, seq++) {
      uint8_t raw[1024];
      int16_t flat[SMO_PORTS * SMO_LAYERS * 2];
      int64_t hm[SMO_PORTS][SMO_LAYERS][2];
      smo_cint_t gram[SMO_LAYERS][SMO_LAYERS];
      prec_ldl_t ldl;
      prec_trace_t *tr = &trace[seq];
      int16_t hm16[SMO_PORTS][SMO_LAYERS][2];
      int col_shift[SMO_LAYERS];
      int eh, j, p, count = 0;

      /* Channel tile: disabled ports zero, one exponent, no whitening */
      smo_mem_read(d->chan_base + (uint64_t)prb * 1024, raw, (size_t)n * 128);
      memset(hm, 0, sizeof(hm));
      for (j = 0; j < n; j++)
        for (p = 0; p < SMO_PORTS; p++) {
          int on = (d->port_mask >> p) & 1;
          hm[p][j][0] = on ? (int16_t)get16(raw + j * 128 + p * 4) : 0;
          hm[p][j][1] = on ? (int16_t)get16(raw + j * 128 + p * 4 + 2) : 0;
          flat[count++] = (int16_t)hm[p][j][0];
          flat[count++] = (int16_t)hm[p][j][1];
        }
      eh = smo_tile_exponent(flat, count);
      memset(hm16, 0, sizeof(hm16));
      for (j = 0; j < n; j++)
        for (p = 0; p < SMO_PORTS; p++) {
          hm[p][j][0] *= (int64_t)1 << eh;
          hm[p][j][1] *= (int64_t)1 << eh;
          hm16[p][j][0] = (int16_t)hm[p][j][0];
          hm16[p][j][1] = (int16_t)hm[p][j][1];
        }
      smo_column_shifts(n, (const int16_t(*)[SMO_LAYERS][2])hm16, col_shift);

      memset(gram, 0, sizeof(gram));
      for (i = 0; i < n; i++)
        for (j = i; j < n; j++) {
          int64_t re = 0, im = 0;
          for (p = 0; p < SMO_PORTS; p++) {
            int64_t ar = hm[p][i][0], ai = hm[p][i][1], br = hm[p][j][0], bi = hm[p][j][1];
            re += ar * br + ai * bi;
            im += ar * bi - ai * br;
          }
          gram[i][j].re = re;
          gram[i][j].im = im;
        }

      factor_prb(n, gram, eh, col_shift, alpha, &ldl);
      normalize_prb(n, &ldl, hm, col_shift, tr);

      /* Transposed apply of every symbol of the mask */
      for (s = 0; s < n_symbols; s++) {
        uint8_t sym[LAYER_TILE_BYTES];
        smo_prec_range_t *r = &out->ranges[s];
        uint64_t offset = (uint64_t)(prb - first) * GRID_RUN_BYTES;
        int k;

        smo_mem_read(d->symbols_base + (uint64_t)symbols[s] * d->symbols_stride + (uint64_t)prb * LAYER_TILE_BYTES,
                     sym, sizeof(sym));
        for (k = 0; k < SMO_RE_PER_PRB; k++)
          for (p = 0; p < SMO_PORTS; p++) {
            int64_t are = 0, aim = 0;
            int64_t xr, xi;
            uint8_t *o = r->bytes + offset + 128 * k + 4 * p;
            for (i = 0; i < n; i++) {
              int64_t sr = (int16_t)get16(sym + 32 * k + 4 * i);
              int64_t si = (int16_t)get16(sym + 32 * k + 4 * i + 2);
              int64_t wr = tr->wn[i][2 * p], wi = tr->wn[i][2 * p + 1];
              are += wr * sr - wi * si;
              aim += wr * si + wi * sr;
            }
            xr = smo_sat(smo_rnd(are, 15 + d->out_shift), 16);
            xi = smo_sat(smo_rnd(aim, 15 + d->out_shift), 16);
            o[0] = (uint8_t)(xr & 0xFF);
            o[1] = (uint8_t)((xr >> 8) & 0xFF);
            o[2] = (uint8_t)(xi & 0xFF);
            o[3] = (uint8_t)((xi >> 8) & 0xFF);
          }
        memset(r->written + offset, 1, GRID_RUN_BYTES);
      }
    }
  }
}

void smo_prec_job(uint64_t desc_addr, smo_prec_result_t *out) {
  uint8_t raw[MAX_GROUPS * 16];
  prec_desc_t d;
  prec_group_t groups[MAX_GROUPS];
  int layers[MAX_UES];
  uint32_t mask;
  int i;

  memset(out, 0, sizeof(*out));
  memset(&last_result, 0, sizeof(last_result));
  free(trace);
  trace = NULL;
  trace_count = 0;

  smo_mem_read(desc_addr & BASE_MASK, raw, 64);
  parse_desc(raw, &d);

  /* Descriptor, UE table, group table, grid stride */
  mask = check_desc(&d);
  if (!mask) {
    smo_mem_read(d.ue_base, raw, (size_t)d.n_ues * 16);
    for (i = 0; i < d.n_ues; i++) layers[i] = raw[16 * i + 0xA];
    mask = check_ues(layers, d.n_ues);
  }
  if (!mask) {
    smo_mem_read(d.group_base, raw, (size_t)d.n_groups * 16);
    for (i = 0; i < d.n_groups; i++) parse_group(raw + 16 * i, &groups[i]);
    mask = check_groups(groups, d.n_groups, layers, d.n_ues);
  }
  if (!mask && (d.symbol_mask & (d.symbol_mask - 1))) {
    int end = groups[d.n_groups - 1].first_prb + groups[d.n_groups - 1].prb_count;
    if (d.grid_stride < (uint32_t)end * GRID_RUN_BYTES) mask = 1u << RULE_GRID_STRIDE;
  }
  if (mask) {
    out->status = STATUS_DESC_ERROR;
    out->detail_mask = mask;
    out->detail = lowest_rule(mask);
    return;
  }

  out->status = STATUS_OK;
  run_grid(&d, groups, layers, out);
  last_result = *out;
}

void smo_prec_model_install(int on) { smo_prec_hook = on ? smo_prec_job : NULL; }

int smo_prec_trace(int seq_prb, int layer, int32_t *w16, int32_t *wn, int64_t *norm, uint32_t *g_bits,
                   int32_t *q, int32_t *t, int32_t *erased) {
  const prec_trace_t *tr;

  if (!trace || seq_prb < 0 || seq_prb >= trace_count) return 0;
  tr = &trace[seq_prb];
  if (layer < 0 || layer >= tr->layers) return 0;
  memcpy(w16, tr->w16[layer], sizeof(tr->w16[layer]));
  memcpy(wn, tr->wn[layer], sizeof(tr->wn[layer]));
  *norm = tr->norm[layer];
  *g_bits = tr->g_bits[layer];
  *q = tr->q[layer];
  *t = tr->t[layer];
  *erased = tr->erased[layer];
  return 1;
}

int smo_prec_grid(uint64_t addr, uint8_t *buffer, uint64_t length) {
  int i;

  for (i = 0; i < last_result.n_ranges; i++) {
    const smo_prec_range_t *r = &last_result.ranges[i];
    uint64_t k;
    if (addr < r->base || addr - r->base + length > r->size) continue;
    for (k = 0; k < length; k++)
      if (!r->written[addr - r->base + k]) return 0;
    memcpy(buffer, r->bytes + (addr - r->base), length);
    return 1;
  }
  return 0;
}
