// Reference model of smo_ldl written from doc/ldl.rst, with the channel generator of the unit testbench
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PORTS 32
#define LAYERS 8

typedef struct {
  float re;
  float im;
} cfloat;

static uint32_t bits_of(float x) {
  uint32_t v;
  memcpy(&v, &x, 4);
  return v;
}

static float float_of(uint32_t v) {
  float x;
  memcpy(&x, &v, 4);
  return x;
}

// Seed tables from their formulas, by exact integer rounding
static uint32_t recip_seed(int index) {
  uint64_t num = (uint64_t)512 << 24;
  uint64_t den = 513 + 2 * (uint64_t)index;
  uint64_t q = (2 * num + den) / (2 * den);
  return (126u << 23) | (uint32_t)(q - (1u << 23));
}

static uint32_t rsqrt_seed(int index) {
  uint64_t d = index < 128 ? 257 + 2 * (uint64_t)index : 514 + 4 * (uint64_t)(index - 128);
  const uint64_t target = (uint64_t)1 << 58;
  uint64_t q = (uint64_t)(268435456.0L / sqrtl((long double)d));
  while ((2 * q + 1) * (2 * q + 1) * d < target) q++;
  while ((2 * q - 1) * (2 * q - 1) * d > target) q--;
  return (126u << 23) | (uint32_t)(q - (1u << 23));
}

static float model_recip(float x) {
  uint32_t v = bits_of(x);
  if ((v >> 31) || ((v >> 23) & 0xFF) == 0) return 0.0f;
  int e = (int)((v >> 23) & 0xFF) - 127;
  float m = float_of((127u << 23) | (v & 0x7FFFFF));
  float y0 = float_of(recip_seed((v >> 15) & 0xFF));
  float t = m * y0;
  float u = 2.0f - t;
  float y1 = y0 * u;
  float r = ldexpf(y1, -e);
  return r < FLT_MIN ? 0.0f : r;
}

static float model_rsqrt(float f) {
  uint32_t v = bits_of(f);
  int index = (((v >> 23) & 0xFF) == 128 ? 128 : 0) + ((v >> 16) & 0x7F);
  float y0 = float_of(rsqrt_seed(index));
  float h = ldexpf(f, -1);
  float t = y0 * y0;
  float t2 = h * t;
  float u = 1.5f - t2;
  return y0 * u;
}

// Any positive normal x = f * 4^k with f in [1, 4): rsqrt(f) * 2^-k. Worked on the bits, so that an exponent
// field of 255 is read like any other.
static float model_rsqrt_scalar(float x) {
  uint32_t v = bits_of(x);
  int biased = (int)((v >> 23) & 0xFF);
  if ((v >> 31) || biased == 0) return 0.0f;
  int unbiased = biased - 127;
  int odd = unbiased & 1;
  int k = (unbiased - odd) / 2;
  float f = float_of(((uint32_t)(127 + odd) << 23) | (v & 0x7FFFFF));
  return ldexpf(model_rsqrt(f), -k);
}

static cfloat cmul(cfloat a, cfloat b) {
  float rr = a.re * b.re;
  float ii = a.im * b.im;
  float ri = a.re * b.im;
  float ir = a.im * b.re;
  cfloat p = {rr - ii, ri + ir};
  return p;
}

static cfloat acc(cfloat c, cfloat a, cfloat b) {
  cfloat p = cmul(a, b);
  cfloat z = {c.re + p.re, c.im + p.im};
  return z;
}

static cfloat scale(cfloat a, float x) {
  cfloat z = {a.re * x, a.im * x};
  return z;
}

static cfloat conjf_(cfloat a) {
  cfloat z = {a.re, -a.im};
  return z;
}

static cfloat negc(cfloat a) {
  cfloat z = {-a.re, -a.im};
  return z;
}

static const uint32_t cq_bits[4] = {0x403504F3, 0x3FA1E89B, 0x3F1E01B3, 0x3E9D130E};
static const uint32_t eq_bits[4] = {0x3FB504F3, 0x3F21E89B, 0x3E9E01B3, 0x3E1D130E};
static const uint32_t dd_bits[4] = {0x3F000000, 0x3DCCCCCD, 0x3CC30C31, 0x3BC0C0C1};
static const uint32_t lmax_bits[4] = {0x47B504F3, 0x4786EC81, 0x476D028C, 0x475E85A9};

