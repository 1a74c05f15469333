#!/usr/bin/env bash
# Runs every harness test of the given builds and sums up the results.
# Usage: run_tests.sh OUT_DIR JOBS BUILD [BUILD...], with harness binaries in OUT_DIR/BUILD/.
# TB_TESTS_<build>, where set, names the only tests that run on that build.
# KNOWN_FAILURES, where set, names the known failures list instead of the one beside this script.
# TB_TIMEOUT is each run's wall-clock limit in seconds, 900 unless set.
set -u

out=$1
jobs=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
known_file=${KNOWN_FAILURES:-$here/known_failures.txt}
list=$(mktemp)
trap 'rm -f "$list"' EXIT

for build in "$@"; do
  bin=$out/$build/harness
  if [ ! -x "$bin" ]; then
    echo "$build: no harness binary in $out/$build"
    exit 1
  fi
  mkdir -p "$out/$build/logs" "$out/$build/cov"
  rm -f "$out/$build"/logs/*.log "$out/$build"/logs/*.rc "$out/$build"/cov/*.dat
  tests=$("$bin" list)
  subset_var=TB_TESTS_$build
  subset=${!subset_var:-}
  if [ -n "$subset" ]; then
    for test in $subset; do
      if ! grep -qx "$test" <<< "$tests"; then
        echo "$build: the harness has no test $test" >&2
        exit 1
      fi
    done
    tests=$subset
  fi
  for test in $tests; do
    echo "$build $test"
  done
done > "$list"

run_one() {
  local build=$1 test=$2
  local log=$OUT/$build/logs/$test.log
  timeout "$LIMIT" "$OUT/$build/harness" "$test" "+cov=$OUT/$build/cov/$test.dat" > "$log" 2>&1
  echo $? > "$OUT/$build/logs/$test.rc"
}
export -f run_one
export OUT=$out
export LIMIT=${TB_TIMEOUT:-900}
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$list"

# A known failure is listed as "test reason" for both builds or "test:build reason"
is_known() {
  [ -f "$known_file" ] || return 1
  grep -v '^#' "$known_file" | awk '{print $1}' | grep -qx -e "$2" -e "$2:$1"
}

passed=0
failed=0
known=0
while read -r build test; do
  log=$out/$build/logs/$test.log
  rc=$(cat "$out/$build/logs/$test.rc" 2>/dev/null || echo 255)
  closing=$(grep -E "^$test: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [ -z "$closing" ] && [ "$rc" = 124 ]; then
    closing="$test: no closing line, stopped at the wall-clock limit of $LIMIT s"
  fi
  [ -n "$closing" ] || closing="$test: no closing line, exit code $rc"
  if [ "$rc" = 0 ] && grep -q "passed, 0 failed" <<< "$closing"; then
    passed=$((passed + 1))
    if is_known "$build" "$test"; then
      echo "$build $closing (listed as a known failure, passes now)"
    else
      echo "$build $closing"
    fi
  elif is_known "$build" "$test"; then
    known=$((known + 1))
    echo "$build $closing (known failure)"
  else
    failed=$((failed + 1))
    echo "$build $closing (log: $log)"
  fi
done < "$list"

if [ "$known" -gt 0 ]; then
  echo "$known known failure(s) are counted as skipped"
fi
echo "$passed passed, $failed failed, $known skipped"
[ "$failed" -eq 0 ]
