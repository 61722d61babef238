/* ==========================================================================
 * crt0.S  Reset entry, register init and test end
 * ========================================================================== */

#include "plant.h"

    .section .text.init, "ax"
    .globl _start
_start:
    /* Integer registers */
    li      x1, 0
    li      x2, 0
    li      x3, 0
    li      x4, 0
    li      x5, 0
    li      x6, 0
    li      x7, 0
    li      x8, 0
    li      x9, 0
    li      x10, 0
    li      x11, 0
    li      x12, 0
    li      x13, 0
    li      x14, 0
    li      x15, 0
    li      x16, 0
    li      x17, 0
    li      x18, 0
    li      x19, 0
    li      x20, 0
    li      x21, 0
    li      x22, 0
    li      x23, 0
    li      x24, 0
    li      x25, 0
    li      x26, 0
    li      x27, 0
    li      x28, 0
    li      x29, 0
    li      x30, 0
    li      x31, 0

    /* Machine state */
    la      t0, crt_trap
    csrw    mtvec, t0
    li      t0, MSTATUS_FS_DIRTY
    csrw    mstatus, t0
    csrw    mie, zero

    /* Stack and global pointer */
    la      sp, __stack_top
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop

#ifdef __riscv_flen
    /* FP registers and fcsr */
    fmv.d.x f0, zero
    fmv.d.x f1, zero
    fmv.d.x f2, zero
    fmv.d.x f3, zero
    fmv.d.x f4, zero
    fmv.d.x f5, zero
    fmv.d.x f6, zero
    fmv.d.x f7, zero
    fmv.d.x f8, zero
    fmv.d.x f9, zero
    fmv.d.x f10, zero
    fmv.d.x f11, zero
    fmv.d.x f12, zero
    fmv.d.x f13, zero
    fmv.d.x f14, zero
    fmv.d.x f15, zero
    fmv.d.x f16, zero
    fmv.d.x f17, zero
    fmv.d.x f18, zero
    fmv.d.x f19, zero
    fmv.d.x f20, zero
    fmv.d.x f21, zero
    fmv.d.x f22, zero
    fmv.d.x f23, zero
    fmv.d.x f24, zero
    fmv.d.x f25, zero
    fmv.d.x f26, zero
    fmv.d.x f27, zero
    fmv.d.x f28, zero
    fmv.d.x f29, zero
    fmv.d.x f30, zero
    fmv.d.x f31, zero
    fscsr   zero
#endif

    /* Zero bss */
    la      t0, __bss_start
    la      t1, __bss_end
1:  bgeu    t0, t1, 2f
    SREG    zero, 0(t0)
    addi    t0, t0, REGBYTES
    j       1b

2:  call    main

    .globl crt_exit
crt_exit:
    li      t0, PLANT_TEST_END
    SREG    a0, 0(t0)
3:  j       3b

    /* An unexpected trap ends the test with 0x100 plus the cause. */
    .align  2
crt_trap:
    csrr    a0, mcause
    andi    a0, a0, 0xff
    ori     a0, a0, 0x100
    j       crt_exit
