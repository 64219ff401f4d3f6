#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
BIN=${BIN:-$here/../../build/tb/bnt_tb}
LOGS=${LOGS:-$here/../../build/tb/logs}
JOBS=${JOBS:-$(nproc)}
LIMIT=${LIMIT:-900}
COVERAGE_DIR=${COVERAGE_DIR:-}
# another harness passes the folder of its lists and the prefix of its coverage files
LIST_DIR=${LIST_DIR:-$here}
COVER_PREFIX=${COVER_PREFIX:-tb}
list=$LIST_DIR/tests.list
if [ "${1:-}" = "--full" ]; then
  list=$LIST_DIR/tests_full.list
elif [ "${1:-}" = "--small" ]; then
  list=$LIST_DIR/tests_small.list
fi

if [ ! -x "$BIN" ]; then
  echo "FAIL build: no harness binary at $BIN"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$LOGS" ${COVERAGE_DIR:+"$COVERAGE_DIR"}

run_one() {
  local name=$1 seed=$2
  shift 2
  local run="${name}_seed${seed}$(printf '%s' "$*" | tr -c 'a-zA-Z0-9' '_')"
  local log="$LOGS/$run.log"
  local coverage=()
  if [ -n "$COVERAGE_DIR" ]; then
    coverage=("+verilator+coverage+file+$COVERAGE_DIR/${COVER_PREFIX}_$run.dat")
  fi
  timeout "$LIMIT" "$BIN" --test "$name" --seed "$seed" "$@" "${coverage[@]}" > "$log" 2>&1
  local code=$?
  local line
  line=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [ -z "$line" ]; then
    if [ $code -eq 124 ]; then
      line="FAIL $name/seed$seed: no result after ${LIMIT}s"
    else
      line="FAIL $name/seed$seed: exit code $code without a result line"
    fi
  elif [ $code -ne 0 ] && [ "${line#PASS}" != "$line" ]; then
    line="FAIL $name/seed$seed: exit code $code after a pass line"
  fi
  echo "$line, log $log"
}
export -f run_one
export BIN LOGS LIMIT COVERAGE_DIR COVER_PREFIX

results=$(grep -vE '^\s*(#|$)' "$list" | xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _)
printf '%s\n' "$results" | sort
passed=$(printf '%s\n' "$results" | grep -c '^PASS ')
failed=$(printf '%s\n' "$results" | grep -c '^FAIL ')
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
