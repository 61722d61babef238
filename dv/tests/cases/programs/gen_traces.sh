#!/bin/sh
# ==========================================================================
# gen_traces.sh  Build the programs and regenerate the traces
# ==========================================================================
#
# Usage: gen_traces.sh [build folder] [program ...]
# The build folder defaults to build/traces under the repository root.

set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=${1:-$root/build/traces}
[ $# -gt 0 ] && shift
programs=${*:-"steering stress_alu stress_mem stress_csr_trap stress_fp"}
traces=$here/../traces

CC=${CC:-riscv64-unknown-elf-gcc}
CFLAGS="-O2 -mcmodel=medany -ffreestanding -fno-builtin -nostdlib -nostartfiles -Wall -Werror"
LDFLAGS="-T $here/link.ld -Wl,--build-id=none -Wl,--no-warn-rwx-segments"

mkdir -p "$build" "$traces"
status=0

for program in $programs; do
    source=$here/$program.c
    [ -f "$source" ] || source=$here/$program.S

    for xlen in 64 32; do
        # FP program on the large build only
        if [ "$program" = stress_fp ] && [ "$xlen" = 32 ]; then
            continue
        fi
        if [ "$xlen" = 64 ]; then
            arch="-march=rv64imfd_zicsr -mabi=lp64d"
        else
            arch="-march=rv32im_zicsr -mabi=ilp32"
        fi

        elf=$build/${program}_rv$xlen.elf
        trace=$traces/${program}_rv$xlen.log
        # shellcheck disable=SC2086
        $CC $arch $CFLAGS -I "$here" $LDFLAGS -o "$elf" "$here/crt0.S" "$source"
        riscv64-unknown-elf-objdump -d "$elf" > "$build/${program}_rv$xlen.dis"

        if ! python3 "$here/iss2commit.py" --xlen "$xlen" --elf "$elf" "$trace"; then
            echo "FAIL $program rv$xlen" >&2
            status=1
            continue
        fi
        if [ "$program" = steering ] && ! python3 "$here/check_steering.py" --xlen "$xlen" "$trace"; then
            echo "FAIL $program rv$xlen control law" >&2
            status=1
        fi
    done
done

exit $status
