#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${FORMAL_BUILD:-$here/../build/formal}
limit=${FORMAL_TIMEOUT:-120}
passed=0
failed=0

mkdir -p "$build"
cd "$here" || exit 1

for file in ${1:-*.sby}; do
    name=$(basename "$file" .sby)
    for task in $(sby --dumptasks "$file"); do
        dir=$build/${name}_$task
        config=$(sby --dumpcfg "$file" "$task")
        mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
        depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
        rm -rf "$dir"
        start=$(date +%s.%N)
        timeout --kill-after=10 "$limit" sby -f --prefix "$build/$name" "$file" "$task" >"$build/${name}_$task.log" 2>&1
        code=$?
        seconds=$(echo "$(date +%s.%N) - $start" | bc)
        result=$(awk '{ print $1 }' "$dir/status" 2>/dev/null)
        if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
            result=TIMEOUT
        fi
        result=${result:-ERROR}

        # An undecided, timed-out or broken run is a failure.
        if [ "$result" = PASS ] && [ "$code" -eq 0 ]; then
            passed=$((passed + 1))
        else
            failed=$((failed + 1))
        fi
        case $mode in
            prove) method="k-induction, k=$depth" ;;
            bmc) method="bounded, $depth clocks" ;;
            cover) method="cover, $depth clocks" ;;
            *) method="$mode $depth" ;;
        esac
        printf '%-24s %-22s %-8s %6.1f s\n' "$name/$task" "$method" "$result" "$seconds"
    done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
