#!/usr/bin/env bash
# Judges a mutant run: every row must be killed, or survive and be proved equivalent by its job
# in proof/ (prove.sh results). At most two such rows are waived, each with its reason in
# waivers.tsv. A proved row beyond those two is listed with its reason in known.tsv and printed
# as a known issue, because it misses the waiver limit; it does not fail the run. A survivor
# without a passing proof always fails, wherever it is listed.
set -u
results=$1
proofs=${2:-}
limit=2
waivers=$(dirname "$0")/waivers.tsv
known=$(dirname "$0")/known.tsv
killed=0
waived=0
over=0
open=0

listed=$(tail -n +2 "$waivers" | grep -c .)
if [ "$listed" -gt "$limit" ]; then
  echo "open   waivers.tsv holds $listed rows, at most $limit are allowed"
  open=$((open + 1))
fi

while IFS=$'\t' read -r id result test; do
  [ "$id" = "id" ] && continue
  proof=$( [ -n "$proofs" ] && grep "^$id	" "$proofs" | cut -f2)
  if [ "$result" = "killed" ]; then
    killed=$((killed + 1))
    if grep -q "^$id	" "$waivers" "$known" 2>/dev/null; then
      echo "note   $id is killed by $test but still listed as equivalent"
    fi
  elif [ "$result" = "survived" ] && [ "$proof" = "proved" ] && grep -q "^$id	" "$waivers"; then
    echo "waived $id (survived, proved equivalent): $(grep "^$id	" "$waivers" | cut -f2)"
    waived=$((waived + 1))
  elif [ "$result" = "survived" ] && [ "$proof" = "proved" ] && grep -q "^$id	" "$known" 2>/dev/null; then
    echo "known  $id (survived, proved equivalent, beyond the waiver limit): $(grep "^$id	" "$known" | cut -f2)"
    over=$((over + 1))
  else
    echo "open   $id ($result, test $test${proof:+, proof $proof})"
    open=$((open + 1))
  fi
done < "$results"
echo "mutants: $waived waived of at most $limit"
echo "mutants: $over proved equivalent beyond the waiver limit, a known issue"
echo "mutants: $killed passed, $open failed"
[ "$open" -eq 0 ]
