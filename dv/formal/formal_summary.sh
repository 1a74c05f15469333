#!/usr/bin/env bash
# Prints the status of every proof and fails unless each one passed
status=0
for stamp in "$@"; do
  name=$(basename "$stamp" .status)
  log=${stamp%.status}.log
  rc=$(cat "$stamp" 2>/dev/null || echo "none")
  result=$(grep -oE 'DONE \([A-Z]+' "$log" 2>/dev/null | tail -n 1 | sed 's/DONE (//')
  seconds=$(grep -oE 'Elapsed clock time \[H:MM:SS \(secs\)\]: [0-9:]+ \([0-9]+' "$log" 2>/dev/null |
    tail -n 1 | sed 's/.*(//')
  if [ "$rc" = 0 ] && [ "$result" = PASS ]; then
    echo "$name: PASS in ${seconds:-?} s"
  else
    [ "$rc" = 124 ] && result="TIMEOUT"
    echo "$name: ${result:-no result} (exit code $rc, log: $log)"
    status=1
  fi
done
exit $status
