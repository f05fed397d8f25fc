/* DPI wrapper of the C model's IDFT for the smo_idft testbench: words in, x(n) of each data symbol out */
#include <stdint.h>
#include <string.h>

#include "../../model/smo_tp_model.h"

#define SYMBOLS 28

static int16_t words[2 * SMO_TP_MAX_M];
static int32_t x[SYMBOLS][2 * SMO_TP_MAX_M];
static int16_t w[SYMBOLS][2 * SMO_TP_MAX_M];

void idft_tb_word(int k, int re, int im) {
  if (k < 0 || k >= SMO_TP_MAX_M) return;
  words[2 * k] = (int16_t)re;
  words[2 * k + 1] = (int16_t)im;
}

int idft_tb_run(int prbs, int x0, int el, int symbol) {
  if (symbol < 0 || symbol >= SYMBOLS) return 0;
  return smo_tp_idft(prbs, x0, el, words, x[symbol], w[symbol]);
}

int idft_tb_x(int symbol, int n, int part) {
  if (symbol < 0 || symbol >= SYMBOLS || n < 0 || n >= SMO_TP_MAX_M) return 0;
  return x[symbol][2 * n + (part & 1)];
}

/* Pass-1 output w(k1, n2) at index k1 + M1 n2 */
int idft_tb_w(int symbol, int index, int part) {
  if (symbol < 0 || symbol >= SYMBOLS || index < 0 || index >= SMO_TP_MAX_M) return 0;
  return w[symbol][2 * index + (part & 1)];
}