int ldl_model_scalar(int op, int a, int b) {
  float x = float_of((uint32_t)a);
  float y = float_of((uint32_t)b);
  if (op == 0) return (int)bits_of(x * y);
  if (op == 1) return (int)bits_of(x + y);
  if (op == 3) return (int)bits_of(model_rsqrt_scalar(x));
  return (int)bits_of(model_recip(x));
}

// Binary32 bits of an integer, rounded to nearest even
int ldl_model_int_to_fp(int64_t value) { return (int)bits_of((float)value); }

// Binary32 bits of 10^(level_db / 10) with the low 12 fraction bits replaced
int ldl_model_fp_of_db(double level_db, int low_bits) {
  uint32_t v = bits_of((float)pow(10.0, level_db / 10.0));
  return (int)((v & ~0xFFFu) | ((uint32_t)low_bits & 0xFFFu));
}

int ldl_model_dd(int mod) { return (int)dd_bits[mod & 3]; }

// Powers of four between the lower median of the enabled ports' k and the noise floor
#define NOISE_FLOOR_STEPS 3

void ldl_model_whiten(const int *var, int mask, int *wp, int *kmin) {
  int k[PORTS];
  float f[PORTS];
  int enabled = 0;
  int low = 15;
  for (int p = 0; p < PORTS; p++) {
    uint32_t v = (uint32_t)var[p];
    if (v < 1) v = 1;
    if (v > 0xFFFFFF00u) v = 0xFFFFFF00u;
    float x = (float)v;
    int e = (int)((bits_of(x) >> 23) & 0xFF) - 127;
    k[p] = e / 2;
    f[p] = ldexpf(x, -2 * k[p]);
    if ((mask >> p) & 1) enabled++;
  }

  // Lower median: the smallest k with at least ceil(N / 2) enabled ports at or below it
  int kref = 0;
  for (int level = 15; level >= 0; level--) {
    int at_or_below = 0;
    for (int p = 0; p < PORTS; p++) at_or_below += ((mask >> p) & 1) && k[p] <= level;
    if (enabled > 0 && 2 * at_or_below >= enabled) kref = level;
  }
  int kfloor = kref > NOISE_FLOOR_STEPS ? kref - NOISE_FLOOR_STEPS : 0;
  for (int p = 0; p < PORTS; p++) {
    if (!((mask >> p) & 1)) continue;
    if (k[p] < kfloor) {
      k[p] = kfloor;
      f[p] = 1.0f;
    }
    if (k[p] < low) low = k[p];
  }
  if (!enabled) low = 0;
  *kmin = low;
  for (int p = 0; p < PORTS; p++) {
    if (!((mask >> p) & 1)) {
      wp[p] = 0;
      continue;
    }
    float r = model_rsqrt(f[p]);
    double w = floor(ldexp((double)r, 15 - (k[p] - low)) + 0.5);
    wp[p] = w > 32767.0 ? 32767 : (int)w;
  }
}

// Conversion, factorization and inverse of A = G + alpha I. A detection job has alpha = 1.
typedef struct {
  cfloat A[LAYERS][LAYERS];
  cfloat B[LAYERS][LAYERS];
  float adiag[LAYERS];
  int unreliable[LAYERS];
  double min_pivot;
} factor_t;

