/* Transaction-level reference model of the MIMO detector */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smo_arith.h"
#include "smo_mem.h"
#include "smo_model.h"
#include "smo_ssor_model.h"
#include "smo_prec_model.h"

#define ADDR_MASK 0xFFFFFFFFFFFFull
#define BASE_MASK 0xFFFFFFFFFFC0ull
#define MAX_GROUPS 64
#define MAX_UES 32
#define MAX_UE_LAYERS 64
#define MAX_PRB 273
#define SYMBOLS 14

enum {
  STATUS_OK = 0,
  STATUS_DESC_ERROR = 1,
  STATUS_UNSUPPORTED = 5
};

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
  RULE_MODULATION = 11,
  RULE_UE_PRB_TOTAL = 12,
  RULE_TOTAL_LAYERS = 13,
  RULE_OMEGA = 14,
  RULE_SWEEPS = 15,
  RULE_NO_SYMBOL = 16,
  RULE_JOB_TYPE = 17
};

typedef struct {
  uint64_t iq_base;
  uint64_t chan_base;
  uint64_t noise_base;
  uint64_t group_base;
  uint64_t ue_base;
  uint64_t report_base;
  uint32_t iq_stride;
  uint32_t port_mask;
  uint16_t symbol_mask;
  int n_groups;
  int n_ues;
  int job_type;
  int ssor;
  int sweeps;
  int omega;
  uint16_t llr_scale;
} desc_t;

typedef struct {
  int first_prb;
  int prb_count;
  int n_ue;
  int ue[8];
} group_t;

typedef struct {
  uint64_t llr_base;
  int prb_total;
  int n_layers;
  int qm[8];
} ue_t;

/* A memory range the job writes, with its expected bytes */
typedef struct {
  uint64_t base;
  uint64_t size;
  uint8_t *bytes;
  uint8_t *written;
} range_t;

typedef struct {
  int layers;
  uint32_t sinr_bits[SMO_LAYERS];
  uint32_t beta[SMO_LAYERS];
  uint8_t erased[SMO_LAYERS];
  int32_t weight[SMO_LAYERS][SMO_PORTS][2];
  float lambda[SMO_LAYERS];
  float gain[SMO_LAYERS];
  double *x;
} prb_stat_t;

typedef struct {
  int status;
  int detail;
  uint32_t detail_mask;
  uint32_t llr_bytes;
  uint32_t report_count;
  int n_ranges;
  range_t ranges[MAX_UES + 1];
  int n_prbs;
  int n_symbols;
  prb_stat_t *prbs;
} job_t;

/* Per-record report accumulators */
typedef struct {
  float sinr_sum;
  uint32_t prb_count;
  uint64_t err_sum;
  uint32_t re_count;
  int qm;
} record_acc_t;

/* Precoding jobs of the precoder build go to smo_prec_model.c once it is installed */
smo_prec_hook_t smo_prec_hook;

static job_t **jobs;
static int job_count;
static int job_capacity;
static int oldest_live;

static uint16_t get16(const uint8_t *b) { return (uint16_t)(b[0] | (b[1] << 8)); }
static uint32_t get32(const uint8_t *b) { return (uint32_t)get16(b) | ((uint32_t)get16(b + 2) << 16); }
static uint64_t get64(const uint8_t *b) { return (uint64_t)get32(b) | ((uint64_t)get32(b + 4) << 32); }

static void put32(uint8_t *b, uint32_t v) {
  int i;
  for (i = 0; i < 4; i++) b[i] = (uint8_t)(v >> (8 * i));
}

static uint32_t float_bits(float v) {
  uint32_t bits;
  memcpy(&bits, &v, 4);
  return bits;
}

static int lowest_rule(uint32_t mask) {
  int rule;
  for (rule = 1; rule < 32; rule++)
    if ((mask >> rule) & 1) return rule;
  return 0;
}

