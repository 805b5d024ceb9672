#!/bin/sh
# Run each deliberate test bug of mutants.tsv against its formal job on a copy of the tree.
# Usage: mutants.sh WORK_DIR. A row passes only if its job, run as a bounded check of the
# row's depth in proof steps (two per clock cycle), fails on an assertion.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=${1:?work folder}
formal=${FORMAL:?proof command not set}
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$work"
work=$(cd "$work" && pwd)
results="$work/results.tsv"
: > "$results"

# ONE ROW
run_row() {
    id=$1 job=$2 file=$3 depth=$4 old=$5 new=$6
    dir="$work/$id"
    rm -rf "$dir"
    mkdir -p "$dir/dv"
    cp -r "$root/rtl" "$dir/rtl"
    cp -r "$root/dv/formal" "$dir/dv/formal"
    cp -r "$root/dv/checkers" "$dir/dv/checkers"
    if ! python3 - "$dir/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
lines = text.split("\n")
hits = [i for i, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(1)
lines[hits[0]] = new
open(path, "w").write("\n".join(lines))
PY
    then
        echo "$id	FAIL	$job	the old line is not in $file exactly once"
        return
    fi
    sed -e "s/^mode .*/mode bmc/" -e "s/^depth .*/depth $depth/" "$dir/dv/formal/$job.sby" \
        > "$dir/dv/formal/${job}_mutant.sby"
    start=$(date +%s)
    (cd "$dir/dv/formal" && timeout "$limit" $formal -d "$dir/run" "${job}_mutant.sby") \
        > "$dir/run.log" 2>&1
    secs=$(( $(date +%s) - start ))
    failed=$(grep "failed assertion" "$dir/run.log" | sed 's/.*failed assertion \([^ ]*\).*/\1/' \
        | sort -u | paste -sd ' ')
    if grep -q "DONE (FAIL, rc=2)" "$dir/run.log" && [ -n "$failed" ]; then
        echo "$id	caught	$job	$secs s	$failed"
    else
        echo "$id	FAIL	$job	$secs s	not caught, see $dir/run.log"
    fi
}

tail -n +2 "$here/mutants.tsv" | grep -v '^#' | {
    while IFS='	' read -r id job file depth old new; do
        run_row "$id" "$job" "$file" "$depth" "$old" "$new" >> "$results" &
    done
    wait
}

sort "$results"
total=$(grep -cE "	(caught|FAIL)	" "$results")
caught=$(grep -c "	caught	" "$results")
echo "formal mutants: $caught of $total caught"
[ "$total" -gt 0 ] && [ "$caught" -eq "$total" ]
