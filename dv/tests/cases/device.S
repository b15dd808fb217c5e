/* ========================================================================== */
/* device.S : device registers with side effects                              */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results

  /* Read-to-clear status */
  li    t0, 0x5
  sw    t0, DEV_SET(s1)
  lw    a0, DEV_STATUS(s1)
  lw    a1, DEV_STATUS(s1)
  sw    a0, 0(s0)
  sw    a1, 4(s0)

  /* Transmit pushes and receive pops */
  li    t0, 0x1234
  sw    t0, DEV_TX_FIFO(s1)
  addi  t0, t0, 0x111
  sw    t0, DEV_TX_FIFO(s1)
  addi  t0, t0, 0x111
  sw    t0, DEV_TX_FIFO(s1)
  lw    a2, DEV_RX_FIFO(s1)
  lw    a3, DEV_RX_FIFO(s1)
  lw    a4, DEV_TX_COUNT(s1)
  lw    a5, DEV_TX_SUM(s1)
  sw    a2, 8(s0)
  sw    a3, 12(s0)
  sw    a4, 16(s0)
  sw    a5, 20(s0)

  /* Descriptor in memory, then the doorbell */
  .globl doorbell
doorbell:
  la    t1, descriptor
  li    t0, 0xD0000001
  sw    t0, 0(t1)
  li    t0, 0xD0000002
  sw    t0, 4(t1)
  li    t0, 0xD0000003
  sw    t0, 8(t1)
  li    t0, 0xD0000004
  sw    t0, 12(t1)
  sw    t1, DEV_DOORBELL(s1)
  lw    a0, DEV_DB_SUM(s1)
  lw    a1, DEV_STATUS(s1)
  sw    a0, 24(s0)
  sw    a1, 28(s0)

  /* Second descriptor, one word rewritten twice */
  li    t0, 0xE0000001
  sw    t0, 0(t1)
  li    t0, 0xE0000011
  sw    t0, 0(t1)
  sw    t1, DEV_DOORBELL(s1)
  lw    a0, DEV_DB_SUM(s1)
  sw    a0, 32(s0)

  /* Normal load, then a device load */
  .globl replay_order
replay_order:
  lw    a2, 0(t1)
  .globl replay_device_load
replay_device_load:
  lw    a3, DEV_RX_FIFO(s1)
  lw    a4, 4(t1)
  lw    a5, DEV_RX_FIFO(s1)
  add   a2, a2, a4
  sw    a2, 36(s0)
  sw    a3, 40(s0)
  sw    a5, 44(s0)

  /* Five device writes, then a tight loop in registers */
  .globl store_pileup
store_pileup:
  li    t0, 0x100
  sw    t0, DEV_TX_FIFO(s1)
  addi  t0, t0, 1
  sw    t0, DEV_SCRATCH(s1)
  addi  t0, t0, 1
  sw    t0, DEV_TX_FIFO(s1)
  addi  t0, t0, 1
  sw    t0, DEV_TX_FIFO(s1)
  addi  t0, t0, 1
  .globl pileup_last_store
pileup_last_store:
  sw    t0, DEV_SCRATCH(s1)
  li    a0, 0
  .globl pileup_mismatch
pileup_mismatch:
  li    a1, 40
  .globl pileup_loop
pileup_loop:
  add   a0, a0, a1
  slli  a2, a0, 3
  xor   a0, a0, a2
  addi  a1, a1, -1
  bnez  a1, pileup_loop
  .globl store_pileup_end
store_pileup_end:
  sw    a0, 48(s0)
  lw    a3, DEV_SCRATCH(s1)
  lw    a4, DEV_TX_COUNT(s1)
  sw    a3, 52(s0)
  sw    a4, 56(s0)

  /* Device polls in a loop */
  .globl device_poll
device_poll:
  li    t2, 6
poll_loop:
  .globl late_read
late_read:
  lw    a0, DEV_RX_FIFO(s1)
  add   a1, a1, a0
  sw    a0, DEV_TX_FIFO(s1)
  addi  t2, t2, -1
  bnez  t2, poll_loop
  sw    a1, 60(s0)
  lw    a2, DEV_TX_SUM(s1)
  sw    a2, 64(s0)
  ret

  .data
  .align 4
descriptor:
  .space 16
results:
  .space 80
