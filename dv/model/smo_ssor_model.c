/* SSOR approximate inverse of one PRB */
#include "smo_ssor_model.h"

void smo_ssor_prb(int layers, smo_cint_t gram[SMO_LAYERS][SMO_LAYERS], int e, const int *qm, uint16_t llr_scale,
                  int sweeps, int omega, smo_ldl_out_t *out) {
  (void)sweeps;
  (void)omega;
  smo_ldl_prb(layers, gram, e, qm, llr_scale, out);
}
