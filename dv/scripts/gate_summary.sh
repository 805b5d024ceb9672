#!/usr/bin/env bash
# The gate-level test passes on exit code 0, the bench's closing line and a clean watcher line.
set -u
log=$1
rc=$(cat "$2" 2>/dev/null || echo missing)
closing=$(grep -E '[0-9]+ passed, 0 failed' "$log" | tail -n 1)
watch=$(grep -E 'gate netlist: [0-9]+ cycles checked' "$log" | tail -n 1)
echo "exit code: $rc"
echo "bench: ${closing:-no closing line}"
echo "watcher: ${watch:-no watcher line}"
if [ "$rc" = "0" ] && [ -n "$closing" ] \
  && [[ "$watch" =~ ,\ 0\ with\ an\ unknown\ control\ output,\ 0\ with\ a\ difference$ ]] \
  && ! [[ "$watch" =~ ^gate\ netlist:\ 0\ cycles ]]; then
  echo "gate-level test passed"
  exit 0
fi
tail -n 20 "$log"
echo "gate-level test failed"
exit 1
