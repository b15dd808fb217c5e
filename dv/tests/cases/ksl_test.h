/* ========================================================================== */
/* ksl_test.h : addresses and macros for the test programs                   */
/* ========================================================================== */
#define DEV_BASE      0x40000000
#define DEV_STATUS    0x000
#define DEV_SET       0x004
#define DEV_TX_FIFO   0x008
#define DEV_RX_FIFO   0x00C
#define DEV_TX_COUNT  0x010
#define DEV_TX_SUM    0x014
#define DEV_DOORBELL  0x018
#define DEV_DB_SUM    0x01C
#define DEV_SCRATCH   0x020
#define DEV_NMI       0x024
#define DEV_IRQ       0x028
#define DEV_LINE      0x02C
#define DEV_ERROR     0x40000F00
#define CLINT_MSIP    0x02000000

#define MSTATUS_MIE   0x8
#define MIE_MSIE      0x8
#define CSR_MIRQEN0   0x7C0
#define CSR_MIRQEN1   0x7C1

/* Trapping instructions stay 32 bits wide so that the handler can step over them */
#define NORVC(...) .option push; .option norvc; __VA_ARGS__; .option pop
