#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${FORMAL_BUILD:-$here/../build/formal}
limit=${FORMAL_TIMEOUT:-120}
jobs=${FORMAL_JOBS:-$(nproc)}
passed=0
failed=0

mkdir -p "$build"
cd "$here" || exit 1

# One task, its result line written to its own file
run_task() {
    local file=$1 task=$2
    local name dir config mode depth start code seconds result method
    name=$(basename "$file" .sby)
    # Each task has its own prefix folder, because tasks of one file share the solver's status
    # database there and must not write it at the same time.
    dir=$build/$name.$task/${name}_$task
    config=$(sby --dumpcfg "$file" "$task")
    mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
    depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
    rm -rf "$build/$name.$task"
    mkdir -p "$build/$name.$task"
    start=$(date +%s.%N)
    timeout --kill-after=10 "$limit" sby -f --prefix "$build/$name.$task/$name" "$file" "$task" >"$build/${name}_$task.log" 2>&1
    code=$?
    seconds=$(echo "$(date +%s.%N) - $start" | bc)
    result=$(awk '{ print $1 }' "$dir/status" 2>/dev/null)
    if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
        result=TIMEOUT
    fi
    result=${result:-ERROR}

    # An undecided, timed-out or broken run is a failure.
    if [ "$result" != PASS ] || [ "$code" -ne 0 ]; then
        result="$result FAIL"
    fi
    case $mode in
        prove) method="k-induction, k=$depth" ;;
        bmc) method="bounded, $depth clocks" ;;
        cover) method="cover, $depth clocks" ;;
        *) method="$mode $depth" ;;
    esac
    printf '%-24s %-22s %-8s %6.1f s\n' "$name/$task" "$method" "$result" "$seconds" >"$build/${name}_$task.result"
}

# TASKS
# Each task runs one solver, so the tasks run side by side, at most one per core.
tasks=()
for file in ${1:-*.sby}; do
    for task in $(sby --dumptasks "$file"); do
        tasks+=("$file $task")
        rm -f "$build/$(basename "$file" .sby)_$task.result"
    done
done

# Under make ci the phases share make's jobserver. The first task runs on this script's own
# slot, and while that one runs, every other task waits for a slot and hands it back at its end.
# The wait for a slot gives up each second to look whether the own slot is free again, because a
# blocking read would leave the own slot idle until some other phase handed a slot back. A read
# that times out can still have taken a slot, so the token decides, not the exit status.
fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
if [ -p "$fifo" ]; then
    exec {slots}<>"$fifo"
else
    fifo=
fi
own=

for entry in "${tasks[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
        wait -n
    done
    token=
    while [ -n "$fifo" ] && jobs -rp | grep -qx "${own:-none}"; do
        read -r -t 1 -N 1 -u "$slots" token
        [ -n "$token" ] && break
    done
    if [ -n "$token" ]; then
        (
            run_task $entry
            printf '%s' "$token" >&"$slots"
        ) &
    else
        run_task $entry &
        own=$!
    fi
done
wait

# RESULTS
# A task that left no result line counts as failed.
for entry in "${tasks[@]}"; do
    set -- $entry
    line=$build/$(basename "$1" .sby)_$2.result
    if [ -s "$line" ]; then
        cat "$line"
        if grep -q " FAIL " "$line"; then
            failed=$((failed + 1))
        else
            passed=$((passed + 1))
        fi
    else
        printf '%-24s no result\n' "$(basename "$1" .sby)/$2"
        failed=$((failed + 1))
    fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
