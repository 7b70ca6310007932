#!/usr/bin/env bash
# Run the system tests of the list, several at a time, and report them in list order
# usage: run_sys.sh <build dir> <build name> <list> [test ...]
set -uo pipefail

build=$1
label=$2
list=$3
shift 3
only=" $* "
jobs=${SYS_JOBS:-2}
mkdir -p "$build/logs"

run_one() {
  local name=$1 seed=$2 limit=$3 build=$4
  local log="$build/logs/${name}_$seed.log"
  "$build/Vtb_sys" +TEST="$name" +SEED="$seed" +MAXCYCLES="$limit" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+error+limit+100 \
    > "$log" 2>&1
  local code=$?
  if [ $code -eq 0 ] && grep -q "^TEST $name PASSED" "$log" && ! grep -q "%Error" "$log"; then
    echo PASS > "$log.result"
  else
    echo "FAIL $code" > "$log.result"
  fi
}
export -f run_one

runs=()
while read -r name seeds limit; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ "$only" == "  " || "$only" == *" $name "* ]] || continue
  for seed in ${seeds//,/ }; do
    runs+=("$name $seed $limit")
    rm -f "$build/logs/${name}_$seed.log.result"
  done
done < "$list"

printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" '"$build"

# Runs that fail for a reason listed as a known issue still run and are
# reported, and do not fail the target as long as the log shows the listed
# failure and no other.
known_list="$(dirname "$list")/known_failures.txt"
known_check="$(dirname "${BASH_SOURCE[0]}")/../tests/known_failures.py"
is_known() {
  why=$(python3 "$known_check" "$known_list" "$label" "$1" "$2" "$3")
}

passed=0
failed=0
known=0
failures=""
for run in "${runs[@]}"; do
  read -r name seed limit <<< "$run"
  log="$build/logs/${name}_$seed.log"
  if [ "$(cat "$log.result" 2> /dev/null)" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name seed $seed"
  elif is_known "$name" "$seed" "$log"; then
    known=$((known + 1))
    echo "KNOWN FAIL $name seed $seed ($log)"
    grep -m 3 -E "ERROR|%Error|FAILED" "$log" | cut -c1-300 | sed 's/^/    /'
  else
    failed=$((failed + 1))
    failures="$failures $name/$seed"
    echo "FAIL $name seed $seed ($log)"
    [ "$why" = "not listed" ] || echo "    known-failure entry does not hold: $why"
    grep -m 5 -E "ERROR|%Error|FAILED" "$log" | cut -c1-300 | sed 's/^/    /'
  fi
done

[ -n "$failures" ] && echo "failed:$failures"
[ "$known" -gt 0 ] && echo "known failures, listed in dv/sys/known_failures.txt: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
