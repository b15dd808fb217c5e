/* ========================================================================== */
/* protocol.S : fragments for the rollback and I/O-log cases                  */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, slots

  /* Error answer, then a normal load */
  li    s2, DEV_ERROR
  .globl order_error_load
order_error_load:
  NORVC(lw a0, 0(s2))
  .globl order_normal_load
order_normal_load:
  lw    a1, 0(s0)
  sw    a1, 4(s0)

  /* Load and store to one word */
  li    a3, 0x22222222
  .globl store_after_load
store_after_load:
  lw    a2, 8(s0)
  sw    a3, 8(s0)
  sw    a2, 12(s0)

  /* Device store followed by a slow record */
  li    t0, 0x5A5A0001
  .globl replay_store
replay_store:
  sw    t0, DEV_TX_FIFO(s1)
  .globl replay_store_next
replay_store_next:
  mul   t1, t0, t0
  sw    t1, 16(s0)

  /* Device load replayed after a rollback */
  .globl replay_upset_load
replay_upset_load:
  lw    a4, DEV_RX_FIFO(s1)
  .globl replay_upset_next
replay_upset_next:
  addi  a5, a4, 1
  sw    a5, 20(s0)

  /* Device store, then device reads back to back */
  li    t0, 0x77
  .globl log_fill
log_fill:
  sw    t0, DEV_SCRATCH(s1)
  lw    a0, DEV_RX_FIFO(s1)
  lw    a1, DEV_RX_FIFO(s1)
  lw    a2, DEV_RX_FIFO(s1)
  lw    a3, DEV_RX_FIFO(s1)
  lw    a4, DEV_RX_FIFO(s1)
  lw    a5, DEV_RX_FIFO(s1)
  lw    a6, DEV_RX_FIFO(s1)
  lw    a7, DEV_RX_FIFO(s1)
  lw    t1, DEV_RX_FIFO(s1)
  .globl log_fill_last
log_fill_last:
  lw    t2, DEV_RX_FIFO(s1)
  .globl log_fill_end
log_fill_end:
  add   a0, a0, a1
  add   a2, a2, a3
  add   a4, a4, a5
  add   a6, a6, a7
  add   t1, t1, t2
  add   a0, a0, a2
  add   a4, a4, a6
  add   a0, a0, a4
  add   a0, a0, t1
  sw    a0, 24(s0)
  ret

  .data
  .align 4
slots:
  .word 0x0F0F0F0F
  .word 0
  .word 0x11111111
  .word 0
  .word 0
  .word 0
  .word 0
  .word 0
