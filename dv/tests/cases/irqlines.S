/* ========================================================================== */
/* irqlines.S : every interrupt line, its enable, and the NMI                 */
/* ========================================================================== */
#include "ksl_test.h"

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results
  li    s2, CLINT_MSIP
  li    s3, 1
  li    s4, 0
  li    s5, 64
  li    s6, 32
  csrsi mie, MIE_MSIE

  /* Line s4 alone is enabled, then raised */
  .globl line_loop
line_loop:
  sw    s4, DEV_LINE(s1)
  sll   t0, s3, s4
  bge   s4, s6, 1f
  csrw  CSR_MIRQEN0, t0
  csrw  CSR_MIRQEN1, zero
  j     2f
1:
  csrw  CSR_MIRQEN0, zero
  csrw  CSR_MIRQEN1, t0
2:
  sw    s3, 0(s2)
  lw    t0, 0(s2)
  .globl line_enable
line_enable:
  csrsi mstatus, MSTATUS_MIE
  .globl line_return
line_return:
  csrci mstatus, MSTATUS_MIE
  csrr  t1, CSR_MIRQEN0
  csrr  t2, CSR_MIRQEN1
  xor   t1, t1, t2
  add   a0, a0, t1
  addi  s4, s4, 1
  bne   s4, s5, line_loop

  la    t0, irq_count
  lw    a1, 0(t0)
  sw    a0, 0(s0)
  sw    a1, 4(s0)

  /* NMI with every line disabled */
  csrw  CSR_MIRQEN0, zero
  csrw  CSR_MIRQEN1, zero
  sw    s3, DEV_NMI(s1)
  lw    t0, DEV_NMI(s1)
  .globl nmi_point_lines
nmi_point_lines:
  NORVC(ecall)
  sw    zero, DEV_NMI(s1)
  lw    t0, DEV_NMI(s1)
  csrr  a0, mepc
  sw    a0, 8(s0)
  li    t0, 3
  sw    t0, DEV_LINE(s1)
  csrci mie, MIE_MSIE
  ret

  .data
  .align 4
results:
  .space 16
