/* ========================================================================== */
/* fetch_store.S : stores into the block of the code that runs next           */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  la    s2, loop_slot
  li    s3, 0x5A5A
  li    t2, 24

  /* The loop and the word that it stores share one 64-byte block, so every
     fetch of the loop overlaps a store issued ahead of its retirement. */
  .align 6
  .globl store_loop
store_loop:
  addi  a0, a0, 1
  addi  a1, a1, 3
  addi  a2, a2, 5
  addi  a3, a3, 7
  addi  a4, a4, 11
  addi  a5, a5, 13
  sw    s3, 0(s2)
  addi  t2, t2, -1
  bnez  t2, store_loop
  j     store_done

  .align 2
  .globl loop_slot
loop_slot:
  .word 0

store_done:
  lw    a6, 0(s2)
  add   a0, a0, a6
  la    t0, results
  sw    a0, 0(t0)
  ret

  .data
  .align 4
results:
  .word 0
