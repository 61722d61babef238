/* ==========================================================================
 * steering.c  Assist torque loop with a timer tick
 * ========================================================================== */

#include <stdint.h>
#include "plant.h"

#define ITERATIONS      80
#define TICK_PERIOD     400
#define GAIN_P          48
#define GAIN_I          3
#define INTEGRAL_LIMIT  (1 << 20)
#define COMMAND_LIMIT   32767

struct law {
    int32_t filtered;
    int32_t integral;
};

static volatile uint32_t tick;
static volatile uint32_t tick_count;

/* Timer tick */
__attribute__((interrupt("machine"), aligned(4)))
static void steering_trap(void)
{
    uintptr_t cause = csr_read(mcause);

    if (cause != ((uintptr_t)1 << (__riscv_xlen - 1) | CAUSE_TIMER)) {
        plant_write(PLANT_TEST_END, 0x100 | (cause & 0xff));
        for (;;)
            ;
    }
    tick = 1;
    tick_count = tick_count + 1;
    plant_write(PLANT_TIMER, TICK_PERIOD);
}

static int32_t clamp(int32_t value, int32_t limit)
{
    if (value > limit)
        return limit;
    if (value < -limit)
        return -limit;
    return value;
}

/* Control law */
static int32_t law_step(struct law *state, int32_t torque)
{
    int32_t assist;

    state->filtered += (torque - state->filtered) >> 2;
    state->integral = clamp(state->integral + state->filtered * GAIN_I, INTEGRAL_LIMIT);
    assist = (state->filtered * GAIN_P + state->integral) >> 6;
    return clamp(assist, COMMAND_LIMIT);
}

/*
 * Diverse copy of the law for the self-check. It divides instead of
 * shifting and corrects the quotient towards minus infinity. The empty
 * asm hides the divisor from the compiler, which would otherwise turn
 * the division back into a shift.
 */
static int32_t floor_divide(int32_t value, int32_t divisor)
{
    int32_t quotient;

    __asm__ ("" : "+r"(divisor));
    quotient = value / divisor;

    if (value % divisor < 0)
        quotient -= 1;
    return quotient;
}

static int32_t law_check(struct law *state, int32_t torque)
{
    int32_t sum;

    state->filtered = state->filtered + floor_divide(torque - state->filtered, 4);
    sum = state->integral + GAIN_I * state->filtered;
    if (sum > INTEGRAL_LIMIT)
        sum = INTEGRAL_LIMIT;
    else if (sum < -INTEGRAL_LIMIT)
        sum = -INTEGRAL_LIMIT;
    state->integral = sum;
    sum = floor_divide(GAIN_P * state->filtered + state->integral, 64);
    if (sum > COMMAND_LIMIT)
        sum = COMMAND_LIMIT;
    else if (sum < -COMMAND_LIMIT)
        sum = -COMMAND_LIMIT;
    return sum;
}

int main(void)
{
    struct law primary = { 0, 0 };
    struct law shadow = { 0, 0 };
    uint32_t mismatches = 0;
    uint32_t ticks_seen = 0;
    uint32_t saturated = 0;
    int iteration;

    /* Tick on */
    csr_write(mtvec, (uintptr_t)&steering_trap);
    plant_write(PLANT_TIMER, TICK_PERIOD);
    csr_write(mie, MIE_MTIE);
    csr_set(mstatus, MSTATUS_MIE);

    /* Loop */
    for (iteration = 0; iteration < ITERATIONS; iteration++) {
        int32_t torque = (int16_t)plant_read(PLANT_TORQUE);
        int32_t command = law_step(&primary, torque);

        if (command != law_check(&shadow, torque))
            mismatches++;
        plant_write(PLANT_GATE, (uintptr_t)(intptr_t)command);

        if (tick) {
            tick = 0;
            ticks_seen++;
            if (primary.integral == INTEGRAL_LIMIT || primary.integral == -INTEGRAL_LIMIT)
                saturated++;
        }
    }

    /* Tick off */
    csr_clear(mstatus, MSTATUS_MIE);
    plant_write(PLANT_TIMER, 0);

    if (mismatches != 0)
        return 2;
    if (ticks_seen == 0 || ticks_seen > tick_count)
        return 3;
    if (saturated > ticks_seen)
        return 4;
    return 0;
}
