/* ========================================================================== */
/* stream.S : independent loads, stores and long straight-line code           */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, buffer
  la    s2, sums
  li    t5, 0

  /* Unrolled, so that fetches run far ahead of execution */
  .globl stream_start
stream_start:
  .rept 12
  lw    a0, 0(s0)
  lw    a1, 4(s0)
  lw    a2, 8(s0)
  lw    a3, 12(s0)
  lw    a4, 16(s0)
  lw    a5, 20(s0)
  add   t0, a0, a1
  add   t1, a2, a3
  add   t2, a4, a5
  sw    t0, 0(s2)
  sw    t1, 4(s2)
  sw    t2, 8(s2)
  lw    a6, DEV_RX_FIFO(s1)
  lw    a7, DEV_RX_FIFO(s1)
  lw    t3, DEV_RX_FIFO(s1)
  lw    t4, DEV_RX_FIFO(s1)
  add   t5, t5, a6
  add   t5, t5, a7
  xor   t5, t5, t3
  sub   t5, t5, t4
  sw    t5, DEV_TX_FIFO(s1)
  addi  s0, s0, 24
  addi  s2, s2, 12
  .endr
  .globl stream_end
stream_end:
  sw    t5, DEV_SCRATCH(s1)
  ret

  .data
  .align 4
buffer:
  .rept 80
  .word 0x10203040 + . - buffer
  .endr
sums:
  .space 160
