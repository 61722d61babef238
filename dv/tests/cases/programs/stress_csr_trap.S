/* ==========================================================================
 * stress_csr_trap.S  CSR traffic, traps, user mode and ticks
 * ========================================================================== */

#include "plant.h"

#define ROUNDS      8
#define TIMER_DELAY 24
#define POLL_LIMIT  200

#if __riscv_xlen == 64
#define PTR        .dword
#define LOG_ENTRY  4
#define CAUSE_TICK 0x8000000000000007
#else
#define PTR        .word
#define LOG_ENTRY  3
#define CAUSE_TICK 0x80000007
#endif
#define LOG_SIZE   16

    .bss
    .align  3
save_area:
    .space  4*REGBYTES
trap_count:
    .space  REGBYTES
tick:
    .space  REGBYTES
trap_log:
    .space  LOG_SIZE*2*REGBYTES

    /* Expected trap log: cause, lowest and highest epc */
    .data
    .align  3
expected:
    PTR     CAUSE_M_ECALL,    ecall_machine,   ecall_machine
    PTR     CAUSE_ILLEGAL,    illegal_machine, illegal_machine
    PTR     CAUSE_TICK,       user_poll,       user_ticked
    PTR     CAUSE_ILLEGAL,    user_illegal,    user_illegal
    PTR     CAUSE_USER_ECALL, user_ecall,      user_ecall
    PTR     CAUSE_TICK,       machine_poll,    machine_ticked
    PTR     CAUSE_M_ECALL,    ecall_vectored,  ecall_vectored
expected_end:

    .text
    .globl main
main:
    addi    sp, sp, -4*REGBYTES
    SREG    ra, 0(sp)
    SREG    s0, REGBYTES(sp)
    SREG    s1, 2*REGBYTES(sp)
    SREG    s2, 3*REGBYTES(sp)

    li      s0, ROUNDS
    li      s1, 0x5a5a

traffic:
    /* mscratch swaps and bit operations */
    csrrw   t1, mscratch, s1
    xori    t2, s1, 0x0f0
    csrrw   t3, mscratch, t2
    li      t6, 1
    bne     t3, s1, fail
    csrrs   t3, mscratch, zero
    bne     t3, t2, fail
    csrrsi  t3, mscratch, 0x10
    csrrci  t4, mscratch, 0x1
    csrr    t5, mscratch
    ori     a0, t2, 0x10
    andi    a1, a0, -2
    li      t6, 2
    bne     t4, a0, fail
    bne     t5, a1, fail

    /* mtvec */
    la      t0, trap_entry
    csrw    mtvec, t0
    csrr    t1, mtvec
    li      t6, 3
    bne     t0, t1, fail

    /* mie set and clear */
    li      t0, MIE_MTIE | MIE_MSIE
    csrrs   zero, mie, t0
    csrr    t1, mie
    and     t1, t1, t0
    li      t6, 4
    bne     t1, t0, fail
    csrrc   zero, mie, t0
    csrr    t1, mie
    and     t1, t1, t0
    bnez    t1, fail

    /* mstatus enable bit and previous mode */
    csrrsi  t0, mstatus, MSTATUS_MIE
    csrrci  t1, mstatus, MSTATUS_MIE
    andi    t1, t1, MSTATUS_MIE
    li      t6, 5
    beqz    t1, fail
    li      t0, MSTATUS_MPP
    csrs    mstatus, t0
    csrr    t1, mstatus
    and     t1, t1, t0
    bne     t1, t0, fail
    csrc    mstatus, t0

    /* mepc */
    slli    t0, s1, 2
    csrw    mepc, t0
    csrr    t1, mepc
    li      t6, 6
    bne     t0, t1, fail

    slli    s1, s1, 1
    addi    s1, s1, 0x123
    addi    s0, s0, -1
    bnez    s0, traffic

    /* Trap state */
    la      t0, save_area
    csrw    mscratch, t0
    la      t0, trap_count
    SREG    zero, 0(t0)
    SREG    zero, REGBYTES(t0)

    /* Exceptions in machine mode */
ecall_machine:
    ecall
illegal_machine:
    .word   0x0000000b

    /* Tick armed, then user mode */
    li      t0, MIE_MTIE
    csrs    mie, t0
    li      t0, PLANT_TIMER
    li      t1, TIMER_DELAY
    SREG    t1, 0(t0)
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    la      t0, user_code
    csrw    mepc, t0
    mret

