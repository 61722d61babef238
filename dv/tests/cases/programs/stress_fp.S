/* ==========================================================================
 * stress_fp.S  FP loads, stores, arithmetic and fcsr traffic
 * ========================================================================== */

#include "plant.h"

#define ROUNDS 24

#define FLAG_NX 0x01
#define FLAG_UF 0x02
#define FLAG_OF 0x04
#define FLAG_DZ 0x08
#define FLAG_NV 0x10

/*
 * Each round takes the integer i in s0 and checks FP results against
 * integer arithmetic on the same operands. All values stay small enough
 * to be exact in single precision.
 */

    .bss
    .align  3
slots:
    .space  64

    .text
    .globl main
main:
    addi    sp, sp, -4*REGBYTES
    SREG    ra, 0(sp)
    SREG    s0, REGBYTES(sp)
    SREG    s1, 2*REGBYTES(sp)

    la      s1, slots
    li      s0, 1

round:
    /* Operands i and i + 3 */
    addi    t0, s0, 3
    fcvt.d.l f1, s0
    fcvt.d.l f2, t0
    fcvt.s.l f11, s0
    fcvt.s.l f12, t0

    /* Double multiply-add against integer */
    fmadd.d f3, f1, f2, f1
    mul     t1, s0, t0
    add     t1, t1, s0
    fcvt.l.d t2, f3, rtz
    li      t6, 1
    bne     t1, t2, fail

    /* Store and reload both widths */
    fsd     f3, 0(s1)
    fld     f4, 0(s1)
    feq.d   t2, f3, f4
    fcvt.s.d f5, f3
    fsw     f5, 8(s1)
    flw     f6, 8(s1)
    fcvt.d.s f7, f6
    feq.d   t3, f7, f3
    and     t2, t2, t3
    li      t6, 2
    beqz    t2, fail

    /* Single arithmetic */
    fadd.s  f13, f11, f12
    fsub.s  f14, f12, f11
    fmul.s  f15, f11, f12
    fcvt.w.s t2, f13
    fcvt.w.s t3, f14
    fcvt.w.s t4, f15
    add     t5, s0, t0
    li      t6, 3
    bne     t2, t5, fail
    li      t5, 3
    bne     t3, t5, fail
    mul     t5, s0, t0
    bne     t4, t5, fail

    /* Exact division and square root */
    fdiv.d  f8, f3, f1
    addi    t5, s0, 4
    fcvt.l.d t2, f8
    li      t6, 4
    bne     t2, t5, fail
    fmul.d  f9, f1, f1
    fsqrt.d f10, f9
    feq.d   t2, f10, f1
    beqz    t2, fail

    /* Sign injection, min, max and class */
    fsgnjn.d f16, f1, f1
    fsgnj.d f17, f2, f16
    fsgnjx.d f18, f16, f17
    fmin.d  f19, f16, f17
    fmax.d  f20, f16, f17
    flt.d   t2, f19, f20
    fle.d   t3, f20, f2
    fclass.d t4, f16
    and     t2, t2, t3
    li      t6, 5
    beqz    t2, fail
    li      t5, 1 << 1
    bne     t4, t5, fail
    fmv.x.d t2, f18
    fmv.x.d t3, f1
    bne     t2, t3, fail

    /* Bit moves */
    fmv.x.w t2, f11
    fmv.w.x f21, t2
    feq.s   t3, f21, f11
    li      t6, 6
    beqz    t3, fail
    fmv.d.x f22, t0
    fsd     f22, 16(s1)
    ld      t3, 16(s1)
    bne     t3, t0, fail

    addi    s0, s0, 1
    li      t0, ROUNDS + 1
    bne     s0, t0, round

    /* Inexact from one third */
    fsflags zero
    li      t0, 1
    li      t1, 3
    fcvt.d.l f1, t0
    fcvt.d.l f2, t1
    fdiv.d  f3, f1, f2
    frflags t2
    li      t6, 7
    li      t3, FLAG_NX
    bne     t2, t3, fail

    /* Divide by zero and invalid */
    fmv.d.x f4, zero
    fdiv.d  f5, f1, f4
    fsub.d  f6, f4, f1
    fsqrt.d f7, f6
    frflags t2
    li      t3, FLAG_NX | FLAG_DZ | FLAG_NV
    li      t6, 8
    bne     t2, t3, fail
    fclass.d t4, f7
    li      t3, 1 << 9
    bne     t4, t3, fail

    /* Overflow and underflow */
    csrrw   t2, fflags, zero
    li      t0, 0x7fe0000000000000
    fmv.d.x f8, t0
    fmul.d  f9, f8, f8
    li      t0, 0x0010000000000000
    fmv.d.x f10, t0
    fmul.d  f11, f10, f10
    frflags t2
    li      t3, FLAG_NX | FLAG_OF | FLAG_UF
    li      t6, 9
    bne     t2, t3, fail

    /* Dynamic rounding modes on 2.5 and -2.5 */
    li      t0, 5
    fcvt.d.l f1, t0
    li      t0, 2
    fcvt.d.l f2, t0
    fdiv.d  f3, f1, f2
    fsgnjn.d f4, f3, f3
    fsrmi   t5, 1
    fcvt.l.d t0, f3
    fcvt.l.d t1, f4
    fsrmi   2
    fcvt.l.d t2, f3
    fcvt.l.d t3, f4
    fsrmi   3
    fcvt.l.d t4, f3
    fsrm    t5
    fcvt.l.d a0, f4
    li      t6, 10
    li      a1, 2
    bne     t0, a1, fail
    li      a1, -2
    bne     t1, a1, fail
    li      a1, 2
    bne     t2, a1, fail
    li      a1, -3
    bne     t3, a1, fail
    li      a1, 3
    bne     t4, a1, fail
    li      a1, -2
    bne     a0, a1, fail

    /* Static rounding overrides fcsr */
    fsrmi   4
    fcvt.l.d t0, f3, rne
    fcvt.l.d t1, f3, rmm
    li      t6, 11
    li      a1, 2
    bne     t0, a1, fail
    li      a1, 3
    bne     t1, a1, fail

    /* Whole fcsr */
    li      t0, (3 << 5) | FLAG_DZ
    csrrw   t1, fcsr, t0
    frcsr   t2
    csrrsi  t3, fflags, FLAG_NX
    csrrci  t4, fcsr, FLAG_DZ
    frcsr   a0
    li      t6, 12
    bne     t2, t0, fail
    ori     a1, t0, FLAG_NX
    bne     t4, a1, fail
    andi    a1, a1, ~FLAG_DZ
    bne     a0, a1, fail
    fscsr   zero

    li      a0, 0
    j       done

fail:
    addi    a0, t6, 0x50

done:
    LREG    ra, 0(sp)
    LREG    s0, REGBYTES(sp)
    LREG    s1, 2*REGBYTES(sp)
    addi    sp, sp, 4*REGBYTES
    ret
