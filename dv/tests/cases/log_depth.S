/* ========================================================================== */
/* log_depth.S : replayed device store ahead of device loads                  */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results
  li    t0, 0x5A5A5A5A
  mv    a5, t0
  li    a0, 0
  li    a1, 0
  li    a2, 0
  li    a3, 0
  li    a4, 0

  /* The store is the log's only write and its last replay entry. Compressed
     instructions keep the whole sequence within the words fetched before
     the record queue throttles the fetch. */
  .balign 4
  .globl depth_store
depth_store:
  c.sw  a5, DEV_SCRATCH(s1)

  /* Records that queue behind the held store. The multiply retires two
     cycles late, so that the store is logged before its upset record is
     compared. */
  .globl depth_gap
depth_gap:
  mul   a0, a0, a5
  c.addi a1, 2
  c.addi a2, 3
  c.addi a3, 4
  c.addi a4, 5

  /* Device loads that may retire before their data */
  .globl depth_loads
depth_loads:
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  lw    zero, DEV_RX_FIFO(s1)
  .globl depth_end
depth_end:
  add   a0, a0, a1
  add   a2, a2, a3
  add   a0, a0, a2
  add   a0, a0, a4
  lw    a1, DEV_SCRATCH(s1)
  sw    a0, 0(s0)
  sw    a1, 4(s0)
  ret

  .data
  .align 4
results:
  .space 8
