// trap_priv: M -> U -> M round trips. Machine mode opens all memory to user mode with one
// PMP entry, sets mstatus.MPP = U and mepc = the user routine, and executes mret; the user
// routine runs a short loop and makes an ecall, which traps to machine mode (cause 8). The
// handler returns to machine mode (MPP = M) at the resume point saved before the mret.
// Three round trips.
#include "case.h"

#define TRIPS 3
static volatile u32 user_calls;
volatile u32 user_acc;
static volatile u64 resume_pc;

// User-mode routine: touches only t0..t2 and user_acc (no stack, no saved registers), so
// the machine-mode code resumes with its registers intact after the ecall.
void __attribute__((naked)) user_routine(void)
{
  __asm__ volatile(
      "la   t0, user_acc\n"
      "lw   t1, 0(t0)\n"
      "li   t2, 24\n"
      "2:\n"
      "slli t0, t1, 2\n"
      "add  t1, t1, t0\n"     // acc = acc * 5
      "addi t1, t1, 1\n"      // acc = acc * 5 + 1
      "addi t2, t2, -1\n"
      "bnez t2, 2b\n"
      "la   t0, user_acc\n"
      "sw   t1, 0(t0)\n"
      "ecall\n"
      "3:\n"
      "j    3b\n");
}

u64 trap_handler(u64 mcause, u64 mepc, u64 mtval)
{
  (void)mepc;
  (void)mtval;
  if (mcause != CAUSE_ECALL_U) finish(0x10);
  user_calls++;
  CSR_SET(mstatus, MSTATUS_MPP);  // return to machine mode
  return resume_pc;
}

int main(void)
{
  CSR_WRITE(pmpaddr0, ~0ULL);     // NAPOT, the whole address space
  CSR_WRITE(pmpcfg0, 0x1F);       // R, W, X, A = NAPOT
  for (int t = 0; t < TRIPS; t++) {
    __asm__ volatile(
        "la   t0, 1f\n"
        "sd   t0, 0(%0)\n"
        "li   t0, %1\n"
        "csrc mstatus, t0\n"      // MPP = U
        "csrw mepc, %2\n"
        "mret\n"
        "1:\n"
        :
        : "r"(&resume_pc), "i"(MSTATUS_MPP), "r"(user_routine)
        : "t0", "t1", "t2", "memory");
  }
  return (user_calls == TRIPS && user_acc != 0) ? 0 : 1;
}
