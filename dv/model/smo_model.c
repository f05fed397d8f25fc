/* Transaction-level reference model of the MIMO detector */
#include <stdlib.h>
#include <string.h>

#include "smo_model.h"
#include "smo_mem.h"

int smo_model_job(int64_t desc_addr, int desc_index_wrap, int precoder_build) {
  (void)desc_addr;
  (void)desc_index_wrap;
  (void)precoder_build;
  return 0;
}

int smo_model_expect(int64_t addr, unsigned char *v) {
  (void)addr;
  *v = 0;
  return 0;
}

void smo_model_cpl(int handle, int *status, int *detail, int *llr_bytes, int *report_count) {
  (void)handle;
  *status = 0;
  *detail = 0;
  *llr_bytes = 0;
  *report_count = 0;
}

int smo_model_job_bytes(int handle) {
  (void)handle;
  return 0;
}

int smo_model_stat(int handle, int seq_prb, int layer, int *sinr_bits, int *erased) {
  (void)handle;
  (void)seq_prb;
  (void)layer;
  *sinr_bits = 0;
  *erased = 0;
  return 0;
}

void smo_model_retire(int handle) { (void)handle; }
