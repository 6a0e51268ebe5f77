#!/usr/bin/env bash
# runs each named make target or unit-bench folder, several at a time, and counts the outcomes
set -u
jobs=${SUITE_JOBS:-$(( $(nproc) > 2 ? $(nproc) / 2 : 1 ))}
logs=build/suite
mkdir -p "$logs"

run_item() {
  local item=$1
  local log="$logs/$(echo "$item" | tr '/' '_').log"
  if [ -d "$item" ]; then
    make --no-print-directory -C "$item" test > "$log" 2>&1
  else
    make --no-print-directory "$item" > "$log" 2>&1
  fi
  echo $? > "$log.rc"
}

running=0
for item in "$@"; do
  run_item "$item" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
for item in "$@"; do
  log="$logs/$(echo "$item" | tr '/' '_').log"
  rc=$(cat "$log.rc" 2>/dev/null || echo 1)
  if [ "$rc" -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS   $item"
    grep -E '^(PASS|KNOWN|FAIL)|passed|failed' "$log" | tail -3 | sed 's/^/         /'
  else
    failed=$((failed + 1))
    echo "FAILED $item (log $log)"
    tail -30 "$log" | sed 's/^/         /'
  fi
done
echo "suite: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
