/* ==========================================================================
 * plant.h  Testbench plant addresses and CSR bits
 * ========================================================================== */

#ifndef PLANT_H
#define PLANT_H

/* Device registers */
#define PLANT_TORQUE     0x10000000
#define PLANT_GATE       0x10000008
#define PLANT_TEST_END   0x10000010
#define PLANT_TIMER      0x10000018

/* CSR fields */
#define MSTATUS_MIE      0x00000008
#define MSTATUS_MPIE     0x00000080
#define MSTATUS_MPP      0x00001800
#define MSTATUS_FS_DIRTY 0x00006000
#define MIE_MSIE         0x00000008
#define MIE_MTIE         0x00000080
#define CAUSE_ILLEGAL    2
#define CAUSE_USER_ECALL 8
#define CAUSE_M_ECALL    11
#define CAUSE_TIMER      7

#ifdef __ASSEMBLER__

#if __riscv_xlen == 64
#define SREG     sd
#define LREG     ld
#define REGBYTES 8
#else
#define SREG     sw
#define LREG     lw
#define REGBYTES 4
#endif

#else

#include <stdint.h>

#define csr_read(name) \
    ({ uintptr_t value_; __asm__ volatile ("csrr %0, " #name : "=r"(value_)); value_; })
#define csr_write(name, value) \
    __asm__ volatile ("csrw " #name ", %0" :: "r"((uintptr_t)(value)))
#define csr_set(name, value) \
    __asm__ volatile ("csrs " #name ", %0" :: "r"((uintptr_t)(value)))
#define csr_clear(name, value) \
    __asm__ volatile ("csrc " #name ", %0" :: "r"((uintptr_t)(value)))

static inline uintptr_t plant_read(uintptr_t address)
{
    return *(volatile uintptr_t *)address;
}

static inline void plant_write(uintptr_t address, uintptr_t value)
{
    *(volatile uintptr_t *)address = value;
}

#endif

#endif
