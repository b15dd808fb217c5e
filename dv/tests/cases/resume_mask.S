/* ========================================================================== */
/* resume_mask.S : device accesses with line 0 and MIE enabled                */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results
  li    t0, 1
  csrw  CSR_MIRQEN0, t0
  csrsi mstatus, MSTATUS_MIE

  /* Device write, then reads and a write whose records a test makes differ */
  li    t0, 0x5A5A0001
  sw    t0, DEV_SCRATCH(s1)
  .globl mask_read
mask_read:
  lw    a0, DEV_RX_FIFO(s1)
  lw    a1, DEV_SCRATCH(s1)
  .globl mask_write
mask_write:
  sw    a0, DEV_TX_FIFO(s1)
  lw    a3, DEV_TX_SUM(s1)
  .globl mask_second_read
mask_second_read:
  lw    a2, DEV_RX_FIFO(s1)
  add   a4, a0, a2

  csrci mstatus, MSTATUS_MIE
  csrw  CSR_MIRQEN0, zero
  sw    a0, 0(s0)
  sw    a1, 4(s0)
  sw    a2, 8(s0)
  sw    a3, 12(s0)
  sw    a4, 16(s0)
  ret

  .data
  .align 4
results:
  .space 32
