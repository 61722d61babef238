/* ==========================================================================
 * stress_alu.S  Back-to-back independent ALU writes
 * ========================================================================== */

#include "plant.h"

#define ROUNDS 36

/*
 * Register use: s0 and s1 hold the operands of a round, s2 counts rounds
 * and sp stays the stack. Every other register is a destination.
 */

    .text
    .globl main
main:
    addi    sp, sp, -4*REGBYTES
    SREG    ra, 0(sp)
    SREG    gp, REGBYTES(sp)
    SREG    tp, 2*REGBYTES(sp)

    li      s0, 0x1d872b41
    li      s1, 0x5bd1e995
    li      s2, ROUNDS

round:
    /* Register-register group */
    add     x1,  s0, s1
    sub     x3,  s0, s1
    xor     x4,  s0, s1
    or      x5,  s0, s1
    and     x6,  s0, s1
    sll     x7,  s0, s1
    srl     x10, s0, s1
    sra     x11, s0, s1
    slt     x12, s0, s1
    sltu    x13, s0, s1
    mul     x14, s0, s1
    mulh    x15, s0, s1
    mulhu   x16, s0, s1
    mulhsu  x17, s0, s1
    divu    x20, s0, s1
    remu    x21, s0, s1
    div     x22, s0, s1
    rem     x23, s0, s1

    /* Immediate group */
    addi    x24, s0, -1234
    xori    x25, s1, 0x5a5
    ori     x26, s0, 0x0f0
    andi    x27, s1, 0x7ff
    slli    x28, s0, 13
    srli    x29, s1, 7
    srai    x30, s0, 19
    slti    x31, s1, 100
    sltiu   x19, s2, 2047
    lui     x3,  0xabcde
    auipc   x4,  0x12

#if __riscv_xlen == 64
    /* Word group */
    addw    x1,  s0, s1
    subw    x3,  s0, s1
    sllw    x4,  s0, s1
    srlw    x5,  s0, s1
    sraw    x6,  s0, s1
    mulw    x7,  s0, s1
    divw    x10, s0, s1
    divuw   x11, s0, s1
    remw    x12, s0, s1
    remuw   x13, s0, s1
    addiw   x14, s0, 1023
    slliw   x15, s1, 5
    srliw   x16, s0, 9
    sraiw   x17, s1, 11
#endif

    /* Sum and difference */
    add     t0, s0, s1
    sub     t1, t0, s1
    li      a0, 1
    bne     t1, s0, fail

    /* Or minus and equals xor */
    or      t0, s0, s1
    and     t1, s0, s1
    xor     t2, s0, s1
    sub     t0, t0, t1
    li      a0, 2
    bne     t0, t2, fail

    /* Unsigned quotient and remainder */
    divu    t0, s0, s1
    remu    t1, s0, s1
    mul     t2, t0, s1
    add     t2, t2, t1
    li      a0, 3
    bne     t2, s0, fail

    /* Signed quotient and remainder */
    div     t0, s1, s0
    rem     t1, s1, s0
    mul     t2, t0, s0
    add     t2, t2, t1
    li      a0, 4
    bne     t2, s1, fail

    /* Shift pair against multiply by eight */
    slli    t0, s0, 3
    li      t1, 8
    mul     t1, s0, t1
    li      a0, 5
    bne     t0, t1, fail

    /* Next operands */
    li      t0, 1103515245
    mul     s0, s0, t0
    addi    s0, s0, 1031
    srli    t1, s0, 5
    xor     s1, s1, t1
    slli    t1, s1, 3
    add     s1, s1, t1
    ori     s1, s1, 1
    addi    s2, s2, -1
    bnez    s2, round

    li      a0, 0
    j       done

fail:
    addi    a0, a0, 0x10

done:
    LREG    ra, 0(sp)
    LREG    gp, REGBYTES(sp)
    LREG    tp, 2*REGBYTES(sp)
    addi    sp, sp, 4*REGBYTES
    ret