static void factor(int n, int e, const int64_t *gram, float alpha, factor_t *f) {
  cfloat S[LAYERS][LAYERS], N[LAYERS][LAYERS], P[LAYERS][LAYERS];
  float r[LAYERS];
  memset(f, 0, sizeof *f);
  memset(S, 0, sizeof S);
  memset(N, 0, sizeof N);
  memset(P, 0, sizeof P);

  // Conversion
  int index = 0;
  for (int i = 0; i < LAYERS; i++) {
    for (int j = i; j < LAYERS; j++, index++) {
      if (j >= n) continue;
      float re = ldexpf((float)gram[2 * index], -2 * e);
      float im = ldexpf((float)gram[2 * index + 1], -2 * e);
      if (i == j) {
        re = re + alpha;
        im = 0.0f;
        f->adiag[i] = re;
      }
      S[i][j].re = re;
      S[i][j].im = im;
      f->A[i][j] = S[i][j];
    }
  }

  // Factorization
  f->min_pivot = 1e30;
  for (int j = 0; j < n; j++) {
    float p = S[j][j].re;
    if (p < f->min_pivot) f->min_pivot = p;
    f->unreliable[j] = ldexpf(p, 12) < f->adiag[j];
    float d = p >= alpha ? p : alpha;
    r[j] = model_recip(d);
    for (int t = j + 1; t < n; t++) N[j][t] = negc(scale(S[j][t], r[j]));
    for (int i = j + 1; i < n; i++) {
      for (int t = i; t < n; t++) S[i][t] = acc(S[i][t], conjf_(S[j][i]), N[j][t]);
    }
  }

  // Inverse of the factor, in place of N
  for (int k = 1; k <= n - 2; k++) {
    for (int i = 0; i < k; i++) {
      for (int t = k + 1; t < n; t++) N[i][t] = acc(N[i][t], N[i][k], N[k][t]);
    }
  }

  // Inverse of A
  for (int i = 0; i < n; i++) {
    P[i][i].re = r[i];
    P[i][i].im = 0.0f;
    for (int k = i + 1; k < n; k++) P[i][k] = scale(N[i][k], r[k]);
  }
  for (int i = 0; i < n; i++) {
    for (int j = i; j < n; j++) {
      f->B[i][j] = P[i][j];
      for (int k = j + 1; k < n; k++) f->B[i][j] = acc(f->B[i][j], P[i][k], conjf_(N[j][k]));
    }
  }
}

// Rows of M = diag(lambda) A^-1 with M_ii = lambda_i a_i and column j scaled by 2^-c_j, each row rounded to 16
// bits against its own exponent. The scaling is exact in double, so no binary32 value of the scaled entry is formed.
static void m_rows(int n, const factor_t *f, const float *lam, const float *gain, const int *col_shift, int *m16,
                   int *em) {
  cfloat M[LAYERS][LAYERS];
  memset(M, 0, sizeof M);
  for (int i = 0; i < LAYERS; i++) {
    int found = 0, emax = 0;
    for (int j = 0; j < n && i < n; j++) {
      if (i < j) M[i][j] = scale(f->B[i][j], lam[i]);
      else if (i > j) M[i][j] = scale(conjf_(f->B[j][i]), lam[i]);
      else {
        M[i][i].re = lam[i] * gain[i];
        M[i][i].im = 0.0f;
      }
      for (int part = 0; part < 2; part++) {
        int field = (bits_of(part ? M[i][j].im : M[i][j].re) >> 23) & 0xFF;
        if (field == 0) continue;
        int e = field - 127 - col_shift[j];
        if (!found || e > emax) emax = e;
        found = 1;
      }
    }
    em[i] = found ? 14 - emax : 0;
    for (int j = 0; j < LAYERS; j++) {
      for (int part = 0; part < 2; part++) {
        int value = 0;
        if (i < n && j < n) {
          double x = ldexp((double)(part ? M[i][j].im : M[i][j].re), em[i] - col_shift[j]);
          double mag = floor(fabs(x) + 0.5);
          if (mag > 32767.0) mag = 32767.0;
          value = x < 0 ? -(int)mag : (int)mag;
        }
        m16[(i * LAYERS + j) * 2 + part] = value;
      }
    }
  }
}

// Residual of A times the computed inverse, scaled by sqrt(A_jj / A_ii)
static double residual_of(int n, const factor_t *f) {
  double worst = 0.0;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      double sum_re = 0.0, sum_im = 0.0;
      for (int k = 0; k < n; k++) {
        double ar = i <= k ? f->A[i][k].re : f->A[k][i].re;
        double ai = i <= k ? f->A[i][k].im : -f->A[k][i].im;
        double br = k <= j ? f->B[k][j].re : f->B[j][k].re;
        double bi = k <= j ? f->B[k][j].im : -f->B[j][k].im;
        if (k == j) bi = 0.0;
        sum_re += ar * br - ai * bi;
        sum_im += ar * bi + ai * br;
      }
      if (i == j) sum_re -= 1.0;
      double mag = sqrt(sum_re * sum_re + sum_im * sum_im) * sqrt((double)f->adiag[j] / (double)f->adiag[i]);
      if (mag > worst) worst = mag;
    }
  }
  return worst;
}

