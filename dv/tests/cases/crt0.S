# crt0: start-up code of the project's test programs (RV64, machine mode, no compressed code).
# Sets the stack and global pointer, points mtvec at trap_entry, clears .bss, calls main and
# ends the run through the QEMU virt test finisher: 0x5555 (pass) when main returns 0, else
# 0x3333 with main's return value in bits 31:16 (fail). trap_entry saves the caller-saved
# registers, calls trap_handler(mcause, mepc, mtval), writes its return value to mepc and
# returns with mret. The default trap_handler (weak) fails the run. The commit-log converter
# stops at the symbol _finish_spin: nothing after the finisher store is part of the log.
  .equ FINISHER, 0x100000
  .equ FINISH_PASS, 0x5555
  .equ FINISH_FAIL, 0x3333

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la    sp, _stack_top
  .option push
  .option norelax
  la    gp, __global_pointer$
  .option pop
  la    t0, trap_entry
  csrw  mtvec, t0
  la    t0, _bss_start
  la    t1, _bss_end
1:
  bgeu  t0, t1, 2f
  sd    zero, 0(t0)
  addi  t0, t0, 8
  j     1b
2:
  call  main
  # fall through to finish with a0 = main's return value

  .globl finish
finish:
  li    t0, FINISHER
  li    t1, FINISH_PASS
  beqz  a0, 3f
  slli  a0, a0, 16
  li    t1, FINISH_FAIL
  or    t1, t1, a0
3:
  sw    t1, 0(t0)
  .globl _finish_spin
_finish_spin:
  j     _finish_spin  # spin, no wfi: QEMU warns of an idle hart under -icount sleep=off

  .align 4
  .globl trap_entry
trap_entry:
  addi  sp, sp, -128
  sd    ra, 0(sp)
  sd    t0, 8(sp)
  sd    t1, 16(sp)
  sd    t2, 24(sp)
  sd    a0, 32(sp)
  sd    a1, 40(sp)
  sd    a2, 48(sp)
  sd    a3, 56(sp)
  sd    a4, 64(sp)
  sd    a5, 72(sp)
  sd    a6, 80(sp)
  sd    a7, 88(sp)
  sd    t3, 96(sp)
  sd    t4, 104(sp)
  sd    t5, 112(sp)
  sd    t6, 120(sp)
  csrr  a0, mcause
  csrr  a1, mepc
  csrr  a2, mtval
  call  trap_handler
  csrw  mepc, a0
  ld    ra, 0(sp)
  ld    t0, 8(sp)
  ld    t1, 16(sp)
  ld    t2, 24(sp)
  ld    a0, 32(sp)
  ld    a1, 40(sp)
  ld    a2, 48(sp)
  ld    a3, 56(sp)
  ld    a4, 64(sp)
  ld    a5, 72(sp)
  ld    a6, 80(sp)
  ld    a7, 88(sp)
  ld    t3, 96(sp)
  ld    t4, 104(sp)
  ld    t5, 112(sp)
  ld    t6, 120(sp)
  addi  sp, sp, 128
  mret

  .weak trap_handler
trap_handler:
  li    a0, 0xff
  j     finish