static void parse_desc(const uint8_t *b, desc_t *d) {
  d->iq_base = get64(b + 0x00) & BASE_MASK;
  d->chan_base = get64(b + 0x08) & BASE_MASK;
  d->noise_base = get64(b + 0x10) & BASE_MASK;
  d->group_base = get64(b + 0x18) & BASE_MASK;
  d->ue_base = get64(b + 0x20) & BASE_MASK;
  d->report_base = get64(b + 0x28) & BASE_MASK;
  d->iq_stride = get32(b + 0x30) & ~63u;
  d->port_mask = get32(b + 0x34);
  d->symbol_mask = get16(b + 0x38) & 0x3FFF;
  d->n_groups = b[0x3A];
  d->n_ues = b[0x3B];
  d->job_type = b[0x3C] & 3;
  d->ssor = (b[0x3C] >> 2) & 1;
  d->sweeps = (b[0x3C] >> 4) & 7;
  d->omega = b[0x3D];
  d->llr_scale = get16(b + 0x3E);
}

static void parse_ue(const uint8_t *b, ue_t *u) {
  uint32_t qm = get32(b + 0xC);
  int v;

  u->llr_base = get64(b) & BASE_MASK;
  u->prb_total = get16(b + 8);
  u->n_layers = b[0xA];
  for (v = 0; v < 8; v++) u->qm[v] = (qm >> (4 * v)) & 0xF;
}

static void parse_group(const uint8_t *b, group_t *g) {
  int i;

  g->first_prb = get16(b);
  g->prb_count = get16(b + 2);
  g->n_ue = b[4];
  for (i = 0; i < 8; i++) g->ue[i] = b[8 + i];
}

/* Validation, one step at a time; returns the mask of failing rules of the first failing step */

static uint32_t check_desc(const desc_t *d) {
  uint32_t mask = 0;

  if (d->n_groups == 0 || d->n_groups > MAX_GROUPS) mask |= 1u << RULE_GROUP_COUNT;
  if (d->n_ues == 0 || d->n_ues > MAX_UES) mask |= 1u << RULE_UE_COUNT;
  if (d->ssor && d->omega == 0) mask |= 1u << RULE_OMEGA;
  if (d->ssor && (d->sweeps == 0 || d->sweeps > 4)) mask |= 1u << RULE_SWEEPS;
  if (d->symbol_mask == 0) mask |= 1u << RULE_NO_SYMBOL;
  if (d->job_type >= 2) mask |= 1u << RULE_JOB_TYPE;
  return mask;
}

static uint32_t check_ues(const ue_t *ues, int n_ues) {
  uint32_t mask = 0;
  int total = 0;
  int u, v;

  for (u = 0; u < n_ues; u++) {
    if (ues[u].n_layers == 0 || ues[u].n_layers > 8) mask |= 1u << RULE_UE_LAYERS;
    for (v = 0; v < ues[u].n_layers && v < 8; v++) {
      int qm = ues[u].qm[v];
      if (qm != 2 && qm != 4 && qm != 6 && qm != 8) mask |= 1u << RULE_MODULATION;
    }
    total += ues[u].n_layers;
  }
  if (total > MAX_UE_LAYERS) mask |= 1u << RULE_TOTAL_LAYERS;
  return mask;
}

static uint32_t check_groups(const group_t *groups, int n_groups, const ue_t *ues, int n_ues) {
  uint32_t mask = 0;
  int g, i, k;

  for (g = 0; g < n_groups; g++) {
    const group_t *gr = &groups[g];
    int listed = gr->n_ue < 8 ? gr->n_ue : 8;
    int layers = 0;
    if (gr->prb_count == 0) mask |= 1u << RULE_GROUP_NO_PRB;
    if (gr->n_ue == 0 || gr->n_ue > 8) mask |= 1u << RULE_GROUP_UE_COUNT;
    if (g > 0 && gr->first_prb < groups[g - 1].first_prb + groups[g - 1].prb_count)
      mask |= 1u << RULE_GROUP_ORDER;
    if (gr->first_prb + gr->prb_count > MAX_PRB) mask |= 1u << RULE_PRB_RANGE;
    for (i = 0; i < listed; i++) {
      if (gr->ue[i] >= n_ues) {
        mask |= 1u << RULE_UE_INDEX;
        continue;
      }
      for (k = 0; k < i; k++)
        if (gr->ue[k] == gr->ue[i]) mask |= 1u << RULE_UE_REPEATED;
      layers += ues[gr->ue[i]].n_layers;
    }
    if (layers > 8) mask |= 1u << RULE_GROUP_LAYERS;
  }
  return mask;
}