// One PRB. gram holds 36 entries (row-major upper triangle) as re, im pairs, col_shift the eight c_j.
void ldl_model_prb(int n, int e, const int64_t *gram, const int *col_shift, const int *mods, int llr_scale,
                   int *m16, int *em, int *beta, int *erased, int *sinr_bits, int *gain_bits, int *invd_bits,
                   double *residual, double *min_pivot, double *g_max) {
  factor_t f;
  factor(n, e, gram, 1.0f, &f);
  *min_pivot = f.min_pivot;

  // Per-layer scalars
  float gain[LAYERS] = {0}, lam[LAYERS] = {0};
  float s = ldexpf((float)llr_scale, -8);
  float ra_low[LAYERS];
  int overgain = 0;
  for (int i = 0; i < n; i++) {
    erased[i] = 0;
    for (int j = i; j < n; j++) erased[i] |= f.unreliable[j];
    ra_low[i] = model_recip(f.adiag[i]);
  }

  // A kept layer with A_ii a_i' above 2^12 erases the whole PRB
  for (int i = 0; i < n; i++) {
    if (!erased[i] && f.B[i][i].re > ldexpf(ra_low[i], 12)) overgain = 1;
  }
  for (int i = 0; i < n; i++) {
    erased[i] |= overgain;
    float a = f.B[i][i].re;
    if (a < ra_low[i]) a = ra_low[i];
    if (a > 1.0f) a = 1.0f;
    gain[i] = a;
    float u = 1.0f - a;
    float ra = model_recip(a);
    float sinr = u * ra;
    float k = erased[i] ? 0.0f : float_of(cq_bits[mods[i] & 3]) * s;
    lam[i] = k * ra;

    // Lambda cap of the modulation
    float lmax = float_of(lmax_bits[mods[i] & 3]);
    if (lam[i] > lmax) lam[i] = lmax;
    float t = lam[i] * u;
    float t2 = t * float_of(eq_bits[mods[i] & 3]);
    double b = floor((double)t2 + 0.5);
    beta[i] = b > 262143.0 ? 262143 : (int)b;
    sinr_bits[i] = erased[i] ? 0 : (int)bits_of(sinr);
    gain_bits[i] = erased[i] ? 0 : (int)bits_of(u);
    invd_bits[i] = erased[i] ? 0 : (int)bits_of(a);
  }
  for (int i = n; i < LAYERS; i++) {
    beta[i] = 0;
    erased[i] = 0;
  }

  m_rows(n, &f, lam, gain, col_shift, m16, em);
  *residual = residual_of(n, &f);

  // Largest diagonal of the scaled inverse, g_i = A_ii (A^-1)_ii
  *g_max = 0.0;
  for (int i = 0; i < n; i++) {
    double g = (double)f.adiag[i] * (double)f.B[i][i].re;
    if (g > *g_max) *g_max = g;
  }
}

// One PRB of a precoding job (doc/precoder.rst): A = G + alpha I, pivots floored at alpha, a_i clamped to
// [recip(A_ii), recip(alpha)], lambda_i = recip(a_i) or 0 when erased, no gain cap
void ldl_model_prec_prb(int n, int e, const int64_t *gram, const int *col_shift, int alpha_bits, int *m16,
                        int *em, int *erased, double *residual, double *g_max) {
  factor_t f;
  float alpha = float_of((uint32_t)alpha_bits);
  float ceiling = model_recip(alpha);
  float gain[LAYERS] = {0}, lam[LAYERS] = {0};
  factor(n, e, gram, alpha, &f);
  for (int i = 0; i < n; i++) {
    erased[i] = 0;
    for (int j = i; j < n; j++) erased[i] |= f.unreliable[j];
    float a = f.B[i][i].re;
    float low = model_recip(f.adiag[i]);
    if (a < low) a = low;
    if (a > ceiling) a = ceiling;
    gain[i] = a;
    lam[i] = erased[i] ? 0.0f : model_recip(a);
  }
  for (int i = n; i < LAYERS; i++) erased[i] = 0;
  m_rows(n, &f, lam, gain, col_shift, m16, em);
  *residual = residual_of(n, &f);
  *g_max = 0.0;
  for (int i = 0; i < n; i++) {
    double g = (double)f.adiag[i] * (double)f.B[i][i].re;
    if (g > *g_max) *g_max = g;
  }
}

// Largest relative error of recip over every mantissa, in either direction
double ldl_model_recip_error(void) {
  double worst = 0.0;
  for (uint32_t m = 0; m < (1u << 23); m++) {
    float x = float_of((127u << 23) | m);
    double err = fabs((double)model_recip(x) * (double)x - 1.0);
    if (err > worst) worst = err;
  }
  return worst;
}