user_code:
    li      a0, POLL_LIMIT
    la      a1, tick
user_poll:
    LREG    a2, 0(a1)
    bnez    a2, user_ticked
    addi    a0, a0, -1
    bnez    a0, user_poll
user_ticked:
    add     a3, a0, a2
user_illegal:
    csrr    a4, mscratch
user_ecall:
    ecall
    j       fail

    /* Back in machine mode, vectored table and a tick */
machine_return:
    la      t0, vector_table
    ori     t0, t0, 1
    csrw    mtvec, t0
    la      t0, tick
    SREG    zero, 0(t0)
    li      t1, PLANT_TIMER
    li      t2, TIMER_DELAY
    SREG    t2, 0(t1)
    csrsi   mstatus, MSTATUS_MIE
    li      a0, POLL_LIMIT
machine_poll:
    LREG    a2, 0(t0)
    bnez    a2, machine_ticked
    addi    a0, a0, -1
    bnez    a0, machine_poll
machine_ticked:
    csrci   mstatus, MSTATUS_MIE
ecall_vectored:
    ecall
    la      t0, trap_entry
    csrw    mtvec, t0
    li      t0, MIE_MTIE
    csrc    mie, t0

    /* Trap log against the expected table */
    la      s0, expected
    la      s1, trap_log
    la      t0, expected_end
    sub     t0, t0, s0
    li      t1, 3*REGBYTES
    divu    s2, t0, t1
    la      t0, trap_count
    LREG    t1, 0(t0)
    li      t6, 7
    bne     t1, s2, fail
check:
    LREG    t0, 0(s0)
    LREG    t1, 0(s1)
    li      t6, 8
    bne     t0, t1, fail
    LREG    t2, REGBYTES(s1)
    LREG    t3, REGBYTES(s0)
    LREG    t4, 2*REGBYTES(s0)
    li      t6, 9
    bltu    t2, t3, fail
    bltu    t4, t2, fail
    addi    s0, s0, 3*REGBYTES
    addi    s1, s1, 2*REGBYTES
    addi    s2, s2, -1
    bnez    s2, check

    li      a0, 0
    j       done

fail:
    addi    a0, t6, 0x30

done:
    LREG    ra, 0(sp)
    LREG    s0, REGBYTES(sp)
    LREG    s1, 2*REGBYTES(sp)
    LREG    s2, 3*REGBYTES(sp)
    addi    sp, sp, 4*REGBYTES
    ret

/* --------------------------------------------------------------------------
 * Trap handler
 * -------------------------------------------------------------------------- */

    .align  2
trap_entry:
    csrrw   t6, mscratch, t6
    SREG    t0, 0(t6)
    SREG    t1, REGBYTES(t6)
    SREG    t2, 2*REGBYTES(t6)

    /* Log cause and epc */
    la      t0, trap_count
    LREG    t1, 0(t0)
    li      t2, LOG_SIZE
    bgeu    t1, t2, trap_overflow
    addi    t2, t1, 1
    SREG    t2, 0(t0)
    slli    t1, t1, LOG_ENTRY
    la      t0, trap_log
    add     t0, t0, t1
    csrr    t1, mcause
    SREG    t1, 0(t0)
    csrr    t2, mepc
    SREG    t2, REGBYTES(t0)

    bltz    t1, trap_tick
    li      t0, CAUSE_USER_ECALL
    beq     t1, t0, trap_user_ecall

    /* Skip the trapping instruction */
    addi    t2, t2, 4
    csrw    mepc, t2
    j       trap_return

    /* Ecall from user mode returns to machine mode */
trap_user_ecall:
    li      t0, MSTATUS_MPP
    csrs    mstatus, t0
    la      t0, machine_return
    csrw    mepc, t0
    j       trap_return

trap_tick:
    la      t0, tick
    li      t1, 1
    SREG    t1, 0(t0)

trap_return:
    LREG    t0, 0(t6)
    LREG    t1, REGBYTES(t6)
    LREG    t2, 2*REGBYTES(t6)
    csrrw   t6, mscratch, t6
    mret

trap_overflow:
    li      a0, 0x40
    j       crt_exit

    /* Vectored table: exceptions at entry 0, machine timer at entry 7 */
    .align  6
vector_table:
    j       trap_entry
    .rept   6
    j       trap_overflow
    .endr
    j       trap_entry