static uint32_t check_totals(const group_t *groups, int n_groups, const ue_t *ues, int n_ues) {
  int sum[MAX_UES] = {0};
  int g, i, u;

  for (g = 0; g < n_groups; g++)
    for (i = 0; i < groups[g].n_ue; i++) sum[groups[g].ue[i]] += groups[g].prb_count;
  for (u = 0; u < n_ues; u++)
    if (sum[u] != ues[u].prb_total) return 1u << RULE_UE_PRB_TOTAL;
  return 0;
}

/* Data path of a job that passed validation */

typedef struct {
  int ue;
  int qm;
  int record;
  int byte_offset;
} layer_ctx_t;

static void load_channel(const desc_t *d, int prb, int layers, int16_t h[SMO_PORTS][SMO_LAYERS][2], int *eh) {
  uint8_t raw[1024];
  int16_t flat[SMO_PORTS * SMO_LAYERS * 2];
  int n = 0;
  int p, j;

  smo_mem_read(d->chan_base + (uint64_t)prb * 1024, raw, (size_t)layers * 128);
  for (j = 0; j < layers; j++)
    for (p = 0; p < SMO_PORTS; p++) {
      int on = (d->port_mask >> p) & 1;
      h[p][j][0] = on ? (int16_t)get16(raw + j * 128 + p * 4) : 0;
      h[p][j][1] = on ? (int16_t)get16(raw + j * 128 + p * 4 + 2) : 0;
      flat[n++] = h[p][j][0];
      flat[n++] = h[p][j][1];
    }
  *eh = smo_tile_exponent(flat, n);
}

static void load_iq(const desc_t *d, int prb, int symbol, int16_t y[SMO_RE_PER_PRB][SMO_PORTS][2], int *ey) {
  uint8_t raw[1536];
  int k, p;

  smo_mem_read(d->iq_base + (uint64_t)symbol * d->iq_stride + (uint64_t)prb * 1536, raw, sizeof(raw));
  for (k = 0; k < SMO_RE_PER_PRB; k++)
    for (p = 0; p < SMO_PORTS; p++) {
      int on = (d->port_mask >> p) & 1;
      y[k][p][0] = on ? (int16_t)get16(raw + k * 128 + p * 4) : 0;
      y[k][p][1] = on ? (int16_t)get16(raw + k * 128 + p * 4 + 2) : 0;
    }
  *ey = smo_tile_exponent(&y[0][0][0], SMO_RE_PER_PRB * SMO_PORTS * 2);
}

static int32_t shift_out(int64_t acc, int s) {
  if (s >= 0) return (int32_t)smo_sat(smo_rnd(acc, s > 62 ? 62 : s), 18);
  if (-s > 24) s = -24;
  return (int32_t)smo_sat(acc * ((int64_t)1 << -s), 18);
}

