#!/bin/sh
# Runs each deliberate test bug of mutants.tsv on a copy of the tree; exits 1 unless every job fails.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal/mutants}
table=$root/dv/formal/mutants.tsv
status=0
mkdir -p "$out"
rm -f "$out"/*.result

grep -v '^#' "$table" | tail -n +2 | while IFS='	' read -r id job file old new; do
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"

  # one line changed, found exactly once
  if ! OLD=$old NEW=$new python3 -c '
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
' "$copy/$file"; then
    echo "$id	$job	not applied"
    echo fail > "$out/$id.result"
    continue
  fi

  (cd "$copy/dv/formal" && sby -f -d "$copy/run" "$job.sby") > "$copy/sby.log" 2>&1
  if grep -q "DONE (FAIL" "$copy/sby.log"; then
    echo "$id	$job	caught"
    echo pass > "$out/$id.result"
  else
    echo "$id	$job	missed ($(grep -o 'DONE ([A-Z]*' "$copy/sby.log" | tail -n 1))"
    echo fail > "$out/$id.result"
  fi
done

for result in "$out"/*.result; do
  [ "$(cat "$result")" = pass ] || status=1
done
exit $status
