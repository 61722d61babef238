#!/bin/bash
# ============================================================================
# run_top.sh  Run the top-level tests and sum their results
# ============================================================================
#
# Usage: run_top.sh <build folder> <run list> <known issues> <jobs>

set -u

build=$1
runs=$2
known=$3
jobs=$4
logs=$build/top_logs
run_limit=${TOP_RUN_SECONDS:-600}
wall_limit=$((run_limit * 4))

rm -rf "$logs" "$build/stop_marker"
mkdir -p "$logs"

# Each run logs to its own file; a run without a RESULT line is a failure.
# A failure that the testbench did not report itself (a crash, a wrong exit
# status or a time limit) is also marked NOVERDICT, because the mutant runner
# must not count it as a kill. The run limit is on CPU time, because on a
# machine with two cores the niced runs share them with the proofs and take
# several times their CPU time in wall time. The wall-clock limit, four times
# as long, only catches a run that stops without using the CPU.
run_one() {
    # A mutant run stops at the first unexpected failure
    if [ -n "${STOP_ON_FAIL:-}" ] && [ -e "$build/stop_marker" ]; then
        return 0
    fi
    line=$1
    set -- $line
    flavour=$1
    shift
    name=$(echo "$*" | tr -c 'A-Za-z0-9_\n' '_')
    log=$logs/${flavour}_$name.log
    seed=$(echo "$*" | sed -n 's/.*+seed=\([0-9]*\).*/\1/p')
    # Mutant runs keep no coverage data
    coverage=$logs/${flavour}_$name.dat
    [ -n "${STOP_ON_FAIL:-}" ] && coverage=/dev/null
    start=$(date +%s%N)
    (
        ulimit -c 0
        ulimit -S -t "$run_limit"
        timeout "$wall_limit" "$build/top_$flavour/opk_tb_top" "$@" +verilator+rand+reset+2 \
            +verilator+seed+"${seed:-1}" +verilator+coverage+file+"$coverage" > "$log" 2>&1
        status=$?
        times > "$logs/${flavour}_$name.cpu"
        exit $status
    ) 2>> "$log"
    status=$?
    cpu=$(awk 'NR == 2 { split($1, u, /[ms]/); split($2, s, /[ms]/);
        printf "%d", (u[1] * 60 + u[2] + s[1] * 60 + s[2]) * 1000 }' "$logs/${flavour}_$name.cpu")
    rm -f "$logs/${flavour}_$name.cpu"
    echo "$(( ($(date +%s%N) - start) / 1000000 )) ${cpu:-0} $flavour $*" > "$logs/${flavour}_$name.time"
    test=$(echo "$*" | sed -n 's/.*+test=\([^ ]*\).*/\1/p')
    trace=$(echo "$*" | sed -n 's/.*+trace=\([^ ]*\).*/\1/p')
    # A trace run with a fault keeps it in the name (trace_FILE_KIND_cN)
    if [ -n "$trace" ]; then
        case $test in
            trace_*) test=trace_$(basename "$trace" .log)${test#trace} ;;
            *) test=trace_$(basename "$trace" .log) ;;
        esac
    fi
    result=${test}_${flavour}_s${seed:-1}
    error=$(grep -m1 'Error' "$log" | tr -s ' ')
    if [ $status -eq 152 ]; then
        echo "RESULT $result FAIL seed=${seed:-1} cycle=- CPU time limit of $run_limit s reached" >> "$log"
        echo "NOVERDICT $result CPU time limit" >> "$log"
    elif [ $status -eq 124 ]; then
        echo "RESULT $result FAIL seed=${seed:-1} cycle=- wall-clock limit of $wall_limit s reached" >> "$log"
        echo "NOVERDICT $result wall-clock limit" >> "$log"
    elif ! grep -q '^RESULT ' "$log"; then
        echo "RESULT $result FAIL seed=${seed:-1} cycle=- expected a RESULT line seen exit status $status $error" >> "$log"
        echo "NOVERDICT $result exit status $status" >> "$log"
    elif [ $status -ne 0 ] && ! grep -q '^RESULT .* FAIL' "$log"; then
        echo "RESULT $result FAIL seed=${seed:-1} cycle=- expected exit status 0 seen $status $error" >> "$log"
        echo "NOVERDICT $result exit status $status" >> "$log"
    fi
    if [ -n "${STOP_ON_FAIL:-}" ] && grep '^RESULT .* FAIL' "$log" | awk '{print $2}' \
        | grep -q -v -x -F -f <(grep -v '^#' "$known" | cut -d' ' -f1 | grep . || echo none); then
        touch "$build/stop_marker"
    fi
}

export logs build known run_limit wall_limit
export -f run_one
rm -f "$build/top_measure.txt" "$build/top_cover_raw.txt"

# Runs of a build named in TOP_LATE_BUILDS start once its binary is built,
# which the build marks with top_<build>.done holding its exit status. A
# failed build still releases its runs, which then fail for want of a binary.
feed_runs() {
    local late=${TOP_LATE_BUILDS:-}
    local flavour
    if [ -z "$late" ]; then
        cat "$runs"
        return
    fi
    grep -v -E "^($(echo $late | tr ' ' '|')) " "$runs"
    for flavour in $late; do
        while [ ! -s "$build/top_$flavour.done" ]; do sleep 5; done
        grep -E "^$flavour " "$runs"
    done
}

feed_runs | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

passed=0
failed=0
waived=0
: > "$build/top_measure.txt"
: > "$build/top_cover_raw.txt"
: > "$build/top_results.txt"
for log in "$logs"/*.log; do
    [ -e "$log" ] || continue
    grep -h '^MEASURE ' "$log" | sed "s|^|$(basename "$log" .log) |" >> "$build/top_measure.txt"
    grep -h '^COVER ' "$log" >> "$build/top_cover_raw.txt"
    grep -h '^RESULT ' "$log" >> "$build/top_results.txt"
done
while read -r tag result verdict rest; do
    if [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
        echo "$tag $result PASS"
    elif [ -f "$known" ] && grep -q "^$result " "$known"; then
        waived=$((waived + 1))
        echo "$tag $result KNOWN $rest"
    else
        failed=$((failed + 1))
        echo "$tag $result FAIL $rest"
    fi
done < "$build/top_results.txt"

# Cover point totals over every run
awk '{ hits[$2] += $3 } END { for (name in hits) printf "COVER %s %d\n", name, hits[name] }' \
    "$build/top_cover_raw.txt" | sort > "$build/top_cover.txt"
rm -f "$build/top_cover_raw.txt"

# Wall and CPU time of each run in ms, longest first
cat "$logs"/*.time 2>/dev/null | sort -rn > "$build/top_times.txt"
echo "top_tests: cover totals in $build/top_cover.txt, measurements in $build/top_measure.txt," \
    "run times in $build/top_times.txt"
echo "top_tests: $waived known issues"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