static void run_datapath(job_t *job, const desc_t *d, const group_t *groups, const ue_t *ues) {
  uint32_t noise[SMO_PORTS];
  uint8_t raw[128];
  smo_whiten_t whiten;
  record_acc_t acc[MAX_UE_LAYERS];
  int record_start[MAX_UES];
  int ue_bytes[MAX_UES];
  int ue_prbs_done[MAX_UES];
  int data_symbols[SYMBOLS];
  int n_symbols = 0;
  int total_prbs = 0;
  int seq = 0;
  int g, u, v, l, p;

  for (l = 0; l < SYMBOLS; l++)
    if ((d->symbol_mask >> l) & 1) data_symbols[n_symbols++] = l;

  smo_mem_read(d->noise_base, raw, sizeof(raw));
  for (p = 0; p < SMO_PORTS; p++) noise[p] = get32(raw + 4 * p);
  smo_whiten_factors(noise, d->port_mask, &whiten);

  /* Records and LLR buffers */
  memset(acc, 0, sizeof(acc));
  job->report_count = 0;
  job->llr_bytes = 0;
  for (u = 0; u < d->n_ues; u++) {
    range_t *r = &job->ranges[job->n_ranges++];
    record_start[u] = (int)job->report_count;
    ue_bytes[u] = 0;
    for (v = 0; v < ues[u].n_layers; v++) {
      acc[record_start[u] + v].qm = ues[u].qm[v];
      ue_bytes[u] += ues[u].qm[v];
    }
    job->report_count += (uint32_t)ues[u].n_layers;
    r->base = ues[u].llr_base;
    r->size = (uint64_t)n_symbols * 12 * ues[u].prb_total * ue_bytes[u];
    r->bytes = (uint8_t *)calloc(r->size ? r->size : 1, 1);
    job->llr_bytes += (uint32_t)r->size;
    ue_prbs_done[u] = 0;
  }

  for (g = 0; g < d->n_groups; g++) total_prbs += groups[g].prb_count;
  job->n_prbs = total_prbs;
  job->n_symbols = n_symbols;
  job->prbs = (prb_stat_t *)calloc(total_prbs ? total_prbs : 1, sizeof(prb_stat_t));

  for (g = 0; g < d->n_groups; g++) {
    const group_t *gr = &groups[g];
    layer_ctx_t layer[SMO_LAYERS];
    int qm[SMO_LAYERS];
    int layers = 0;
    int prb, i, s;

    for (s = 0; s < gr->n_ue; s++) {
      int offset = 0;
      u = gr->ue[s];
      for (v = 0; v < ues[u].n_layers; v++) {
        layer[layers].ue = u;
        layer[layers].qm = ues[u].qm[v];
        layer[layers].record = record_start[u] + v;
        layer[layers].byte_offset = offset;
        qm[layers] = ues[u].qm[v];
        offset += ues[u].qm[v];
        layers++;
      }
    }

    for (prb = gr->first_prb; prb < gr->first_prb + gr->prb_count; prb++, seq++) {
      int16_t h[SMO_PORTS][SMO_LAYERS][2];
      int16_t hw[SMO_PORTS][SMO_LAYERS][2];
      smo_cint_t gram[SMO_LAYERS][SMO_LAYERS];
      smo_ldl_out_t ldl;
      smo_weights_t weights;
      int col_shift[SMO_LAYERS];
      prb_stat_t *stat = &job->prbs[seq];
      int eh, j, sym;

      /* Channel, whitening and Gram */
      memset(h, 0, sizeof(h));
      memset(hw, 0, sizeof(hw));
      load_channel(d, prb, layers, h, &eh);
      for (p = 0; p < SMO_PORTS; p++)
        for (j = 0; j < layers; j++) {
          int64_t hr = (int64_t)h[p][j][0] * (1 << eh), hi = (int64_t)h[p][j][1] * (1 << eh);
          hw[p][j][0] = (int16_t)smo_sat(smo_rnd(hr * whiten.wp[p], 15), 16);
          hw[p][j][1] = (int16_t)smo_sat(smo_rnd(hi * whiten.wp[p], 15), 16);
        }
      smo_column_shifts(layers, (const int16_t(*)[SMO_LAYERS][2])hw, col_shift);
      memset(gram, 0, sizeof(gram));
      for (i = 0; i < layers; i++)
        for (j = i; j < layers; j++) {
          int64_t re = 0, im = 0;
          for (p = 0; p < SMO_PORTS; p++) {
            int64_t ar = hw[p][i][0], ai = hw[p][i][1], br = hw[p][j][0], bi = hw[p][j][1];
            re += ar * br + ai * bi;
            im += ar * bi - ai * br;
          }
          gram[i][j].re = re;
          gram[i][j].im = im;
        }

      /* Factorization or SSOR inverse, and per-layer statistics */
      if (d->ssor)
        smo_ssor_prb(layers, gram, eh + whiten.kmin, col_shift, qm, d->llr_scale, d->sweeps, d->omega, &ldl);
      else
        smo_ldl_prb(layers, gram, eh + whiten.kmin, col_shift, qm, d->llr_scale, &ldl);
      stat->layers = layers;
      for (i = 0; i < layers; i++) {
        stat->erased[i] = (uint8_t)ldl.erased[i];
        stat->sinr_bits[i] = ldl.erased[i] ? 0 : float_bits(ldl.sinr[i]);
        stat->beta[i] = ldl.beta[i];
        stat->lambda[i] = ldl.lambda[i];
        stat->gain[i] = ldl.gain[i];
        if (!ldl.erased[i]) {
          record_acc_t *a = &acc[layer[i].record];
          a->sinr_sum = smo_fadd(a->sinr_sum, ldl.sinr[i]);
          a->prb_count++;
        }
      }
      smo_weights_prb(&ldl, &whiten, hw, col_shift, &weights);
      for (i = 0; i < layers; i++)
        for (p = 0; p < SMO_PORTS; p++) {
          stat->weight[i][p][0] = (int32_t)weights.wc[i][p].re;
          stat->weight[i][p][1] = (int32_t)weights.wc[i][p].im;
        }

      /* Apply, demap and place */
      stat->x = (double *)calloc((size_t)(n_symbols ? n_symbols : 1) * SMO_RE_PER_PRB * layers * 2 + 1,
                                 sizeof(double));
      for (sym = 0; sym < n_symbols; sym++) {
        int16_t y[SMO_RE_PER_PRB][SMO_PORTS][2];
        int ey, k;

        load_iq(d, prb, data_symbols[sym], y, &ey);
        for (k = 0; k < SMO_RE_PER_PRB; k++) {
          int64_t ym[SMO_PORTS][2];
          for (p = 0; p < SMO_PORTS; p++) {
            ym[p][0] = (int64_t)y[k][p][0] * (1 << ey);
            ym[p][1] = (int64_t)y[k][p][1] * (1 << ey);
          }
          for (i = 0; i < layers; i++) {
            const layer_ctx_t *lc = &layer[i];
            int64_t are = 0, aim = 0;
            int shift = ldl.em[i] + eh + 2 * whiten.kmin + ey - weights.sw[i];
            int32_t xre, xim;

            if (k == 0 && (shift < -512 || shift > 511))
              smo_range_error("apply shift S outside its 10-bit signed field", shift);
            int8_t llr_re[4], llr_im[4];
            int half, b, qre, qim;
            uint64_t pos;
            uint8_t *out;

            for (p = 0; p < SMO_PORTS; p++) {
              int64_t wr = weights.wc[i][p].re, wi = weights.wc[i][p].im;
              are += wr * ym[p][0] - wi * ym[p][1];
              aim += wr * ym[p][1] + wi * ym[p][0];
            }
            xre = shift_out(are, shift);
            xim = shift_out(aim, shift);
            stat->x[((sym * SMO_RE_PER_PRB + k) * layers + i) * 2] = ldexp((double)are, -shift);
            stat->x[((sym * SMO_RE_PER_PRB + k) * layers + i) * 2 + 1] = ldexp((double)aim, -shift);

            half = smo_llr_axis(lc->qm, ldl.beta[i], xre, llr_re);
            smo_llr_axis(lc->qm, ldl.beta[i], xim, llr_im);
            pos = ((uint64_t)sym * 12 * ues[lc->ue].prb_total + 12 * (uint64_t)ue_prbs_done[lc->ue] + k) *
                      ue_bytes[lc->ue] +
                  lc->byte_offset;
            out = job->ranges[lc->ue].bytes + pos;
            for (b = 0; b < half; b++) {
              out[2 * b] = (uint8_t)llr_re[b];
              out[2 * b + 1] = (uint8_t)llr_im[b];
            }

            if (ldl.erased[i]) continue;
            qre = smo_evm_axis(lc->qm, ldl.beta[i], xre);
            qim = smo_evm_axis(lc->qm, ldl.beta[i], xim);
            if (qre < 0) continue;
            acc[lc->record].err_sum += (uint64_t)(qre * qre + qim * qim);
            acc[lc->record].re_count++;
          }
        }
      }
      for (s = 0; s < gr->n_ue; s++) ue_prbs_done[gr->ue[s]]++;
    }
  }

  /* Report records */
  {
    range_t *r = &job->ranges[job->n_ranges++];
    uint32_t i;
    r->base = d->report_base;
    r->size = 16ull * job->report_count;
    r->bytes = (uint8_t *)calloc(r->size ? r->size : 1, 1);
    for (i = 0; i < job->report_count; i++) {
      put32(r->bytes + 16 * i, float_bits(smo_report_sinr(acc[i].sinr_sum, acc[i].prb_count)));
      put32(r->bytes + 16 * i + 4, float_bits(smo_report_mse(acc[i].err_sum, acc[i].re_count, acc[i].qm)));
      put32(r->bytes + 16 * i + 8, acc[i].re_count);
      put32(r->bytes + 16 * i + 12, acc[i].prb_count);
    }
  }
}

