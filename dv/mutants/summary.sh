#!/usr/bin/env bash
# Judges a mutant run: every row must be killed, or be a survivor waived with a reason in
# waivers.tsv and proved equivalent by its job in proof/ (prove.sh results).
set -u
results=$1
proofs=${2:-}
waivers=$(dirname "$0")/waivers.tsv
killed=0
waived=0
open=0
while IFS=$'\t' read -r id result test; do
  [ "$id" = "id" ] && continue
  proof=$( [ -n "$proofs" ] && grep "^$id	" "$proofs" | cut -f2)
  if [ "$result" = "killed" ]; then
    killed=$((killed + 1))
  elif grep -q "^$id	" "$waivers" 2>/dev/null && [ "$result" = "survived" ] && [ "$proof" = "proved" ]; then
    echo "waived $id (survived, proved equivalent): $(grep "^$id	" "$waivers" | cut -f2)"
    waived=$((waived + 1))
  else
    echo "open   $id ($result, test $test${proof:+, proof $proof})"
    open=$((open + 1))
  fi
done < "$results"
echo "mutants: $waived waived"
echo "mutants: $killed passed, $open failed"
[ "$open" -eq 0 ]
