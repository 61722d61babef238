/* ==========================================================================
 * stress_mem.S  Load and store traffic with device reads
 * ========================================================================== */

#include "plant.h"

#define ROUNDS 16

/*
 * Register use: s0 points at the buffer, s1 holds the pattern of a round,
 * s2 counts rounds and s3 points at the device registers.
 */

    .bss
    .align  3
buffer:
    .space  128

    .text
    .globl main
main:
    addi    sp, sp, -4*REGBYTES
    SREG    ra, 0(sp)
    SREG    s0, REGBYTES(sp)

    la      s0, buffer
    li      s1, 0x7e5d3c1b
#if __riscv_xlen == 64
    slli    t0, s1, 32
    xor     s1, s1, t0
#endif
    li      s2, ROUNDS
    li      s3, PLANT_TORQUE

round:
    /* Stores of every size, back to back */
    sb      s1, 0(s0)
    sh      s1, 2(s0)
    sw      s1, 4(s0)
    sb      s1, 9(s0)
    sh      s1, 14(s0)
    sw      s1, 20(s0)
#if __riscv_xlen == 64
    sd      s1, 24(s0)
    sd      s1, 32(s0)
#else
    sw      s1, 24(s0)
    sw      s1, 32(s0)
#endif

    /* Loads of every size and sign, back to back */
    lb      a0, 0(s0)
    lbu     a1, 0(s0)
    lh      a2, 2(s0)
    lhu     a3, 2(s0)
    lw      a4, 4(s0)
    lb      a5, 9(s0)
    lh      a6, 14(s0)
#if __riscv_xlen == 64
    lwu     a7, 20(s0)
    ld      t3, 24(s0)
#else
    lw      a7, 20(s0)
    lw      t3, 24(s0)
#endif

    /* Expected values from shifts of the pattern */
    slli    t0, s1, __riscv_xlen - 8
    srai    t1, t0, __riscv_xlen - 8
    srli    t2, t0, __riscv_xlen - 8
    li      t6, 1
    bne     a0, t1, fail
    bne     a1, t2, fail
    bne     a5, t1, fail
    slli    t0, s1, __riscv_xlen - 16
    srai    t1, t0, __riscv_xlen - 16
    srli    t2, t0, __riscv_xlen - 16
    li      t6, 2
    bne     a2, t1, fail
    bne     a3, t2, fail
    bne     a6, t1, fail
    slli    t0, s1, __riscv_xlen - 32
    srai    t1, t0, __riscv_xlen - 32
    srli    t2, t0, __riscv_xlen - 32
    li      t6, 3
    bne     a4, t1, fail
#if __riscv_xlen == 64
    bne     a7, t2, fail
#else
    bne     a7, t1, fail
#endif
    bne     t3, s1, fail

    /* Same word, store then load */
    xori    t0, s1, 0x35a
    sw      t0, 40(s0)
    lw      t1, 40(s0)
    slli    t2, t0, __riscv_xlen - 32
    srai    t2, t2, __riscv_xlen - 32
    li      t6, 4
    bne     t1, t2, fail

    /* Byte merged into that word */
    srli    t4, s1, 8
    sb      t4, 41(s0)
    lw      t1, 40(s0)
    li      t5, 0xff
    slli    t5, t5, 8
    not     t5, t5
    and     t2, t2, t5
    andi    t4, t4, 0xff
    slli    t4, t4, 8
    or      t2, t2, t4
    li      t6, 5
    bne     t1, t2, fail

    /* Halfword merged into the top of a register-wide word */
    srli    t4, s1, 3
    sh      t4, 32 + REGBYTES - 2(s0)
    LREG    t1, 32(s0)
    slli    t2, s1, 16
    srli    t2, t2, 16
    slli    t5, t4, __riscv_xlen - 16
    or      t2, t2, t5
    li      t6, 6
    bne     t1, t2, fail

    /* Copy with mixed sizes and compare */
    mv      t0, s0
    addi    t1, s0, 64
    li      t2, 4
copy:
#if __riscv_xlen == 64
    ld      t3, 0(t0)
#else
    lw      t3, 0(t0)
    lw      a2, 4(t0)
#endif
    lw      t4, 8(t0)
    lhu     t5, 12(t0)
    lbu     a0, 14(t0)
#if __riscv_xlen == 64
    sd      t3, 0(t1)
#else
    sw      t3, 0(t1)
    sw      a2, 4(t1)
#endif
    sw      t4, 8(t1)
    sh      t5, 12(t1)
    sb      a0, 14(t1)
    lbu     a1, 15(t0)
    sb      a1, 15(t1)
    addi    t0, t0, 16
    addi    t1, t1, 16
    addi    t2, t2, -1
    bnez    t2, copy

    mv      t0, s0
    li      t2, 64 / REGBYTES
    li      t6, 7
compare:
    LREG    t3, 0(t0)
    LREG    t4, 64(t0)
    bne     t3, t4, fail
    addi    t0, t0, REGBYTES
    addi    t2, t2, -1
    bnez    t2, compare

    /* Gate driver store, then a device read of the same address */
    SREG    s1, 8(s3)
    LREG    t0, 8(s3)
    li      t6, 8
    bne     t0, s1, fail

    /* Halfword into the gate driver register */
    srli    t1, s1, 16
    xori    t1, t1, 0x5a5
    sh      t1, 10(s3)
    LREG    t0, 8(s3)
    lhu     t2, 10(s3)
    slli    t1, t1, __riscv_xlen - 16
    srli    t1, t1, __riscv_xlen - 16
    li      t6, 9
    bne     t2, t1, fail
    li      t4, 0xffff
    slli    t4, t4, 16
    not     t4, t4
    and     t5, s1, t4
    slli    t1, t1, 16
    or      t5, t5, t1
    bne     t0, t5, fail

    /* RAM store, then a device read of another address */
    sw      s1, 48(s0)
    LREG    t0, 0(s3)
    lhu     t1, 0(s3)
    srli    t2, t0, 16
    li      t6, 10
    bnez    t2, fail

    /* Next pattern */
    li      t0, 1103515245
    mul     s1, s1, t0
    addi    s1, s1, 1031
    addi    s2, s2, -1
    bnez    s2, round

    li      a0, 0
    j       done

fail:
    addi    a0, t6, 0x20

done:
    LREG    ra, 0(sp)
    LREG    s0, REGBYTES(sp)
    addi    sp, sp, 4*REGBYTES
    ret
