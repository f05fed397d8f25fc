/* Reference model of a precoding job */
#ifndef SMO_PREC_MODEL_H
#define SMO_PREC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SMO_PREC_SYMBOLS 14

/* Bytes of the output grid in one OFDM symbol; written is 1 for each byte the job writes */
typedef struct {
  uint64_t base;
  uint64_t size;
  uint8_t *bytes;
  uint8_t *written;
} smo_prec_range_t;

typedef struct {
  int status;
  int detail;
  uint32_t detail_mask;
  uint32_t grid_bytes;
  int n_ranges;
  smo_prec_range_t ranges[SMO_PREC_SYMBOLS];
} smo_prec_result_t;

typedef void (*smo_prec_hook_t)(uint64_t desc_addr, smo_prec_result_t *out);

/* Set in smo_model.c's job entry: precoding jobs of the precoder build go here while it is set */
extern smo_prec_hook_t smo_prec_hook;

void smo_prec_model_install(int on);
void smo_prec_job(uint64_t desc_addr, smo_prec_result_t *out);

/* Grid bytes of the last precoding job, until it is retired; 0 unless every byte is one the job writes */
int smo_prec_grid(uint64_t addr, uint8_t *buffer, uint64_t length);

/* Weights of one PRB of the last precoding job, in work order; w16 and wn hold I, Q of port p of the layer at
   2p, 2p + 1. Returns 0 past the job's PRBs or layers. */
int smo_prec_trace(int seq_prb, int layer, int32_t *w16, int32_t *wn, int64_t *norm, uint32_t *g_bits,
                   int32_t *q, int32_t *t, int32_t *erased);

#ifdef __cplusplus
}
#endif

#endif
