/* ========================================================================== */
/* crt.S : start-up code, trap handler and HTIF exit                          */
/* ========================================================================== */
#include "ksl_test.h"

/* -------------------------------------------------------------------------- */
/* Start                                                                      */
/* -------------------------------------------------------------------------- */
  .section .text.init, "ax"
  .globl _start
_start:
  la    t0, trap_entry
  csrw  mtvec, t0

  /* Every register gets a value, so the shadow copy is defined from here on */
  li    x1, 0
  li    x3, 0
  li    x4, 0
  li    x5, 0
  li    x6, 0
  li    x7, 0
  li    x8, 0
  li    x9, 0
  li    x10, 0
  li    x11, 0
  li    x12, 0
  li    x13, 0
  li    x14, 0
  li    x15, 0
  li    x16, 0
  li    x17, 0
  li    x18, 0
  li    x19, 0
  li    x20, 0
  li    x21, 0
  li    x22, 0
  li    x23, 0
  li    x24, 0
  li    x25, 0
  li    x26, 0
  li    x27, 0
  li    x28, 0
  li    x29, 0
  li    x30, 0
  li    x31, 0
  la    sp, stack_top
  csrw  mscratch, zero
  csrw  mepc, zero
  csrw  mcause, zero
  csrw  mtval, zero
  csrw  mie, zero

  call  test_main

  .globl test_end
test_end:
  la    t0, tohost
  li    t1, 1
  sw    t1, 0(t0)
1:
  j     1b

/* -------------------------------------------------------------------------- */
/* Trap handler                                                               */
/* -------------------------------------------------------------------------- */
/* Placed at the NMI vector. Exceptions and the NMI placeholders step over a
   32-bit instruction; the software interrupt is cleared at the CLINT. */
  .section .text.trap, "ax"
  .globl trap_entry
trap_entry:
  addi  sp, sp, -16
  sw    t0, 0(sp)
  sw    t1, 4(sp)
  sw    t2, 8(sp)
  csrr  t0, mcause
  bltz  t0, trap_interrupt

  /* exception */
  csrr  t1, mepc
  addi  t1, t1, 4
  csrw  mepc, t1
  la    t1, trap_record
  lw    t2, 0(t1)
  addi  t2, t2, 1
  sw    t2, 0(t1)
  andi  t2, t2, 0x1C
  add   t2, t2, t1
  sw    t0, 4(t2)
  csrr  t0, mtval
  sw    t0, 36(t2)
  j     trap_exit

trap_interrupt:
  li    t1, CLINT_MSIP
  sw    zero, 0(t1)
  lw    t2, 0(t1)
  la    t1, irq_count
  lw    t2, 0(t1)
  addi  t2, t2, 1
  sw    t2, 0(t1)

trap_exit:
  lw    t0, 0(sp)
  lw    t1, 4(sp)
  lw    t2, 8(sp)
  addi  sp, sp, 16
  mret

/* -------------------------------------------------------------------------- */
/* Data                                                                       */
/* -------------------------------------------------------------------------- */
  .data
  .align 4
  .globl trap_record
trap_record:
  .space 72
  .globl irq_count
irq_count:
  .word 0

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