static void run_job(job_t *job, uint64_t desc_addr, int precoder_build) {
  uint8_t raw[MAX_GROUPS * 16];
  desc_t d;
  ue_t ues[MAX_UES];
  group_t groups[MAX_GROUPS];
  uint32_t mask;
  int i;

  smo_mem_read(desc_addr & BASE_MASK, raw, 64);
  parse_desc(raw, &d);

  if (d.job_type == 1 && precoder_build && smo_prec_hook) {
    smo_prec_result_t r;
    smo_prec_hook(desc_addr, &r);
    job->status = r.status;
    job->detail = r.detail;
    job->detail_mask = r.detail_mask;
    job->llr_bytes = r.grid_bytes;
    for (i = 0; i < r.n_ranges; i++) {
      range_t *g = &job->ranges[job->n_ranges++];
      g->base = r.ranges[i].base;
      g->size = r.ranges[i].size;
      g->bytes = r.ranges[i].bytes;
      g->written = r.ranges[i].written;
    }
    return;
  }

  /* Descriptor rules come before the missing units */
  mask = check_desc(&d);
  if (!mask && d.job_type == 1) {
    job->status = STATUS_UNSUPPORTED;
    job->detail = 1;
    return;
  }
  if (!mask) {
    smo_mem_read(d.ue_base, raw, (size_t)d.n_ues * 16);
    for (i = 0; i < d.n_ues; i++) parse_ue(raw + 16 * i, &ues[i]);
    mask = check_ues(ues, d.n_ues);
  }
  if (!mask) {
    smo_mem_read(d.group_base, raw, (size_t)d.n_groups * 16);
    for (i = 0; i < d.n_groups; i++) parse_group(raw + 16 * i, &groups[i]);
    mask = check_groups(groups, d.n_groups, ues, d.n_ues);
  }
  if (!mask) mask = check_totals(groups, d.n_groups, ues, d.n_ues);
  if (mask) {
    job->status = STATUS_DESC_ERROR;
    job->detail_mask = mask;
    job->detail = lowest_rule(mask);
    return;
  }

  run_datapath(job, &d, groups, ues);
}

