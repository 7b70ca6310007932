#!/usr/bin/env bash
# Yosys elaboration of the TLB builds and the shootdown agent: no latch, loop,
# undriven or multiply driven net
set -euo pipefail

out="${BUILD:-build}/elab"
mkdir -p "$out"
status=0

if ! command -v yosys > /dev/null; then
  echo "elab: yosys not found" >&2
  exit 1
fi

# The four builds run with 16 sets to keep them short, and the default build
# once more at full size.
elaborate() {
  local name=$1
  local top=$2
  local params=$3
  local log="$out/$name.log"
  local latches="$out/$name.latches"
  local findings="$out/$name.findings"
  rm -f "$latches"
  : > "$findings"
  if ! yosys -q -l "$log" -p "
      read_slang -f rtl/$top.f --top $top $params
      hierarchy -check -top $top
      proc
      flatten
      tee -q -o $latches dump t:\$dlatch t:\$adlatch t:\$dlatchsr
      check" > /dev/null 2>&1; then
    grep -E '^ERROR' "$log" >> "$findings" || echo "yosys failed" >> "$findings"
  fi
  if [ -s "$latches" ]; then
    grep -oE 'connect .Q [^ ]+' "$latches" | awk '{print "latch " $3}' | sort -u >> "$findings"
  fi
  if grep -qE 'Found and reported [1-9][0-9]* problems' "$log"; then
    grep -E '^Warning:' "$log" >> "$findings"
  elif ! grep -qE 'Found and reported 0 problems' "$log"; then
    echo "no check report in $log" >> "$findings"
  fi
  if [ -s "$findings" ]; then
    echo "elab $name: FAILED ($(wc -l < "$findings") findings, $findings)"
    head -n 40 "$findings"
  else
    echo "elab $name: clean"
  fi
}

# The runs are independent and mostly single-threaded, so they run at once.
names=()
for dedup in 0 1; do
  for hyp in 0 1; do
    name="dedup${dedup}_hyp${hyp}_sets16"
    names+=("$name")
    elaborate "$name" vt_tlb "-G DEDUP=$dedup -G HYP=$hyp -G SETS=16" > "$out/$name.result" &
  done
done
names+=("dedup1_hyp1_full")
elaborate "dedup1_hyp1_full" vt_tlb "" > "$out/dedup1_hyp1_full.result" &
names+=("sda_full" "sda_nodes4")
elaborate "sda_full" vt_sda "" > "$out/sda_full.result" &
elaborate "sda_nodes4" vt_sda "-G NODES=4 -G TQ_DEPTH=2" > "$out/sda_nodes4.result" &
wait

for name in "${names[@]}"; do
  if ! grep -q "^elab $name: " "$out/$name.result"; then
    echo "elab $name: FAILED (no result, $out/$name.log)"
  fi
  cat "$out/$name.result"
  if ! grep -q "^elab $name: clean$" "$out/$name.result"; then
    status=1
  fi
done

exit $status
