/* ========================================================================== */
/* trap.S : CSR writes, exceptions and mret                                   */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results

  /* Shadowed CSR writes and read-back */
  li    t0, 0x13579BDF
  csrw  mscratch, t0
  csrr  a0, mscratch
  csrrw a1, mscratch, a0
  li    t0, 0x80000444
  csrw  mepc, t0
  csrr  a2, mepc
  csrwi mcause, 7
  csrr  a3, mcause
  li    t0, 0xFEEDF00D
  csrw  mtval, t0
  csrrs a4, mtval, zero
  csrsi mie, MIE_MSIE
  csrc  mie, t0
  csrr  a5, mie
  sw    a0, 0(s0)
  sw    a2, 4(s0)
  sw    a3, 8(s0)
  sw    a4, 12(s0)
  sw    a5, 16(s0)

  /* Environment call */
  NORVC(ecall)
  .globl after_ecall
after_ecall:
  csrr  a0, mepc
  csrr  a1, mcause
  sw    a0, 20(s0)
  sw    a1, 24(s0)

  /* Illegal instruction */
  .globl illegal
illegal:
  .word 0xFFFFFFFF
  csrr  a0, mtval
  sw    a0, 28(s0)

  /* Misaligned load */
  la    t1, words
  NORVC(lw a1, 1(t1))
  NORVC(lh a2, 3(t1))
  csrr  a0, mtval
  sw    a0, 32(s0)

  /* Load answered with an error, then device polls */
  .globl load_error
load_error:
  li    t1, DEV_ERROR
  NORVC(lw a3, 0(t1))
  csrr  a0, mcause
  csrr  a1, mtval
  sw    a0, 36(s0)
  sw    a1, 40(s0)
  .globl load_error_poll
load_error_poll:
  li    t2, 4
1:
  lw    a4, DEV_RX_FIFO(s1)
  add   a5, a5, a4
  addi  t2, t2, -1
  bnez  t2, 1b
  sw    a5, 44(s0)

  /* mret into a new mstatus */
  csrr  a0, mstatus
  la    t0, 2f
  csrw  mepc, t0
  li    t0, 0x80
  csrs  mstatus, t0
  mret
2:
  csrr  a1, mstatus
  sw    a0, 48(s0)
  sw    a1, 52(s0)
  la    t0, trap_record
  lw    a2, 0(t0)
  sw    a2, 56(s0)
  ret

  .data
  .align 4
words:
  .word 0x03020100, 0x07060504
results:
  .space 64
