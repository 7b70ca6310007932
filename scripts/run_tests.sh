#!/usr/bin/env bash
# Run each test target, keep going past failures, and total the closing lines
set -uo pipefail

out="${BUILD:-build}/test"
mkdir -p "$out"
make_cmd=${MAKE:-make}
passed=0
failed=0
broken=""

for target in "$@"; do
  log="$out/$target.log"
  if ! { "$make_cmd" -pq 2> /dev/null || true; } | grep "^$target:" > /dev/null; then
    echo "$target: not defined"
    broken="$broken $target"
    continue
  fi
  "$make_cmd" --no-print-directory "$target" 2>&1 | tee "$log"
  code=${PIPESTATUS[0]}
  counts=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -n "$counts" ]; then
    read -r p _ f _ <<< "${counts//,/}"
    passed=$((passed + p))
    failed=$((failed + f))
  fi
  if [ "$code" -ne 0 ] && { [ -z "$counts" ] || [ "${f:-0}" -eq 0 ]; }; then
    broken="$broken $target"
  fi
  unset f
done

if [ -n "$broken" ]; then
  echo "failed without a test count:$broken"
fi
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ -z "$broken" ]
