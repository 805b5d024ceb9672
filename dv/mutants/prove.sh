#!/bin/sh
# Prove each mutant of waivers.tsv and known.tsv equivalent to the design with its equivalence
# job in proof/, or the rows named as arguments instead. Prints one line per row: proved, or
# failed when the job is missing, errs or finds a difference.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
jobs=${PROOF_JOBS:-4}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

printf 'id\tproof\n'
if [ $# -gt 0 ]; then
    ids=$(printf '%s\n' "$@")
else
    ids=$(tail -q -n +2 "$here/waivers.tsv" "$here/known.tsv" | cut -f1)
fi
echo "$ids" | while read -r id; do
    [ -n "$id" ] || continue
    row=$(grep "^$id	" "$table")
    if [ -z "$row" ] || [ ! -f "$here/proof/$id.eqy" ]; then
        printf '%s\tfailed (no row or no job)\n' "$id"
        continue
    fi
    file=$(echo "$row" | cut -f2)
    line=$(echo "$row" | cut -f3)
    old=$(echo "$row" | cut -f4)
    new=$(echo "$row" | cut -f5)
    mkdir -p "$work/$id/gold" "$work/$id/gate"
    for side in gold gate; do
        (cd "$root" && tar -cf - rtl dv/mutants/proof) | (cd "$work/$id/$side" && tar -xf -)
    done
    # The row goes in as run.sh applies it, on the occurrence of its text nearest the drawn line.
    if ! MUT_OLD="$old" MUT_NEW="$new" MUT_LINE="$line" python3 - "$work/$id/gate/$file" <<'PY'
import os, sys
path = sys.argv[1]
old = os.environ["MUT_OLD"]
drawn = int(os.environ["MUT_LINE"])
lines = open(path).read().split("\n")
hits = [i for i, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(1)
index = min(hits, key=lambda n: abs(n + 1 - drawn))
lines[index] = lines[index].replace(old, os.environ["MUT_NEW"], 1)
open(path, "w").write("\n".join(lines))
PY
    then
        printf '%s\tfailed (line gone)\n' "$id"
        continue
    fi
    cp "$here/proof/$id.eqy" "$work/$id/job.eqy"
    (cd "$work/$id" && eqy -j "$jobs" -f job.eqy > eqy.log 2>&1)
    if [ $? -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/$id/eqy.log"; then
        printf '%s\tproved\n' "$id"
    else
        printf '%s\tfailed (see the equivalence log)\n' "$id"
        tail -n 5 "$work/$id/eqy.log" >&2
    fi
done
