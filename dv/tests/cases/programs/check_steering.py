#!/usr/bin/env python3
# ==========================================================================
# check_steering.py  Control-law reference for the steering trace
# ==========================================================================

import argparse
import re
import sys

TORQUE = 0x1000_0000
GATE   = 0x1000_0008

GAIN_P         = 48
GAIN_I         = 3
INTEGRAL_LIMIT = 1 << 20
COMMAND_LIMIT  = 32767

LINE = re.compile(r"core   0: \d 0x[0-9a-f]+ \(0x[0-9a-f]{8}\)"
                  r"(?: x\d+ +(?P<value>0x[0-9a-f]+))?"
                  r".* mem (?P<address>0x[0-9a-f]+)(?: (?P<data>0x[0-9a-f]+))?$")


def torque_sample(index):
    return (((index * 1103515245 + 12345) % 2**32) // 2**16) % 2**16


def clamp(value, limit):
    return max(-limit, min(limit, value))


def main():
    parser = argparse.ArgumentParser(description="Check gate commands against the control law.")
    parser.add_argument("--xlen", type=int, choices=(32, 64), required=True)
    parser.add_argument("trace")
    args = parser.parse_args()

    samples, commands = [], []
    for line in open(args.trace):
        match = LINE.match(line.rstrip("\n"))
        if not match:
            continue
        address = int(match.group("address"), 16)
        if address == TORQUE and match.group("data") is None:
            samples.append(int(match.group("value"), 16))
        elif address == GATE and match.group("data") is not None:
            commands.append(int(match.group("data"), 16))

    errors = 0
    if not commands or len(samples) != len(commands):
        print("check_steering.py: %d torque reads, %d gate writes" % (len(samples), len(commands)))
        errors += 1

    filtered = integral = 0
    for index, (sample, command) in enumerate(zip(samples, commands)):
        if sample != torque_sample(index):
            print("check_steering.py: torque read %d is 0x%x, plant gives 0x%x"
                  % (index, sample, torque_sample(index)))
            errors += 1
        torque = sample - 0x10000 if sample & 0x8000 else sample
        filtered += (torque - filtered) >> 2
        integral = clamp(integral + filtered * GAIN_I, INTEGRAL_LIMIT)
        expected = clamp((filtered * GAIN_P + integral) >> 6, COMMAND_LIMIT) % 2**args.xlen
        if command != expected:
            print("check_steering.py: gate write %d is 0x%x, law gives 0x%x"
                  % (index, command, expected))
            errors += 1

    print("check_steering.py: %d gate writes checked, %d errors" % (len(commands), errors))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
