/* Binary32 scalar service of doc/ldl.rst for the SSOR testbench: multiply, add, recip and rsqrt */
#include <math.h>
#include <stdint.h>
#include <string.h>

static float as_float(uint32_t bits) {
    float value;
    memcpy(&value, &bits, sizeof value);
    return value;
}

static uint32_t as_bits(float value) {
    uint32_t bits;
    memcpy(&bits, &value, sizeof bits);
    return bits;
}

/* Operands with a zero exponent field read as zero, and results below the smallest normal become +0 */
static float operand(uint32_t bits) {
    if (((bits >> 23) & 0xFF) == 0) return 0.0f;
    return as_float(bits);
}

static uint32_t result(float value) {
    uint32_t bits = as_bits(value);
    if (((bits >> 23) & 0xFF) == 0) return 0;
    return bits;
}

static float fmul(float a, float b) { return as_float(result(a * b)); }
static float fadd(float a, float b) { return as_float(result(a + b)); }

static float recip_seed(int index) { return (float)(512.0 / (513.0 + 2.0 * index)); }

static float rsqrt_seed(int index) {
    if (index < 128) return (float)(1.0 / sqrt(1.0 + (index + 0.5) / 128.0));
    return (float)(1.0 / sqrt(2.0 * (1.0 + (index - 128 + 0.5) / 128.0)));
}

static uint32_t recip(uint32_t bits) {
    if ((bits >> 31) || ((bits >> 23) & 0xFF) == 0) return 0;
    int e = (int)((bits >> 23) & 0xFF) - 127;
    float y0 = recip_seed((bits >> 15) & 0xFF);
    float m = as_float((bits & 0x7FFFFF) | (127u << 23));
    float t = fmul(m, y0);
    float u = fadd(2.0f, -t);
    float y1 = fmul(y0, u);
    return result(ldexpf(y1, -e));
}

/* x = f * 4^k with f in [1, 4) */
static uint32_t rsqrt(uint32_t bits) {
    if ((bits >> 31) || ((bits >> 23) & 0xFF) == 0) return 0;
    int e = (int)((bits >> 23) & 0xFF) - 127;
    int k = (e >= 0) ? e / 2 : -((1 - e) / 2);
    int odd = e - 2 * k;
    float f = as_float((bits & 0x7FFFFF) | ((uint32_t)(127 + odd) << 23));
    int index = odd ? 128 + (int)((bits >> 16) & 0x7F) : (int)((bits >> 16) & 0x7F);
    float y0 = rsqrt_seed(index);
    float h = ldexpf(f, -1);
    float t = fmul(y0, y0);
    float t2 = fmul(h, t);
    float u = fadd(1.5f, -t2);
    float y1 = fmul(y0, u);
    return result(ldexpf(y1, -k));
}

/* Verilator compiles this file as C++, so the DPI function keeps C linkage */
#ifdef __cplusplus
extern "C" int ssor_scalar_model(int op, int a, int b);
#endif

int ssor_scalar_model(int op, int a, int b) {
    uint32_t x = (uint32_t)a;
    uint32_t y = (uint32_t)b;
    switch (op) {
        case 0: return (int)result(operand(x) * operand(y));
        case 1: return (int)result(operand(x) + operand(y));
        case 2: return (int)recip(x);
        case 3: return (int)rsqrt(x);
        default: return 0;
    }
}
