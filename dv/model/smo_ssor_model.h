/* SSOR approximate inverse of one PRB */
#ifndef SMO_SSOR_MODEL_H
#define SMO_SSOR_MODEL_H

#include "smo_arith.h"

#ifdef __cplusplus
extern "C" {
#endif

void smo_ssor_prb(int layers, smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *col_shift, const int *qm,
                  uint16_t llr_scale, int sweeps, int omega, smo_ldl_out_t *out);
void smo_ssor_prb_tp(int layers, smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *col_shift,
                     const int *qm, uint16_t llr_scale, int sweeps, int omega, uint32_t tp_rows, float *noise,
                     smo_ldl_out_t *out);
unsigned long smo_ssor_error_count(void);
int smo_ssor_stage(int stage, int i, int j, int *re, int *im, int *e);

#ifdef __cplusplus
}
#endif

#endif
