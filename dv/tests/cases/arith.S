/* ========================================================================== */
/* arith.S : arithmetic, multiply, divide and branches                        */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  addi  sp, sp, -16
  sw    ra, 0(sp)
  la    s0, results
  li    s1, DEV_BASE

  /* Fibonacci with a branch per step */
  li    a0, 0
  li    a1, 1
  li    t0, 24
fib_loop:
  add   a2, a0, a1
  mv    a0, a1
  mv    a1, a2
  addi  t0, t0, -1
  bnez  t0, fib_loop
  sw    a1, 0(s0)

  /* Multiply and divide corner values */
  li    t1, -7
  li    t2, 3
  mul   a3, t1, t2
  mulh  a4, t1, t2
  mulhu a5, t1, t2
  mulhsu a6, t1, t2
  div   a7, t1, t2
  rem   s2, t1, t2
  divu  s3, t1, t2
  remu  s4, t1, t2
  div   s5, t1, zero
  rem   s6, t1, zero
  li    t3, 0x80000000
  li    t4, -1
  div   s7, t3, t4
  rem   s8, t3, t4
  sw    a3, 4(s0)
  sw    a4, 8(s0)
  sw    a5, 12(s0)
  sw    a6, 16(s0)
  sw    a7, 20(s0)
  sw    s2, 24(s0)
  sw    s3, 28(s0)
  sw    s4, 32(s0)
  sw    s5, 36(s0)
  sw    s6, 40(s0)
  sw    s7, 44(s0)
  sw    s8, 48(s0)

  /* Shifts, compares and logic */
  li    t1, 0x12345678
  slli  t2, t1, 7
  srli  t3, t1, 9
  srai  t4, t2, 3
  slt   t5, t4, t1
  sltu  t6, t4, t1
  xor   a2, t2, t3
  or    a3, a2, t4
  and   a4, a3, t1
  sub   a5, a4, t6
  sw    a5, 52(s0)
  sw    t5, 56(s0)

  /* Nested loops with every branch kind */
  li    a0, 0
  li    t0, 0
outer:
  li    t1, 0
inner:
  add   a0, a0, t1
  xor   a0, a0, t0
  addi  t1, t1, 1
  blt   t1, t0, inner
  addi  t0, t0, 1
  li    t2, 9
  bltu  t0, t2, outer
  bge   a0, zero, 1f
  neg   a0, a0
1:
  sw    a0, 60(s0)
  sw    a0, DEV_TX_FIFO(s1)

  /* Straight-line code for long fetch bursts */
  li    a1, 1
  .globl straight_line
straight_line:
  .rept 96
  slli  a2, a1, 1
  add   a1, a1, a2
  xori  a1, a1, 0x35
  .endr
  sw    a1, 64(s0)
  sw    a1, DEV_TX_FIFO(s1)

  /* Call and return */
  li    a0, 10
  call  sum_to
  sw    a0, 68(s0)
  lw    a3, DEV_TX_COUNT(s1)
  sw    a3, 72(s0)

  lw    ra, 0(sp)
  addi  sp, sp, 16
  ret

sum_to:
  li    t0, 0
2:
  add   t0, t0, a0
  addi  a0, a0, -1
  bgtz  a0, 2b
  mv    a0, t0
  ret

  .data
  .align 4
results:
  .space 128
