#!/bin/sh
# Apply each row of mutants.tsv to a copy of the tree and run its test.
# Killed: the test fails (an assertion, a check or the bench's cycle watchdog).
# Survived: the test passes. A build error or a wall-clock time-out is never a kill.
# MUTANT_LOGS names a folder that keeps each mutant's make and test logs.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${1:-$here/mutants.tsv}
limit=${MUTANT_LIMIT:-1200}
only=${MUTANT_IDS:-}
logs=${MUTANT_LOGS:-}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
status=0

printf 'id\tresult\ttest\n'
grep -v '^#' "$table" | tail -n +2 | while IFS='	' read -r id file line old new unit test; do
    if [ -n "$only" ] && ! echo " $only " | grep -q " $id "; then
        continue
    fi
    copy="$work/$id"
    mkdir -p "$copy"
    (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
    # The line number is where the text was drawn. A line that has moved since is found by its
    # text, the occurrence nearest the drawn number; a text that no longer exists is gone.
    found=$(MUT_OLD="$old" MUT_LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
old = os.environ["MUT_OLD"]
drawn = int(os.environ["MUT_LINE"])
lines = open(path).read().split("\n")
hits = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
print(min(hits, key=lambda n: abs(n - drawn)) if hits else 0)
PY
)
    if [ "$found" = "0" ]; then
        printf '%s\tline gone\t%s\n' "$id" "$test"
        rm -rf "$copy"
        continue
    fi
    MUT_OLD="$old" MUT_NEW="$new" MUT_LINE="$found" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["MUT_LINE"]) - 1
lines[index] = lines[index].replace(os.environ["MUT_OLD"], os.environ["MUT_NEW"], 1)
open(path, "w").write("\n".join(lines))
PY
    # A mutant builds only if it passes the project's own lint of the 2x2 build, which reads
    # every RTL file of the 4x4 build in a fifth of its time.
    if ! (cd "$copy" && verilator --lint-only -Wall -Wno-DECLFILENAME -Irtl/include \
            -f rtl/euf_top_2x2.f --top-module euf_top > "$work/$id.build.log" 2>&1); then
        printf '%s\tbuild error\t%s\n' "$id" "$test"
        rm -rf "$copy"
        continue
    fi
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
    printf '%s\t%s\t%s\n' "$id" "$result" "$test"
    if [ -n "$logs" ]; then
        mkdir -p "$logs"
        cp "$work/$id.make.log" "$logs/$id.make.log"
        cp "$copy/build/test/$test.log" "$logs/$id.test.log" 2>/dev/null
    fi
    rm -rf "$copy"
done
exit $status
