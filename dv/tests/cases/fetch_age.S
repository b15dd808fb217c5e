/* ========================================================================== */
/* fetch_age.S : store into the next instruction, then fence.i                */
/* ========================================================================== */
#include "ksl_test.h"

/* addi a0, a0, K */
#define ADDI_A0(k) (((k) << 20) | 0x00050513)

  .text
  .globl test_main
test_main:
  la    s2, patch_slot
  la    t3, patch_values
  li    s4, 0
  li    t2, 8

  /* The store and the word it patches share one 64-byte block */
  .option push
  .option norvc
  .align 6
  .globl patch_loop
patch_loop:
  lw    s3, 0(t3)
  li    a0, 0
  .globl patch_store
patch_store:
  sw    s3, 0(s2)
  fence.i
  .globl patch_slot
patch_slot:
  addi  a0, a0, 1
  add   s4, s4, a0
  addi  t3, t3, 4
  addi  t2, t2, -1
  bnez  t2, patch_loop
  .option pop

  la    t0, results
  sw    s4, 0(t0)
  ret

  .data
  .align 4
patch_values:
  .word ADDI_A0(2), ADDI_A0(3), ADDI_A0(5), ADDI_A0(7)
  .word ADDI_A0(11), ADDI_A0(13), ADDI_A0(17), ADDI_A0(19)
results:
  .word 0
