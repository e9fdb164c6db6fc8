// matmul: 14 x 14 integer matrix multiply C = A * B (row-column order), checked against a
// second product computed in row-by-row accumulate order.
#include "case.h"

#define N 14
static i32 a[N][N];
static i32 b[N][N];
static i32 c[N][N];
static i32 d[N][N];

int main(void)
{
  u32 s = 0xBEEF01u;
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = (i32)(case_rand(&s) & 0xFF) - 128;
      b[i][j] = (i32)(case_rand(&s) & 0xFF) - 128;
    }
  }
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      i32 acc = 0;
      for (int k = 0; k < N; k++) acc += a[i][k] * b[k][j];
      c[i][j] = acc;
    }
  }
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) d[i][j] = 0;
    for (int k = 0; k < N; k++) {
      for (int j = 0; j < N; j++) d[i][j] += a[i][k] * b[k][j];
    }
  }
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      if (c[i][j] != d[i][j]) return 1;
    }
  }
  return 0;
}
