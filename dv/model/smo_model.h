/* Reference model and memory store of the MIMO detector, DPI-C side */
#ifndef SMO_MODEL_H
#define SMO_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* svBitVecVal is a 32-bit word in every simulator's svdpi.h */
typedef uint32_t smo_bitvec_t;

void smo_mem_clear(void);
void smo_mem_wr8(int64_t addr, unsigned char v);
unsigned char smo_mem_rd8(int64_t addr);
void smo_mem_rd_beat(int64_t addr, smo_bitvec_t *data);
void smo_mem_wr_beat(int64_t addr, const smo_bitvec_t *data, const smo_bitvec_t *strb);
int smo_mem_load(const char *path);
int smo_mem_dump(const char *path, int64_t addr, int64_t length, int append);

int smo_model_job(int64_t desc_addr, int desc_index_wrap, int precoder_build);
int smo_model_expect(int64_t addr, unsigned char *v);
void smo_model_cpl(int handle, int *status, int *detail, int *llr_bytes, int *report_count);
int smo_model_detail_ok(int handle, int detail);
int smo_model_job_bytes(int handle);
int smo_model_stat(int handle, int seq_prb, int layer, int *sinr_bits, int *erased);
int smo_model_beta(int handle, int seq_prb, int layer, int *beta);
int smo_model_weight(int handle, int seq_prb, int layer, int port, int *re, int *im);
int smo_model_scale(int handle, int seq_prb, int layer, float *lambda, float *gain);
int smo_model_x(int handle, int seq_prb, int symbol, int subcarrier, int layer, double *x_re, double *x_im);
void smo_model_retire(int handle);

#ifdef __cplusplus
}
#endif

#endif
