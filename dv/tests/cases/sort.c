// sort: insertion sort of 160 pseudo-random 32-bit keys, then a check that the result is
// ordered and that its sum equals the input's.
#include "case.h"

#define NKEYS 160
static i32 keys[NKEYS];

static void insertion_sort(i32 *v, int n)
{
  for (int i = 1; i < n; i++) {
    i32 key = v[i];
    int j = i - 1;
    while (j >= 0 && v[j] > key) {
      v[j + 1] = v[j];
      j--;
    }
    v[j + 1] = key;
  }
}

int main(void)
{
  u32 s = 0x5EED5u;
  i64 sum_in = 0;
  i64 sum_out = 0;
  for (int i = 0; i < NKEYS; i++) {
    keys[i] = (i32)case_rand(&s);
    sum_in += keys[i];
  }
  insertion_sort(keys, NKEYS);
  for (int i = 0; i < NKEYS; i++) {
    if (i > 0 && keys[i - 1] > keys[i]) return 1;
    sum_out += keys[i];
  }
  return sum_in == sum_out ? 0 : 2;
}
