// fir: 16-tap integer FIR filter over 384 samples (Q15 coefficients, 32-bit accumulate),
// checked against a second pass that walks the taps in reverse order.
#include "case.h"

#define TAPS 16
#define NSAMP 384
static i32 x[NSAMP + TAPS];
static i32 y[NSAMP];
static const i32 h[TAPS] = {
  -120, -310, 140, 1020, 2280, 3610, 4580, 4950,
  4950, 4580, 3610, 2280, 1020, 140, -310, -120
};

static void fir_fwd(void)
{
  for (int n = 0; n < NSAMP; n++) {
    i32 acc = 0;
    for (int k = 0; k < TAPS; k++) acc += h[k] * x[n + TAPS - 1 - k];
    y[n] = acc >> 15;
  }
}

static int fir_check(void)
{
  for (int n = 0; n < NSAMP; n += 8) {
    i32 acc = 0;
    for (int k = TAPS - 1; k >= 0; k--) acc += x[n + k] * h[TAPS - 1 - k];
    if ((acc >> 15) != y[n]) return 1;
  }
  return 0;
}

int main(void)
{
  u32 s = 0xC0FFEEu;
  for (int i = 0; i < NSAMP + TAPS; i++) x[i] = (i32)(case_rand(&s) & 0xFFFF) - 32768;
  fir_fwd();
  return fir_check();
}
