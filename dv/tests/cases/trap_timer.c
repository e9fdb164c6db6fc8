// trap_timer: machine timer interrupts from the QEMU virt CLINT. The program arms
// mtimecmp a short time ahead, enables MTIE and MIE, and runs a counting loop; the handler
// counts the interrupt and re-arms mtimecmp, and after three interrupts disables MTIE.
// The interrupt epc is the next instruction of the loop, which the handler resumes at.
#include "case.h"

#define TIMER_DELTA 40
#define TICKS 3
static volatile u32 ticks;

u64 trap_handler(u64 mcause, u64 mepc, u64 mtval)
{
  (void)mtval;
  if (mcause != (MCAUSE_INT | IRQ_M_TIMER)) finish(0x10);
  ticks++;
  if (ticks >= TICKS) CSR_CLEAR(mie, MIE_MTIE);
  else *CLINT_MTIMECMP0 = *CLINT_MTIME + TIMER_DELTA;
  return mepc;
}

int main(void)
{
  u32 spins = 0;
  *CLINT_MTIMECMP0 = *CLINT_MTIME + TIMER_DELTA;
  CSR_SET(mie, MIE_MTIE);
  CSR_SET(mstatus, MSTATUS_MIE);
  while (ticks < TICKS) {
    spins++;
    if (spins > 1000000) return 1;
  }
  CSR_CLEAR(mstatus, MSTATUS_MIE);
  return 0;
}
