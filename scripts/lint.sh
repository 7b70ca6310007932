#!/usr/bin/env bash
# Verilator and slang lint of the four TLB builds and the shootdown agent
set -euo pipefail

out="${BUILD:-build}/lint"
mkdir -p "$out"
status=0

for tool in verilator slang; do
  if ! command -v "$tool" > /dev/null; then
    echo "lint: $tool not found" >&2
    exit 1
  fi
done

# waivers need a reason after the pragma
unexplained=$(grep -nE 'verilator +lint_off' rtl/*.v rtl/*.vh rtl/sva/*.sv 2> /dev/null \
  | grep -vE 'lint_off +[A-Z0-9_]+ *(\*/)? *// *[^ ]' || true)
if [ -n "$unexplained" ]; then
  echo "lint: waiver without a reason:"
  echo "$unexplained"
  status=1
fi

# the agent's checkers bind to agent modules, so the TLB builds leave them out
tlb_checkers=$(ls rtl/sva/*.sv | grep -v '/vt_sda_')

for dedup in 0 1; do
  for hyp in 0 1; do
    build="DEDUP=$dedup HYP=$hyp"
    log="$out/verilator_d${dedup}_h${hyp}.log"
    if verilator --lint-only -Wall -GDEDUP=$dedup -GHYP=$hyp \
      -f rtl/vt_tlb.f --top-module vt_tlb > "$log" 2>&1; then
      echo "lint verilator $build: clean"
    else
      echo "lint verilator $build: FAILED ($(grep -cE '^%(Warning|Error)' "$log") messages, $log)"
      grep -E '^%(Warning|Error)' "$log" | head -n 40 || true
      status=1
    fi

    log="$out/slang_d${dedup}_h${hyp}.log"
    if slang --top vt_tlb -G DEDUP=$dedup -G HYP=$hyp -Wextra -Werror \
      -f rtl/vt_tlb.f $tlb_checkers > "$log" 2>&1; then
      echo "lint slang $build: clean"
    else
      echo "lint slang $build: FAILED ($log)"
      grep -E '(error|warning):' "$log" | head -n 40 || true
      status=1
    fi
  done
done

# shootdown agent
log="$out/verilator_sda.log"
if verilator --lint-only -Wall -f rtl/vt_sda.f --top-module vt_sda > "$log" 2>&1; then
  echo "lint verilator sda: clean"
else
  echo "lint verilator sda: FAILED ($(grep -cE '^%(Warning|Error)' "$log") messages, $log)"
  grep -E '^%(Warning|Error)' "$log" | head -n 40 || true
  status=1
fi

log="$out/slang_sda.log"
if slang --top vt_sda -Wextra -Werror -f rtl/vt_sda.f rtl/sva/vt_sda_*.sv > "$log" 2>&1; then
  echo "lint slang sda: clean"
else
  echo "lint slang sda: FAILED ($log)"
  grep -E '(error|warning):' "$log" | head -n 40 || true
  status=1
fi

exit $status
