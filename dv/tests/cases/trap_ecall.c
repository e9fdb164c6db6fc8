// trap_ecall: machine-mode environment calls. A loop does some work and an ecall on each of
// eight passes; the handler checks the cause, counts the call and resumes after the ecall
// (mepc + 4).
#include "case.h"

static volatile u32 ecalls;

u64 trap_handler(u64 mcause, u64 mepc, u64 mtval)
{
  (void)mtval;
  if (mcause != CAUSE_ECALL_M) finish(0x10);
  ecalls++;
  return mepc + 4;
}

int main(void)
{
  u32 acc = 1;
  for (int i = 0; i < 8; i++) {
    for (int k = 0; k < 20; k++) acc = acc * 3 + (u32)k;
    __asm__ volatile("ecall" ::: "memory");
  }
  return (ecalls == 8 && acc != 0) ? 0 : 1;
}