// Largest difference in dB between the reported SINR of a layer that is not erased and the SINR from a
// double-precision inverse of the same binary32 A
double ldl_model_sinr_error_db(int n, int e, const int64_t *gram) {
  double ar[LAYERS][2 * LAYERS], ai[LAYERS][2 * LAYERS];
  float adiag[LAYERS];
  int index = 0;
  memset(ar, 0, sizeof ar);
  memset(ai, 0, sizeof ai);
  for (int i = 0; i < LAYERS; i++) {
    for (int j = i; j < LAYERS; j++, index++) {
      if (j >= n) continue;
      float re = ldexpf((float)gram[2 * index], -2 * e);
      float im = ldexpf((float)gram[2 * index + 1], -2 * e);
      if (i == j) {
        re = re + 1.0f;
        im = 0.0f;
        adiag[i] = re;
      }
      ar[i][j] = re;
      ai[i][j] = im;
      ar[j][i] = re;
      ai[j][i] = -im;
    }
    ar[i][n + i] = 1.0;
  }
  // Gauss-Jordan on [A | I]
  for (int c = 0; c < n; c++) {
    double pr = ar[c][c], pi = ai[c][c], mag = pr * pr + pi * pi;
    double ir = pr / mag, ii = -pi / mag;
    for (int k = 0; k < 2 * n; k++) {
      double xr = ar[c][k] * ir - ai[c][k] * ii, xi = ar[c][k] * ii + ai[c][k] * ir;
      ar[c][k] = xr;
      ai[c][k] = xi;
    }
    for (int r = 0; r < n; r++) {
      if (r == c) continue;
      double fr = ar[r][c], fi = ai[r][c];
      for (int k = 0; k < 2 * n; k++) {
        ar[r][k] -= fr * ar[c][k] - fi * ai[c][k];
        ai[r][k] -= fr * ai[c][k] + fi * ar[c][k];
      }
    }
  }
  (void)adiag;
  int64_t dummy_gram[72];
  memcpy(dummy_gram, gram, sizeof dummy_gram);
  int col_shift[LAYERS] = {0};
  int mods[LAYERS] = {0}, m16[128], em[LAYERS], beta[LAYERS], erased[LAYERS], sinr_bits[LAYERS], gain_bits[LAYERS];
  int invd_bits[LAYERS];
  double residual, min_pivot, g_max;
  ldl_model_prb(n, e, dummy_gram, col_shift, mods, 256, m16, em, beta, erased, sinr_bits, gain_bits, invd_bits,
                &residual, &min_pivot, &g_max);
  double worst = 0.0;
  for (int i = 0; i < n; i++) {
    if (erased[i]) continue;
    double a = ar[i][n + i];
    double exact = (1.0 - a) / a;
    double got = float_of((uint32_t)sinr_bits[i]);
    if (exact <= 0.0 || got <= 0.0) {
      if (fabs(exact - got) > 1e-6) worst = 99.0;
      continue;
    }
    double diff = fabs(10.0 * log10(got / exact));
    if (diff > worst) worst = diff;
  }
  return worst;
}

// Test channels: kind 0 i.i.d., 1 correlated across layers (rho 0.7), 2 layers 0 and 1 identical with tiny
// noise, 3 identical columns of constant entries with every Gram entry exactly 2^30, 4 three layers close to
// dependent: layer 1 is layer 0 plus a small difference, and layer 2 is mostly 20 times that difference, 5
// correlated as kind 1 with the layer powers spread evenly over 30 dB, layer 0 the strongest
static uint64_t rng_state;

