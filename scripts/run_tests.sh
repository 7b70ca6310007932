#!/usr/bin/env bash
# Build the test binaries once, run the test targets side by side, and total their closing lines
set -uo pipefail

# With --build-only the binaries are built and nothing is run.
build_only=0
if [ "${1:-}" = --build-only ]; then
  build_only=1
  shift
fi

out="${BUILD:-build}/test"
mkdir -p "$out"
make_cmd=${MAKE:-make}
cores=$(nproc)
build_jobs=${TEST_BUILD_JOBS:-$cores}
passed=0
failed=0
broken=""

# The binaries go first, in one make so that a binary two targets share is
# built once. The four top-level builds get two compile jobs each, because
# Verilator runs its own make under ours.
database=$({ "$make_cmd" -pq 2> /dev/null || true; })
targets=""
binaries=""
for target in "$@"; do
  rule=$(grep -m 1 "^$target:" <<< "$database")
  if [ -z "$rule" ]; then
    echo "$target: not defined"
    broken="$broken $target"
    continue
  fi
  targets="$targets $target"
  binaries="$binaries ${rule#*:}"
done
binaries=$(tr ' ' '\n' <<< "$binaries" | grep -v '^$' | sort -u | tr '\n' ' ')

if [ -n "$binaries" ]; then
  start=$(date +%s)
  "$make_cmd" --no-print-directory -k -j "$build_jobs" TOP_JOBS=2 $binaries > "$out/build.log" 2>&1
  code=$?
  echo "test: binaries built in $(($(date +%s) - start)) s"
  if [ "$code" -ne 0 ]; then
    echo "test: some binaries failed to build ($out/build.log)"
    grep -E '%Error|error:|\*\*\*' "$out/build.log" | head -n 20
  fi
fi

if [ "$build_only" -eq 1 ]; then
  [ -z "$broken" ] && [ "${code:-0}" -eq 0 ]
  exit
fi

# The targets share no output file, so they run at once. Each keeps its own
# log and closing line.
for target in $targets; do
  rm -f "$out/$target.status"
  (
    start=$(date +%s)
    "$make_cmd" --no-print-directory "$target" > "$out/$target.log" 2>&1
    echo "$? $(($(date +%s) - start))" > "$out/$target.status"
  ) &
done
wait

for target in $targets; do
  log="$out/$target.log"
  read -r code seconds < "$out/$target.status" || code=1 seconds=?
  echo "== $target ($seconds s)"
  cat "$log"
  counts=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -n "$counts" ]; then
    read -r p _ f _ <<< "${counts//,/}"
    passed=$((passed + p))
    failed=$((failed + f))
  fi
  # no closing line, or a failure with nothing counted
  if [ -z "$counts" ] || { [ "$code" -ne 0 ] && [ "${f:-0}" -eq 0 ]; }; then
    broken="$broken $target"
  fi
  unset f
done

echo
for target in $targets; do
  read -r code seconds < "$out/$target.status" || seconds=?
  counts=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$out/$target.log" | tail -n 1)
  printf '%-20s %5s s  %s\n' "$target" "$seconds" "${counts:-no closing line}"
done
if [ -n "$broken" ]; then
  echo "failed or ended without a closing line:$broken"
fi
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ -z "$broken" ]
