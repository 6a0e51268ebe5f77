#!/usr/bin/env bash
# runs each named make target or unit-bench folder and counts the outcomes
set -u
passed=0
failed=0
failures=()
for item in "$@"; do
  if [ -d "$item" ]; then
    cmd=(make --no-print-directory -C "$item" test)
  else
    cmd=(make --no-print-directory "$item")
  fi
  echo "=== $item"
  if "${cmd[@]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$item")
  fi
done
for item in "${failures[@]}"; do
  echo "FAILED: $item"
done
echo "suite: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
