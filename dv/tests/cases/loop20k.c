// loop20k: the loop kernel of the no-overflow measurement, about 20,000 retired
// instructions: a checksum over a 246-word table, ten passes. The inner loop is a load, a
// shift and add, and a data-dependent branch (taken when the word's low byte is non-zero)
// before the backward loop branch.
#include "case.h"

#define WORDS 246
#define PASSES 10
static u32 table[WORDS];
volatile u32 loop_result;

int main(void)
{
  u32 s = 0x2000u;
  u32 acc = 0;
  for (int i = 0; i < WORDS; i++) table[i] = case_rand(&s);
  for (int p = 0; p < PASSES; p++) {
    for (int i = 0; i < WORDS; i++) {
      u32 v = table[i];
      acc = (acc << 1) + v;
      if ((v & 0xFF) == 0) acc ^= 0x5A5A5A5Au;
    }
  }
  loop_result = acc;
  return 0;
}
