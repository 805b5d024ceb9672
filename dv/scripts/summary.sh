#!/usr/bin/env bash
# Collects the test results: a test passes on exit code 0 and a closing "N passed, 0 failed" line.
set -u
dir=$1
tests=$2
known=$3
left=${4:-}
pass=0
fail=0
known_seen=0
for t in $tests; do
  rc=$(cat "$dir/$t.rc" 2>/dev/null || echo missing)
  closing=$(grep -E '[0-9]+ passed, 0 failed' "$dir/$t.log" 2>/dev/null | tail -n 1)
  if grep -qE '[0-9]+ passed, [1-9][0-9]* failed' "$dir/$t.log" 2>/dev/null; then
    closing=""
  fi
  if [ "$rc" = "0" ] && [ -n "$closing" ]; then
    echo "PASS  $t  ($closing)"
    pass=$((pass + 1))
  elif [[ " $known " == *" $t "* ]]; then
    echo "KNOWN $t  (known issue, rc=$rc; see README)"
    known_seen=$((known_seen + 1))
  else
    echo "FAIL  $t  (rc=$rc, log $dir/$t.log)"
    tail -n 15 "$dir/$t.log" 2>/dev/null | sed 's/^/      /'
    fail=$((fail + 1))
  fi
done
echo "known issues: $known_seen"
left_count=$(echo $left | wc -w)
if [ "$left_count" -gt 0 ]; then
  echo "not run here: $left_count tests of make regress only"
fi
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
