#!/usr/bin/env bash
# ============================================================================
# lint_top.sh : lints the top level of each build with both linters
# ============================================================================
# Usage: lint_top.sh TOP FILELIST WAIVERS LOGDIR NAME:P=V,P=V ...
set -uo pipefail

top=$1
filelist=$2
waivers=$3
logdir=$4
shift 4

# A missing top is a failure, never a skip
if ! grep -v '^\s*//' "$filelist" | grep -v '^\s*[+-]' | xargs -r grep -l -E "^\s*module\s+$top\b" 2>/dev/null | grep -q .; then
  echo "FAIL   lint $top: no file in $filelist defines module $top"
  exit 1
fi

status=0
for build in "$@"; do
  name=${build%%:*}
  params=()
  IFS=',' read -ra pairs <<<"${build#*:}"
  for pair in "${pairs[@]}"; do params+=("-G$pair"); done

  log=$logdir/verilator_${top}_$name.log
  if verilator --lint-only -Wall "$waivers" -f "$filelist" --top-module "$top" "${params[@]}" >"$log" 2>&1; then
    echo "PASS   lint verilator $top $name"
  else
    echo "FAIL   lint verilator $top $name  ($log)"
    grep -E '^%(Error|Warning)' "$log" | head -20
    status=1
  fi

  log=$logdir/slang_${top}_$name.log
  if tools/slang_clean.sh -f "$filelist" --top "$top" "${params[@]}" >"$log" 2>&1; then
    echo "PASS   lint slang $top $name"
  else
    echo "FAIL   lint slang $top $name  ($log)"
    grep -E 'error|warning' "$log" | head -20
    status=1
  fi
done
exit $status
