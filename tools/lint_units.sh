#!/usr/bin/env bash
# ============================================================================
# lint_units.sh : lints each common wrapper as its own top
# ============================================================================
# Usage: lint_units.sh FILELIST WAIVERS LOGDIR MODULE ...
set -uo pipefail

filelist=$1
waivers=$2
logdir=$3
shift 3

status=0
run() {
  local label=$1
  shift
  local log=$logdir/$label.log
  if "$@" >"$log" 2>&1; then
    echo "PASS   lint $label"
  else
    echo "FAIL   lint $label  ($log)"
    grep -E '^%(Error|Warning)|error|warning' "$log" | head -20
    status=1
  fi
}

for unit in "$@"; do
  run "verilator_$unit" verilator --lint-only -Wall "$waivers" -f "$filelist" --top-module "$unit"
  run "slang_$unit" tools/slang_clean.sh -f "$filelist" --top "$unit"
done

# RAM macro branch at the packet and link RAM shapes
for shape in 16384x256 16384x14 600x30; do
  run "verilator_lq_ram_1p_macros_$shape" verilator --lint-only -Wall "$waivers" \
    +define+LQ_ASAP7_MACROS -f rtl/common/macro_models/macro_models.f \
    rtl/common/lq_ram_macro_tile.v rtl/common/lq_ram_1p.v --top-module lq_ram_1p \
    -GDEPTH=${shape%x*} -GWIDTH=${shape#*x}
done

# 1R1W RAM macro branch at the meter state shape, depth rows and one row
for shape in 256x192 300x40 40x120; do
  run "verilator_lq_ram_1r1w_macros_$shape" verilator --lint-only -Wall "$waivers" \
    +define+LQ_ASAP7_MACROS -f rtl/common/macro_models/macro_models.f \
    rtl/common/lq_ram_regfile_tile.v rtl/common/lq_ram_1r1w.v --top-module lq_ram_1r1w \
    -GDEPTH=${shape%x*} -GWIDTH=${shape#*x}
done
exit $status
