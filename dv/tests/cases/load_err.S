/* ========================================================================== */
/* load_err.S : loads answered with an error                                  */
/* ========================================================================== */
#include "ksl_test.h"

/* Device store whose next record a test can make differ, so that the store is
   logged and replayed at the sequence number that the loads before it left */
#define COUNT_STORE(name)          \
  .balign 4;                       \
  .globl name;                     \
name:                              \
  NORVC(sw a5, DEV_SCRATCH(s1));   \
  .globl name##_next;              \
name##_next:                       \
  NORVC(addi a5, a5, 1)

/* Stores and loads into x0 taken behind a late load, 17 in all */
#define NEWER_REQUESTS             \
  sw    a5, 0(s4);                 \
  sw    a5, 4(s4);                 \
  sw    a5, 8(s4);                 \
  sw    a5, 12(s4);                \
  sw    a5, 16(s4);                \
  lw    zero, 0(s2);               \
  sw    a5, 20(s4);                \
  sw    a5, 24(s4);                \
  sw    a5, 28(s4);                \
  sw    a5, 32(s4);                \
  sw    a5, 36(s4);                \
  lw    zero, 4(s2);               \
  sw    a5, 40(s4);                \
  sw    a5, 44(s4);                \
  sw    a5, 48(s4);                \
  sw    a5, 52(s4);                \
  sw    a5, 56(s4)

  .text
  .globl test_main
test_main:
  li    s1, DEV_BASE
  la    s0, results
  la    s2, slow_words
  li    s3, DEV_ERROR
  la    s4, store_area
  la    s5, late_word
  li    a5, 0x11
  li    a3, 0
  li    a4, 0

  /* Error answers behind older reads of slow memory */
  .globl older_reads
older_reads:
  lw    zero, 0(s2)
  lw    zero, 4(s2)
  lw    zero, 8(s2)
  .globl older_error_load
older_error_load:
  NORVC(lw a3, 0(s3))
  COUNT_STORE(older_count)

  /* Loads into x0 whose answer comes after newer requests */
  .globl late_normal_load
late_normal_load:
  lw    zero, 0(s5)
  NEWER_REQUESTS
  .globl late_device_load
late_device_load:
  lw    zero, DEV_TX_COUNT(s1)
  NEWER_REQUESTS
  .globl late_error_load
late_error_load:
  NORVC(lw a3, 8(s3))
  COUNT_STORE(late_count)

  /* Error answer that the I/O log keeps for the replay */
  .globl replay_error_load
replay_error_load:
  NORVC(lw a4, 4(s3))
  COUNT_STORE(replay_count)

  /* Access fault that the core takes before the access, with exactly 15
     memory instructions, the trap handler's included, after an error answer */
  .globl early_fault_error
early_fault_error:
  NORVC(lw a3, 12(s3))
  sw    a5, 0(s4)
  sw    a5, 4(s4)
  sw    a5, 8(s4)
  sw    a5, 12(s4)
  sw    a5, 16(s4)
  .globl early_fault_load
early_fault_load:
  NORVC(lw a4, 16(s3))
  COUNT_STORE(early_count)

  lw    a0, 0(s4)
  lw    a1, 56(s4)
  lw    a2, DEV_SCRATCH(s1)
  sw    a0, 0(s0)
  sw    a1, 4(s0)
  sw    a2, 8(s0)
  sw    a3, 12(s0)
  sw    a4, 16(s0)
  ret

  .data
  .align 4
slow_words:
  .word 0x51000001, 0x51000002, 0x51000003, 0x51000004
late_word:
  .word 0x1A7E0001
store_area:
  .space 64
results:
  .space 24
