#!/bin/sh
# Prove each mutant of waivers.tsv and known.tsv equivalent to the design with its equivalence
# job in proof/, or the rows named as arguments instead. Prints one line per row: proved, or
# failed when the job is missing, errs or finds a difference. PROOF_JOBS sets the jobs of each
# equivalence run. Without it a run started by make takes the slots of that make.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
jobs=${PROOF_JOBS:-}
times=${MUTANT_TIMES:-}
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
    if [ "$(python3 "$here/apply.py" "$work/$id/gate/$file" "$old" "$new" "$line")" = "0" ]; then
        printf '%s\tfailed (line gone)\n' "$id"
        continue
    fi
    cp "$here/proof/$id.eqy" "$work/$id/job.eqy"
    started=$(date +%s.%N)
    (cd "$work/$id" && eqy ${jobs:+-j "$jobs"} -f job.eqy > eqy.log 2>&1)
    rc=$?
    if [ -n "$times" ]; then
        mkdir -p "$times"
        printf 'proof\t%s\t%s\n' "$id" "$(echo "$started $(date +%s.%N)" | awk '{ printf "%.1f", $2 - $1 }')" \
            > "$times/$id.proof.tsv"
    fi
    if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/$id/eqy.log"; then
        printf '%s\tproved\n' "$id"
    else
        printf '%s\tfailed (see the equivalence log)\n' "$id"
        tail -n 5 "$work/$id/eqy.log" >&2
    fi
done
