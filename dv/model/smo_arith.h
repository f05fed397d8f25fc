/* Bit-exact arithmetic of one detection job */
#ifndef SMO_ARITH_H
#define SMO_ARITH_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SMO_PORTS 32
#define SMO_LAYERS 8
#define SMO_RE_PER_PRB 12

typedef struct {
  int64_t re;
  int64_t im;
} smo_cint_t;

/* Per-job whitening factors */
typedef struct {
  int kmin;
  int32_t wp[SMO_PORTS];
} smo_whiten_t;

/* The floor sits this many powers of four below the median port */
#define SMO_NOISE_FLOOR_STEPS 3

/* Factorization result of one PRB */
typedef struct {
  int layers;
  int em[SMO_LAYERS];
  int erased[SMO_LAYERS];
  uint32_t beta[SMO_LAYERS];
  float sinr[SMO_LAYERS];
  float a[SMO_LAYERS];
  float gain[SMO_LAYERS];
  float lambda[SMO_LAYERS];
  smo_cint_t m16[SMO_LAYERS][SMO_LAYERS];
} smo_ldl_out_t;

/* Weights of one PRB */
typedef struct {
  int layers;
  int eh;
  int sw[SMO_LAYERS];
  smo_cint_t wc[SMO_LAYERS][SMO_PORTS];
} smo_weights_t;

int64_t smo_rnd(int64_t v, int s);
int64_t smo_sat(int64_t v, int bits);
int smo_bit_length(uint64_t v);
int smo_tile_exponent(const int16_t *values, int count);

float smo_recip(float m);
float smo_rsqrt(float f);
float smo_table_entry(int which, int index);
float smo_half_spacing(int qm);
float smo_lambda_cap(int qm, float lambda);
float smo_fadd(float a, float b);
void smo_range_error(const char *what, long value);
unsigned long smo_range_error_count(void);
void smo_column_shifts(int layers, const int16_t hw[SMO_PORTS][SMO_LAYERS][2], int *col_shift);
void smo_whiten_factors(const uint32_t *noise, uint32_t port_mask, smo_whiten_t *out);
void smo_m_rows(int layers, const float m[SMO_LAYERS][SMO_LAYERS][2], const int *col_shift, int *em,
                smo_cint_t m16[SMO_LAYERS][SMO_LAYERS]);

void smo_ldl_prb(int layers, smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *col_shift, const int *qm,
                 uint16_t llr_scale, smo_ldl_out_t *out);
void smo_weights_prb(const smo_ldl_out_t *ldl, const smo_whiten_t *whiten, int16_t hw[SMO_PORTS][SMO_LAYERS][2],
                     const int *col_shift, smo_weights_t *out);

int smo_llr_axis(int qm, uint32_t beta, int32_t x, int8_t *llr);
int smo_evm_axis(int qm, uint32_t beta, int32_t x);
float smo_report_sinr(float sum, uint32_t count);
float smo_report_mse(uint64_t err_sum, uint32_t re_count, int qm);

#ifdef __cplusplus
}
#endif

#endif
