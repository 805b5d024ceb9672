#!/usr/bin/env bash
# Judges a mutant run: every row must be killed, or waived with a reason in waivers.tsv.
set -u
results=$1
waivers=$(dirname "$0")/waivers.tsv
killed=0
open=0
while IFS=$'\t' read -r id result test; do
  [ "$id" = "id" ] && continue
  if [ "$result" = "killed" ]; then
    killed=$((killed + 1))
  elif grep -q "^$id	" "$waivers" 2>/dev/null; then
    echo "waived $id ($result): $(grep "^$id	" "$waivers" | cut -f2)"
  else
    echo "open   $id ($result, test $test)"
    open=$((open + 1))
  fi
done < "$results"
echo "mutants: $killed passed, $open failed"
[ "$open" -eq 0 ]