static double uniform01(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return ((rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void) { return sqrt(-2.0 * log(uniform01())) * cos(6.283185307179586 * uniform01()); }

void ldl_gen_prb(int seed, int kind, int n, int snr_db, int64_t *gram, int *e, int *col_shift) {
  double hr[PORTS][LAYERS], hi[PORTS][LAYERS];
  int hw_re[PORTS][LAYERS], hw_im[PORTS][LAYERS];
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ull);
  for (int w = 0; w < 8; w++) uniform01();
  double sigma = sqrt(pow(10.0, snr_db / 10.0) / 2.0);
  for (int p = 0; p < PORTS; p++) {
    for (int l = 0; l < LAYERS; l++) {
      hr[p][l] = gauss() * sigma;
      hi[p][l] = gauss() * sigma;
    }
  }
  if (kind == 1 || kind == 5) {
    // Cholesky factor of rho^|i-j| applied across layers
    double rho = 0.7, c[LAYERS][LAYERS];
    memset(c, 0, sizeof c);
    for (int i = 0; i < LAYERS; i++) {
      for (int j = 0; j <= i; j++) {
        double sum = pow(rho, i - j);
        for (int k = 0; k < j; k++) sum -= c[i][k] * c[j][k];
        c[i][j] = i == j ? sqrt(sum) : sum / c[j][j];
      }
    }
    for (int p = 0; p < PORTS; p++) {
      double tr[LAYERS], ti[LAYERS];
      for (int i = 0; i < LAYERS; i++) {
        tr[i] = 0.0;
        ti[i] = 0.0;
        for (int k = 0; k <= i; k++) {
          tr[i] += c[i][k] * hr[p][k];
          ti[i] += c[i][k] * hi[p][k];
        }
      }
      for (int i = 0; i < LAYERS; i++) {
        hr[p][i] = tr[i];
        hi[p][i] = ti[i];
      }
    }
  }
  if (kind == 5 && n >= 2) {
    for (int l = 0; l < n; l++) {
      double gain = pow(10.0, -1.5 * l / (n - 1));
      for (int p = 0; p < PORTS; p++) {
        hr[p][l] *= gain;
        hi[p][l] *= gain;
      }
    }
  }
  if (kind == 4 && n >= 3) {
    for (int p = 0; p < PORTS; p++) {
      double diff_re = 0.04 * hr[p][1], diff_im = 0.04 * hi[p][1];
      hr[p][1] = hr[p][0] + diff_re;
      hi[p][1] = hi[p][0] + diff_im;
      hr[p][2] = 20.0 * diff_re + 0.1 * hr[p][0] + 0.0005 * hr[p][2];
      hi[p][2] = 20.0 * diff_im + 0.1 * hi[p][0] + 0.0005 * hi[p][2];
    }
  }
  double peak = 1e-9;
  for (int p = 0; p < PORTS; p++) {
    for (int l = 0; l < n; l++) {
      if (fabs(hr[p][l]) > peak) peak = fabs(hr[p][l]);
      if (fabs(hi[p][l]) > peak) peak = fabs(hi[p][l]);
    }
  }
  int exponent = 0;
  while (exponent < 30 && peak * pow(2.0, exponent + 1) <= 32767.0) exponent++;
  if (kind == 3) exponent = 1;
  for (int p = 0; p < PORTS; p++) {
    for (int l = 0; l < LAYERS; l++) {
      hw_re[p][l] = (int)lround(hr[p][l] * pow(2.0, exponent));
      hw_im[p][l] = (int)lround(hi[p][l] * pow(2.0, exponent));
      if (kind == 3) {
        // 16 ports of 2^14 at E = 1: G' = 16 * 2^28 = 2^32, G = 2^32 * 2^-2 = 2^30
        hw_re[p][l] = p < 16 ? 16384 : 0;
        hw_im[p][l] = 0;
      }
    }
    if (kind == 2 && n >= 2) {
      hw_re[p][1] = hw_re[p][0] + (p == 3 ? 1 : 0);
      hw_im[p][1] = hw_im[p][0] - (p == 17 ? 1 : 0);
    }
  }
  int index = 0;
  for (int i = 0; i < LAYERS; i++) {
    for (int j = i; j < LAYERS; j++, index++) {
      int64_t re = 0, im = 0;
      for (int p = 0; p < PORTS; p++) {
        re += (int64_t)hw_re[p][i] * hw_re[p][j] + (int64_t)hw_im[p][i] * hw_im[p][j];
        im += (int64_t)hw_re[p][i] * hw_im[p][j] - (int64_t)hw_im[p][i] * hw_re[p][j];
      }
      gram[2 * index] = re;
      gram[2 * index + 1] = im;
    }
  }
  *e = exponent;

  // Column shifts by the tile exponent rule on each column, 15 for a zero column and 0 at or above n
  for (int l = 0; l < LAYERS; l++) {
    int shift = 0;
    if (l < n) {
      shift = 15;
      for (int p = 0; p < PORTS; p++) {
        int parts[2] = {hw_re[p][l], hw_im[p][l]};
        for (int part = 0; part < 2; part++) {
          while (shift > 0 && (parts[part] * (1 << shift) > 32767 || parts[part] * (1 << shift) < -32768))
            shift--;
        }
      }
    }
    col_shift[l] = shift;
  }
}

#ifdef __cplusplus
}
#endif
