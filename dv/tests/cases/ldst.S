/* ========================================================================== */
/* ldst.S : loads and stores with forwarding hazards                          */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  la    s0, buffer
  la    s1, results

  /* Store then load of the same word */
  li    t0, 0x11223344
  sw    t0, 0(s0)
  lw    a0, 0(s0)
  sw    a0, 0(s1)

  /* Byte and halfword stores overlapping a word */
  sb    zero, 1(s0)
  lw    a1, 0(s0)
  li    t1, 0xABCD
  sh    t1, 2(s0)
  lw    a2, 0(s0)
  li    t2, 0x5A
  sb    t2, 3(s0)
  lhu   a3, 2(s0)
  lb    a4, 3(s0)
  lbu   a5, 0(s0)
  sw    a1, 4(s1)
  sw    a2, 8(s1)
  sw    a3, 12(s1)
  sw    a4, 16(s1)
  sw    a5, 20(s1)

  /* Two stores to one word, youngest byte wins */
  li    t0, 0xFFFFFFFF
  sw    t0, 8(s0)
  sb    zero, 9(s0)
  sh    zero, 10(s0)
  sw    t0, 12(s0)
  lw    a0, 8(s0)
  lw    a1, 12(s0)
  sw    a0, 24(s1)
  sw    a1, 28(s1)

  /* Four stores then four loads back to back */
  li    t0, 0x01010101
  sw    t0, 16(s0)
  add   t0, t0, t0
  sw    t0, 20(s0)
  add   t0, t0, t0
  sw    t0, 24(s0)
  add   t0, t0, t0
  sw    t0, 28(s0)
  lw    a0, 28(s0)
  lw    a1, 16(s0)
  lw    a2, 24(s0)
  lw    a3, 20(s0)
  add   a0, a0, a1
  add   a0, a0, a2
  add   a0, a0, a3
  sw    a0, 32(s1)

  /* Load and store waiting together */
  .globl ld_st_order
ld_st_order:
  li    t0, 0x600D0001
  sw    t0, 32(s0)
  lw    a0, 32(s0)
  lw    a1, 40(s0)
  li    t0, 0x600D0002
  sw    t0, 36(s0)
  lw    a2, 36(s0)
  sh    t0, 34(s0)
  lw    a3, 32(s0)
  sw    a0, 36(s1)
  sw    a1, 40(s1)
  sw    a2, 44(s1)
  sw    a3, 48(s1)

  /* Copy loop with a store and load to the same address each pass */
  li    t1, 16
  la    t2, pattern
  addi  t3, s0, 64
copy:
  lw    t4, 0(t2)
  sw    t4, 0(t3)
  lw    t5, 0(t3)
  add   a4, a4, t5
  sb    t1, 1(t3)
  lh    t6, 0(t3)
  add   a4, a4, t6
  addi  t2, t2, 4
  addi  t3, t3, 4
  addi  t1, t1, -1
  bnez  t1, copy
  sw    a4, 52(s1)
  ret

  .data
  .align 4
pattern:
  .word 0x00000001, 0x80000002, 0x7FFF0003, 0x12340004
  .word 0xDEAD0005, 0xBEEF0006, 0x00FF0007, 0xFF000008
  .word 0x0F0F0009, 0xF0F0000A, 0x5555000B, 0xAAAA000C
  .word 0x1111000D, 0x2222000E, 0x3333000F, 0x44440010
buffer:
  .space 160
results:
  .space 64
