#!/bin/sh
# Apply each row of mutants.tsv to a copy of the tree and run its test.
# Killed: the test fails (an assertion, a check or the bench's cycle watchdog).
# Survived: the test passes. A build error or a wall-clock time-out is never a kill.
# MUTANT_LOGS names a folder that keeps each mutant's make and test logs, and MUTANT_TIMES one
# that gets each row's copy, lint and test times in seconds.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${1:-$here/mutants.tsv}
limit=${MUTANT_LIMIT:-1200}
only=${MUTANT_IDS:-}
logs=${MUTANT_LOGS:-}
times=${MUTANT_TIMES:-}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
status=0

now() {
    date +%s.%N
}

elapsed() {
    echo "$1 $2" | awk '{ printf "%.1f", $2 - $1 }'
}

printf 'id\tresult\ttest\n'
grep -v '^#' "$table" | tail -n +2 | while IFS='	' read -r id file line old new unit test; do
    if [ -n "$only" ] && ! echo " $only " | grep -q " $id "; then
        continue
    fi
    started=$(now)
    copy="$work/$id"
    mkdir -p "$copy"

    # COPY
    # A build needs the make files, the tool settings, the RTL and the benches, and nothing else.
    (cd "$root" && tar -cf - Makefile tools rtl dv syn) | (cd "$copy" && tar -xf -)
    found=$(python3 "$here/apply.py" "$copy/$file" "$old" "$new" "$line")
    if [ "$found" = "0" ]; then
        printf '%s\tline gone\t%s\n' "$id" "$test"
        rm -rf "$copy"
        continue
    fi
    copied=$(now)

    # LINT
    # A mutant builds only if it passes the project's own lint of the 2x2 build, which reads
    # every RTL file of the 4x4 build in a fifth of its time.
    if ! (cd "$copy" && verilator --lint-only -Wall -Wno-DECLFILENAME -Irtl/include \
            -f rtl/euf_top_2x2.f --top-module euf_top > "$work/$id.build.log" 2>&1); then
        printf '%s\tbuild error\t%s\n' "$id" "$test"
        rm -rf "$copy"
        continue
    fi
    linted=$(now)

    # TEST
    timeout "$limit" make -C "$copy" BUILD=build "build/test/$test.rc" > "$work/$id.make.log" 2>&1
    rc=$?
    if [ "$rc" -eq 124 ]; then
        result="time-out"
    elif [ ! -f "$copy/build/test/$test.rc" ]; then
        result="build error"
    elif [ "$(cat "$copy/build/test/$test.rc")" = "0" ] && \
         grep -q " passed, 0 failed" "$copy/build/test/$test.log"; then
        result="survived"
    else
        result="killed"
    fi
    ended=$(now)
    printf '%s\t%s\t%s\n' "$id" "$result" "$test"
    if [ -n "$times" ]; then
        mkdir -p "$times"
        printf 'row\t%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$(elapsed "$started" "$copied")" \
            "$(elapsed "$copied" "$linted")" "$(elapsed "$linted" "$ended")" > "$times/$id.tsv"
    fi
    if [ -n "$logs" ]; then
        mkdir -p "$logs"
        cp "$work/$id.make.log" "$logs/$id.make.log"
        cp "$copy/build/test/$test.log" "$logs/$id.test.log" 2>/dev/null
    fi
    rm -rf "$copy"
done
exit $status