/* DPI functions */

static job_t *get_job(int handle) {
  if (handle < 0 || handle >= job_count) return NULL;
  return jobs[handle];
}

int smo_model_job(int64_t desc_addr, int desc_index_wrap, int precoder_build) {
  job_t *job = (job_t *)calloc(1, sizeof(job_t));

  (void)desc_index_wrap;
  if (job_count == job_capacity) {
    job_capacity = job_capacity ? 2 * job_capacity : 64;
    jobs = (job_t **)realloc(jobs, (size_t)job_capacity * sizeof(job_t *));
  }
  run_job(job, (uint64_t)desc_addr & ADDR_MASK, precoder_build);
  jobs[job_count] = job;
  return job_count++;
}

int smo_model_expect(int64_t addr, unsigned char *v) {
  uint64_t a = (uint64_t)addr & ADDR_MASK;
  int h, i;

  for (h = oldest_live; h < job_count; h++) {
    job_t *job = jobs[h];
    if (!job) continue;
    for (i = 0; i < job->n_ranges; i++) {
      const range_t *r = &job->ranges[i];
      if (a >= r->base && a - r->base < r->size && (!r->written || r->written[a - r->base])) {
        *v = r->bytes[a - r->base];
        return 1;
      }
    }
  }
  *v = 0;
  return 0;
}

