/* ========================================================================== */
/* irq.S : interrupts, NMI and WFI                                            */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results
  li    s2, CLINT_MSIP
  li    s3, 1

  /* Interrupt taken right after the mstatus write */
  csrsi mie, MIE_MSIE
  li    t0, 1 << 3
  csrw  CSR_MIRQEN0, t0
  li    a0, 0
  li    t2, 3
irq_loop:
  sw    s3, 0(s2)
  lw    t0, 0(s2)
  .globl irq_enable
irq_enable:
  csrsi mstatus, MSTATUS_MIE
  .globl irq_return
irq_return:
  csrci mstatus, MSTATUS_MIE
  addi  a0, a0, 1
  addi  t2, t2, -1
  bnez  t2, irq_loop
  la    t0, irq_count
  lw    a1, 0(t0)
  sw    a0, 0(s0)
  sw    a1, 4(s0)
  csrr  a2, mstatus
  sw    a2, 8(s0)

  /* NMI: raised through the device, taken at the marked instruction */
  sw    s3, DEV_NMI(s1)
  lw    t0, DEV_NMI(s1)
  .globl nmi_point
nmi_point:
  NORVC(ecall)
  sw    zero, DEV_NMI(s1)
  lw    t0, DEV_NMI(s1)
  csrr  a0, mepc
  sw    a0, 12(s0)

  /* WFI with a pending, disabled interrupt, then a device read */
  sw    s3, 0(s2)
  lw    t0, 0(s2)
  .globl wfi_point
wfi_point:
  wfi
  lw    a3, DEV_RX_FIFO(s1)
  sw    zero, 0(s2)
  lw    t0, 0(s2)
  lw    a4, DEV_RX_FIFO(s1)
  sw    a3, 16(s0)
  sw    a4, 20(s0)
  csrci mie, MIE_MSIE
  ret

  .data
  .align 4
results:
  .space 32
