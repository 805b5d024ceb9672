#!/bin/sh
# Run formal jobs in parallel and pass only if every job ends PASS.
# Usage: run.sh WORK_DIR [JOB.sby ...]; all dv/formal/*.sby when no job is named.
# FORMAL is the proof command (from the make include), FORMAL_TIMEOUT the limit per job in
# seconds and FORMAL_JOBS the number of jobs at once. A job file has no tasks section, since
# each job gets its own work folder.
set -u
here=$(cd "$(dirname "$0")" && pwd)
work=${1:?work folder}
shift
formal=${FORMAL:?proof command not set}
limit=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-$(nproc)}
mkdir -p "$work"
work=$(cd "$work" && pwd)

if [ $# -eq 0 ]; then
    set -- "$here"/*.sby
fi
[ -e "$1" ] || [ "$1" = "--one" ] || { echo "formal: no job found"; exit 1; }

# ONE JOB
# A bounded job (mode bmc) must state its depth on a line "# bounded: ...", and passes only as
# a completed run of that depth. Anything but PASS fails, a time-out included.
run_one() {
    sby_file=$1
    name=$(basename "$sby_file" .sby)
    dir="$work/$name"
    rm -rf "$dir"
    start=$(date +%s)
    # The job's file paths are relative to its own folder.
    (cd "$(dirname "$sby_file")" && timeout "$limit" $formal -d "$dir" "$(basename "$sby_file")") \
        > "$work/$name.log" 2>&1
    rc=$?
    secs=$(( $(date +%s) - start ))
    done_line=$(grep -E "DONE \(" "$work/$name.log" | tail -n 1)
    kind=unbounded
    if grep -qE "^mode[[:space:]]+bmc" "$sby_file"; then
        kind="bounded, $(sed -n 's/^# bounded: //p' "$sby_file" | head -n 1)"
        if ! grep -q "^# bounded: " "$sby_file"; then
            echo "$name	FAIL	$secs s	bounded job without its stated depth"
            return
        fi
    fi
    if [ "$rc" -eq 124 ]; then
        echo "$name	FAIL	$secs s	timed out after $limit s"
    elif [ "$rc" -eq 0 ] && echo "$done_line" | grep -q "DONE (PASS, rc=0)"; then
        echo "$name	PASS	$secs s	$kind"
    else
        status=$(echo "$done_line" | sed -n 's/.*DONE (\([A-Z]*\).*/\1/p')
        echo "$name	FAIL	$secs s	${status:-no result} (rc $rc), see $work/$name.log"
        grep -m 3 "failed assertion" "$work/$name.log" | sed 's/^/    /'
    fi
}

# ALL JOBS
# A job starts as soon as any running job ends, so a long job holds one slot only.
if [ "${1:-}" = "--one" ]; then
    run_one "$2" >> "$work/results.tsv"
    exit 0
fi
results="$work/results.tsv"
: > "$results"
printf '%s\n' "$@" | xargs -P "$jobs" -n 1 "$here/run.sh" "$work" --one

sort "$results"
total=$(grep -cE "	(PASS|FAIL)	" "$results")
passed=$(grep -c "	PASS	" "$results")
echo "formal: $passed of $total jobs passed"
[ "$total" -gt 0 ] && [ "$passed" -eq "$total" ]
