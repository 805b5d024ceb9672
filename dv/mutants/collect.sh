#!/bin/sh
# Gathers the row and proof results of make mutants into results.tsv and proofs.tsv. A row or
# equivalence job that left no result line is entered as one with no result, which fails.
set -u
dir=$1
rows=$2
proofs=$3

printf 'id\tresult\ttest\n' > "$dir/results.tsv"
for id in $rows; do
    line=$(grep "^$id	" "$dir/row/$id.tsv" 2>/dev/null)
    if [ "$(printf '%s' "$line" | grep -c .)" = "1" ]; then
        printf '%s\n' "$line"
    else
        test=$(grep -v '^#' dv/mutants/mutants.tsv | grep "^$id	" | cut -f7)
        printf '%s\tno result\t%s\n' "$id" "$test"
    fi
done | sort >> "$dir/results.tsv"

printf 'id\tproof\n' > "$dir/proofs.tsv"
for id in $proofs; do
    line=$(grep "^$id	" "$dir/proof/$id.tsv" 2>/dev/null)
    if [ "$(printf '%s' "$line" | grep -c .)" = "1" ]; then
        printf '%s\n' "$line"
    else
        printf '%s\tfailed (no result)\n' "$id"
    fi
done >> "$dir/proofs.tsv"
