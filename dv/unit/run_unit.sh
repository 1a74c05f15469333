#!/usr/bin/env bash
# Runs unit testbenches and sums up the results.
# Usage: run_unit.sh OUT_DIR SEED NAME:BUILD:BENCH[:PLUSARGS]..., with binaries in
# OUT_DIR/BENCH/BUILD/Vtb and plusargs separated by commas.
set -u

out=$1
seed=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
known_file=${KNOWN_FAILURES:-$here/known_failures.txt}

# A known failure is listed as "name reason" for both builds or "name:build reason"
is_known() {
  [ -f "$known_file" ] || return 1
  grep -v '^#' "$known_file" | awk '{print $1}' | grep -qx -e "$1" -e "$1:$2"
}

# All runs at once, each to its own log
for item in "$@"; do
  IFS=: read -r name build bench extra <<< "$item"
  dir=$out/$bench/$build
  log=$dir/$name.log
  rm -f "$log" "$dir/$name.rc"
  mkdir -p "$dir"
  if [ -x "$dir/Vtb" ]; then
    ( timeout 600 "$dir/Vtb" "+seed=$seed" "+name=$name" ${extra//,/ } > "$log" 2>&1
      echo $? > "$dir/$name.rc" ) &
  else
    echo "no binary, see $dir/build.log" > "$log"
    echo 255 > "$dir/$name.rc"
  fi
done
wait

passed=0
failed=0
known=0
for item in "$@"; do
  IFS=: read -r name build bench extra <<< "$item"
  dir=$out/$bench/$build
  log=$dir/$name.log
  rc=$(cat "$dir/$name.rc" 2>/dev/null || echo 255)
  closing=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  [ -n "$closing" ] || closing="$name: no closing line, exit code $rc"
  if [ "$rc" = 0 ] && grep -q "passed, 0 failed" <<< "$closing"; then
    passed=$((passed + 1))
    if is_known "$name" "$build"; then
      echo "$build $closing (listed as a known failure, passes now)"
    else
      echo "$build $closing"
    fi
  elif is_known "$name" "$build"; then
    known=$((known + 1))
    echo "$build $closing (known failure)"
  else
    failed=$((failed + 1))
    echo "$build $closing (log: $log)"
  fi
done

if [ "$known" -gt 0 ]; then
  echo "$known known failure(s) are counted as skipped"
fi
echo "unit: $passed passed, $failed failed, $known skipped"
[ "$failed" -eq 0 ]