void smo_model_cpl(int handle, int *status, int *detail, int *llr_bytes, int *report_count) {
  job_t *job = get_job(handle);

  *status = job ? job->status : -1;
  *detail = job ? job->detail : 0;
  *llr_bytes = job ? (int)job->llr_bytes : 0;
  *report_count = job ? (int)job->report_count : 0;
}

int smo_model_detail_ok(int handle, int detail) {
  job_t *job = get_job(handle);

  if (!job) return 0;
  if (job->status != STATUS_DESC_ERROR) return detail == job->detail;
  return detail > 0 && detail < 32 && ((job->detail_mask >> detail) & 1);
}

int smo_model_job_bytes(int handle) {
  job_t *job = get_job(handle);

  if (!job) return 0;
  return (int)(job->llr_bytes + 16 * job->report_count);
}

int smo_model_stat(int handle, int seq_prb, int layer, int *sinr_bits, int *erased) {
  job_t *job = get_job(handle);

  *sinr_bits = 0;
  *erased = 0;
  if (!job || seq_prb < 0 || seq_prb >= job->n_prbs) return 0;
  if (layer < 0 || layer >= job->prbs[seq_prb].layers) return 0;
  *sinr_bits = (int)job->prbs[seq_prb].sinr_bits[layer];
  *erased = job->prbs[seq_prb].erased[layer];
  return 1;
}

int smo_model_beta(int handle, int seq_prb, int layer, int *beta) {
  job_t *job = get_job(handle);

  *beta = 0;
  if (!job || seq_prb < 0 || seq_prb >= job->n_prbs) return 0;
  if (layer < 0 || layer >= job->prbs[seq_prb].layers) return 0;
  *beta = (int)job->prbs[seq_prb].beta[layer];
  return 1;
}

int smo_model_weight(int handle, int seq_prb, int layer, int port, int *re, int *im) {
  job_t *job = get_job(handle);

  *re = 0;
  *im = 0;
  if (!job || seq_prb < 0 || seq_prb >= job->n_prbs) return 0;
  if (layer < 0 || layer >= job->prbs[seq_prb].layers || port < 0 || port >= SMO_PORTS) return 0;
  *re = job->prbs[seq_prb].weight[layer][port][0];
  *im = job->prbs[seq_prb].weight[layer][port][1];
  return 1;
}

int smo_model_scale(int handle, int seq_prb, int layer, float *lambda, float *gain) {
  job_t *job = get_job(handle);

  *lambda = 0.0f;
  *gain = 0.0f;
  if (!job || seq_prb < 0 || seq_prb >= job->n_prbs) return 0;
  if (layer < 0 || layer >= job->prbs[seq_prb].layers) return 0;
  *lambda = job->prbs[seq_prb].lambda[layer];
  *gain = job->prbs[seq_prb].gain[layer];
  return 1;
}

/* x before its rounding and saturation, acc * 2^-S, exact in a double because |acc| < 2^36 */
int smo_model_x(int handle, int seq_prb, int symbol, int subcarrier, int layer, double *x_re, double *x_im) {
  job_t *job = get_job(handle);
  const prb_stat_t *stat;
  const double *x;

  *x_re = 0.0;
  *x_im = 0.0;
  if (!job || seq_prb < 0 || seq_prb >= job->n_prbs) return 0;
  stat = &job->prbs[seq_prb];
  if (!stat->x || layer < 0 || layer >= stat->layers || symbol < 0 || symbol >= job->n_symbols) return 0;
  if (subcarrier < 0 || subcarrier >= SMO_RE_PER_PRB) return 0;
  x = stat->x + ((symbol * SMO_RE_PER_PRB + subcarrier) * stat->layers + layer) * 2;
  *x_re = x[0];
  *x_im = x[1];
  return 1;
}

void smo_model_retire(int handle) {
  job_t *job = get_job(handle);
  int i;

  if (!job) return;
  for (i = 0; i < job->n_ranges; i++) {
    free(job->ranges[i].bytes);
    free(job->ranges[i].written);
  }
  for (i = 0; i < job->n_prbs; i++) free(job->prbs[i].x);
  free(job->prbs);
  free(job);
  jobs[handle] = NULL;
  while (oldest_live < job_count && !jobs[oldest_live]) oldest_live++;
}
