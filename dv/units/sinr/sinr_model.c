// Binary32 operations of the scalar service and the report arithmetic of doc/ldl.rst, for tb_smo_sinr
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t bits_of(float x) {
  uint32_t v;
  memcpy(&v, &x, sizeof v);
  return v;
}

static float float_of(uint32_t v) {
  float x;
  memcpy(&x, &v, sizeof x);
  return x;
}

// Zero-exponent operands are zero, results below the smallest normal are +0
static float operand(uint32_t v) { return ((v >> 23) & 0xFF) == 0 ? 0.0f : float_of(v); }

static uint32_t result(float x) {
  uint32_t v = bits_of(x);
  return ((v >> 23) & 0xFF) == 0 ? 0u : v;
}

// Seed of entry i: the binary32 value nearest to 512 / (513 + 2i), all in (0.5, 1)
static float seed(int index) {
  long double exact = 512.0L / (long double)(513 + 2 * index);
  long double scaled = ldexpl(exact, 24);
  long double whole = floorl(scaled + 0.5L);
  return (float)ldexpl(whole, -24);
}

int sinr_model_mul(int a, int b) {
  volatile float x = operand((uint32_t)a);
  volatile float y = operand((uint32_t)b);
  volatile float z = x * y;
  return (int)result(z);
}

int sinr_model_add(int a, int b) {
  volatile float x = operand((uint32_t)a);
  volatile float y = operand((uint32_t)b);
  volatile float z = x + y;
  return (int)result(z);
}

int sinr_model_recip(int a) {
  uint32_t v = (uint32_t)a;
  int biased = (int)((v >> 23) & 0xFF);
  if ((v >> 31) || biased == 0) return 0;
  volatile float m = float_of((127u << 23) | (v & 0x7FFFFF));
  volatile float y0 = seed((int)((v >> 15) & 0xFF));
  volatile float t = m * y0;
  volatile float u = 2.0f - t;
  volatile float y1 = y0 * u;
  int scaled = (int)((bits_of(y1) >> 23) & 0xFF) - (biased - 127);
  if (scaled <= 0) return 0;
  return (int)((bits_of(y1) & 0x807FFFFFu) | ((uint32_t)scaled << 23));
}

int sinr_model_from_int(int value) {
  volatile float x = (float)(uint32_t)value;
  return (int)bits_of(x);
}

// Nearest binary32 of d_Q^2 for modulation code 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
int sinr_model_dd(int modulation) {
  static const float energy[4] = {2.0f, 10.0f, 42.0f, 170.0f};
  volatile float dd = 1.0f / energy[modulation & 3];
  return (int)bits_of(dd);
}

// Report record from the accumulators of one record
void sinr_model_record(int sum, int prbs, int err, int res, int modulation, int *sinr, int *mse) {
  *sinr = 0;
  *mse = 0;
  if (prbs != 0) {
    *sinr = sinr_model_mul(sum, sinr_model_recip(sinr_model_from_int(prbs)));
  }
  if (res != 0) {
    int scaled = sinr_model_mul(sinr_model_from_int(err), sinr_model_dd(modulation));
    int count = (int)bits_of(ldexpf(float_of((uint32_t)sinr_model_from_int(res)), 10));
    *mse = sinr_model_mul(scaled, sinr_model_recip(count));
  }
}

#ifdef __cplusplus
}
#endif
