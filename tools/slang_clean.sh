#!/usr/bin/env bash
# ============================================================================
# slang_clean.sh : slang run that fails on any warning
# ============================================================================
set -uo pipefail
output=$(slang "$@" 2>&1)
code=$?
printf '%s\n' "$output"
[ $code -eq 0 ] && grep -q 'Build succeeded: 0 errors, 0 warnings' <<<"$output"
