#!/usr/bin/env bash
# Run the top-level tests of the list for the given build variants, several
# at a time, and report them in list order
# usage: run_top.sh <build dir> <variant[,variant]> <list> [test ...]
set -uo pipefail

build=$1
variants=$2
list=$3
shift 3
only=" $* "
jobs=${TOP_JOBS:-$(nproc)}
bin=${TOP_BIN:-Vtb_top}
export bin

# Every run writes its own coverage data file for make coverage.
run_one() {
  local variant=$1 name=$2 seed=$3 limit=$4 build=$5
  local log="$build/logs/$variant/${name}_$seed.log"
  local data="$build/data/$variant/${name}_$seed.dat"
  rm -f "$data"
  "$build/$variant/$bin" +TEST="$name" +SEED="$seed" +MAXCYCLES="$limit" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+error+limit+100 \
    +verilator+coverage+file+"$data" > "$log" 2>&1
  local code=$?
  if [ $code -eq 0 ] && grep -q "^TEST $name PASSED" "$log" && ! grep -q "%Error" "$log"; then
    echo PASS > "$log.result"
  else
    echo "FAIL $code" > "$log.result"
  fi
}
export -f run_one

# the runs, one line each
runs=()
for variant in ${variants//,/ }; do
  mkdir -p "$build/logs/$variant" "$build/data/$variant"
  while read -r name seeds builds limit; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    [[ ",$builds," == *",$variant,"* ]] || continue
    [[ "$only" == "  " || "$only" == *" $name "* ]] || continue
    for seed in ${seeds//,/ }; do
      runs+=("$variant $name $seed $limit")
      rm -f "$build/logs/$variant/${name}_$seed.log.result"
    done
  done < "$list"
done

printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" '"$build"

# Runs that fail for a reason listed in the README's known issues. Such a
# run is still run and reported, but does not fail the target as long as its
# log shows the listed failure and no other.
known_list="$(dirname "$list")/known_failures.txt"
known_check="$(dirname "${BASH_SOURCE[0]}")/known_failures.py"
is_known() {
  why=$(python3 "$known_check" "$known_list" "$1" "$2" "$3" "$4")
}

passed=0
failed=0
known=0
failures=""
for run in "${runs[@]}"; do
  read -r variant name seed limit <<< "$run"
  log="$build/logs/$variant/${name}_$seed.log"
  if [ "$(cat "$log.result" 2> /dev/null)" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $variant $name seed $seed"
  elif is_known "$variant" "$name" "$seed" "$log"; then
    known=$((known + 1))
    echo "KNOWN FAIL $variant $name seed $seed ($log)"
    grep -m 3 -E "ERROR|%Error|FAILED" "$log" | cut -c1-300 | sed 's/^/    /'
  else
    failed=$((failed + 1))
    failures="$failures $variant/$name/$seed"
    echo "FAIL $variant $name seed $seed ($log)"
    [ "$why" = "not listed" ] || echo "    known-failure entry does not hold: $why"
    grep -m 5 -E "ERROR|%Error|FAILED" "$log" | cut -c1-300 | sed 's/^/    /'
  fi
done

[ -n "$failures" ] && echo "failed:$failures"
[ "$known" -gt 0 ] && echo "known failures, listed in dv/tests/known_failures.txt: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
