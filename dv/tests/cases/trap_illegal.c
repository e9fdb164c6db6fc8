// trap_illegal: illegal-instruction exceptions. Four times, the program executes the
// all-zero word (always illegal); the handler checks the cause and that mtval holds the
// instruction bits, and resumes at the next instruction (mepc + 4).
#include "case.h"

static volatile u32 illegals;

u64 trap_handler(u64 mcause, u64 mepc, u64 mtval)
{
  if (mcause != CAUSE_ILLEGAL || mtval != 0) finish(0x10);
  illegals++;
  return mepc + 4;
}

int main(void)
{
  u32 acc = 7;
  for (int i = 0; i < 4; i++) {
    for (int k = 0; k < 16; k++) acc ^= acc << 3;
    __asm__ volatile(".word 0x00000000" ::: "memory");
  }
  return (illegals == 4 && acc != 0) ? 0 : 1;
}
