#!/usr/bin/env bash
# Coverage build in place of Vtb_top, with one data file per run
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
variant=$(basename "$here")
build=$(dirname "$here")

name=smoke
seed=1
for arg in "$@"; do
  case "$arg" in
    +TEST=*) name=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
  esac
done

# run_top.sh starts every run in the same directory, and without a file name
# of their own the runs would all write coverage.dat there
mkdir -p "$build/data/$variant"
exec "$build/obj/$variant/Vtb_top" "$@" \
  +verilator+coverage+file+"$build/data/$variant/${name}_$seed.dat"
