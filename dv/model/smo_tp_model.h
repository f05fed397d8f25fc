/* Transform-precoded UEs: sizes, scalars and phase 2 */
#ifndef SMO_TP_MODEL_H
#define SMO_TP_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SMO_TP_SIZES 53
#define SMO_TP_MAX_PRB 270
#define SMO_TP_MAX_M (12 * SMO_TP_MAX_PRB)

/* Unit twiddle start value and the rotation's inverse gain */
#define SMO_TP_UNIT_START 19897
#define SMO_TP_KINV_BITS 0x3F1B74EEu

typedef struct {
  int prbs;
  int m1;
  int m2;
  const char *pass1;
  const char *pass2;
} smo_tp_size_t;

typedef struct {
  float sinr;
  float mubar;
  float lambda;
  uint32_t beta;
  int x0;
  int el;
} smo_tp_scalars_t;

const smo_tp_size_t *smo_tp_size(int prbs);
int smo_tp_size_at(int index, int *prbs, int *m1, int *m2);
int64_t smo_tp_symbol_bytes(int prbs);
int64_t smo_tp_sample_offset(int prbs, int k);

void smo_tp_scalars_exact(int prbs, const float *a, const int *erased, int qm, uint16_t llr_scale,
                          smo_tp_scalars_t *out);
void smo_tp_scalars_ssor(int prbs, const float *g, const float *v, const int *erased, int qm, uint16_t llr_scale,
                         smo_tp_scalars_t *out);
void smo_tp_start(float lambda, int m, int *x0, int *el);
float smo_tp_lambda_cap(int qm);

uint32_t smo_tp_angle_step(int m);
void smo_tp_twiddle(int m, int start, int j, int32_t *re, int32_t *im);
int smo_tp_idft(int prbs, int x0, int el, const int16_t *q, int32_t *x, int16_t *w);
int smo_tp_trace(int block, int *shifts, int *sigma);

int smo_tp_demap(int qm, uint32_t beta, int n, int32_t xre, int32_t xim, int8_t *llr, int *sample);

#ifdef __cplusplus
}
#endif

#endif
