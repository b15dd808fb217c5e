/* ========================================================================== */
/* replay_x0.S : device load into x0 between normal loads                     */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results
  la    t1, slow_word
  lw    a2, DEV_RX_FIFO(s1)
  li    a0, 0
  li    a1, 0

  /* The device load discards its data, so a core may retire it early */
  .globl x0_normal_load
x0_normal_load:
  lw    zero, 0(t1)
  .globl x0_device_load
x0_device_load:
  lw    zero, DEV_RX_FIFO(s1)
  .globl x0_after
x0_after:
  addi  a0, a0, 3
  addi  a1, a1, 5
  add   a0, a0, a1
  slli  a1, a0, 2
  xor   a0, a0, a1
  addi  a1, a1, 7

  /* The next pop shows whether the device saw the read more than once */
  .globl x0_check_load
x0_check_load:
  lw    a3, DEV_RX_FIFO(s1)
  lw    a4, 0(t1)
  sw    a0, 0(s0)
  sw    a2, 4(s0)
  sw    a3, 8(s0)
  sw    a4, 12(s0)
  ret

  .data
  .align 4
slow_word:
  .word 0x600DF00D
results:
  .space 16
