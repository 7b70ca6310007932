#!/usr/bin/env bash
# Dedup workload in the default and DEDUP=0 builds: the default build must
# walk at least 40% less often
set -uo pipefail

build=$1
declare -A walks
for variant in base d0; do
  log="$build/dedup/$variant.log"
  mkdir -p "$build/dedup"
  "$build/$variant/Vtb_top" +TEST=dedup_workload +SEED=11 +MAXCYCLES=8000000 \
    +verilator+rand+reset+2 +verilator+seed+11 +verilator+coverage+file+"$build/dedup/$variant.dat" \
    > "$log" 2>&1
  walks[$variant]=$(grep -oE "walks [0-9]+" "$log" | tail -n 1 | cut -d' ' -f2)
  grep "dedup workload" "$log"
done

if [ -z "${walks[base]}" ] || [ -z "${walks[d0]}" ] || [ "${walks[d0]}" -eq 0 ]; then
  echo "dedup compare: no walk count"
  echo "0 passed, 1 failed"
  exit 1
fi
saving=$(( (walks[d0] - walks[base]) * 100 / walks[d0] ))
echo "dedup compare: ${walks[base]} walks against ${walks[d0]} with DEDUP=0, ${saving}% fewer (target 40%)"
if [ "$saving" -ge 40 ]; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
  exit 1
fi
