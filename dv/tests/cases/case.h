// case.h: shared definitions of the project's test programs (freestanding RV64IM + Zicsr).
// main() returns 0 on success; crt0 turns the return value into the QEMU virt finisher code.
#ifndef CASE_H
#define CASE_H

typedef unsigned char      u8;
typedef unsigned short     u16;
typedef unsigned int       u32;
typedef unsigned long long u64;
typedef int                i32;
typedef long long          i64;

// QEMU virt machine: core-local interruptor of hart 0
#define CLINT_MTIMECMP0 ((volatile u64 *)0x02004000UL)
#define CLINT_MTIME     ((volatile u64 *)0x0200BFF8UL)

#define MCAUSE_INT      (1ULL << 63)
#define CAUSE_ILLEGAL   2
#define CAUSE_ECALL_U   8
#define CAUSE_ECALL_M   11
#define IRQ_M_TIMER     7

#define MSTATUS_MIE     (1UL << 3)
#define MSTATUS_MPP     (3UL << 11)
#define MIE_MTIE        (1UL << 7)

#define CSR_READ(csr) ({ u64 v_; __asm__ volatile("csrr %0, " #csr : "=r"(v_)); v_; })
#define CSR_WRITE(csr, v) __asm__ volatile("csrw " #csr ", %0" : : "r"((u64)(v)))
#define CSR_SET(csr, v) __asm__ volatile("csrs " #csr ", %0" : : "r"((u64)(v)))
#define CSR_CLEAR(csr, v) __asm__ volatile("csrc " #csr ", %0" : : "r"((u64)(v)))

// crt0: ends the run through the finisher (code 0 passes); callable from a trap handler.
void finish(u64 code) __attribute__((noreturn));

// Called by crt0's trap_entry; returns the address to resume at (written to mepc).
u64 trap_handler(u64 mcause, u64 mepc, u64 mtval);

// Small deterministic generator for test data (xorshift32).
static inline u32 case_rand(u32 *state)
{
  u32 x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

#endif
