/* ========================================================================== */
/* smc.S : code copied by stores, then fetched                                */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  addi  sp, sp, -16
  sw    ra, 0(sp)
  la    s0, results
  la    s2, code_copy
  li    s4, 0

  /* Copy the routine, patch its constant, run it; twice */
  li    s3, 3
copy_round:
  la    t0, routine
  la    t1, routine_end
  mv    t2, s2
copy_word:
  lw    t3, 0(t0)
  sw    t3, 0(t2)
  addi  t0, t0, 4
  addi  t2, t2, 4
  bltu  t0, t1, copy_word
  lw    t3, 0(s2)
  slli  t4, s3, 20
  add   t3, t3, t4
  sw    t3, 0(s2)
  fence.i
  .globl smc_call
smc_call:
  li    a0, 5
  jalr  ra, 0(s2)
  add   s4, s4, a0
  addi  s3, s3, 4
  li    t5, 15
  bltu  s3, t5, copy_round
  sw    s4, 0(s0)

  lw    ra, 0(sp)
  addi  sp, sp, 16
  ret

  /* Copied routine: a0 = (a0 + K) * 3, K patched by the caller */
  .align 2
  .option push
  .option norvc
routine:
  addi  a0, a0, 0
  slli  t6, a0, 1
  add   a0, a0, t6
  ret
routine_end:
  .option pop

  .section .code_copy, "aw", @nobits
  .align 4
code_copy:
  .space 64

  .data
  .align 4
results:
  .space 16
