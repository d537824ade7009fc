#!/usr/bin/env bash
# ============================================================================
# run_test.sh : builds and runs one testbench on either simulator
# ============================================================================
# Usage: run_test.sh SIMULATOR TOP FILELIST SEED WORKDIR [PLUSARGS...]
# SIMULATOR is "verilator", "sim" (the project simulator, Poppy) or
# "native" (a C program built from the file list).
# Verilator models are cached per top and file list under $LQ_BUILD/verilator
# (build/ if unset).
set -euo pipefail

simulator=$1
top=$2
filelist=$3
seed=$4
workdir=$5
shift 5
build=${LQ_BUILD:-build}

mkdir -p "$workdir"

case "$simulator" in
  verilator)
    key=$(printf '%s %s' "$top" "$filelist" | sha1sum | cut -c1-12)
    model_dir=$build/verilator/${top}_${key}
    mkdir -p "$model_dir"
    (
      flock 9
      stamp=$model_dir/stamp
      if [ ! -f "$stamp" ] || [ -n "$(find rtl dv -newer "$stamp" -name '*.*v*' -o -newer "$stamp" -name '*.f' | head -1)" ]; then
        verilator --binary --timing --assert --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
          -j 2 --Mdir "$model_dir/obj" --top-module "$top" -f "$filelist" \
          >"$model_dir/build.log" 2>&1 || { cat "$model_dir/build.log"; exit 3; }
        touch "$stamp"
      fi
    ) 9>"$model_dir/lock"
    exec "$model_dir/obj/V$top" +seed="$seed" +verilator+seed+"$seed" "$@"
    ;;
  sim)
    # +lq_two_state=N starts lq_top from a random two-state state, seed N
    extra=()
    for word in "$@"; do
      case "$word" in
        +lq_two_state=*) extra=(--two-state=random:"${word#+lq_two_state=}" --two-state-module lq_top) ;;
      esac
    done
    exec poppy sim -f "$filelist" --top "$top" --seed "$seed" --timescale 1ps/1ps \
      --cache "$build/poppy" "${extra[@]}" +seed="$seed" "$@"
    ;;
  native)
    # a C program: the file list names its sources
    cc -std=c99 -O1 -Wall -I"$(verilator --getenv VERILATOR_ROOT)/include/vltstd" \
      $(grep -v -e '^//' -e '^#' -e '^$' "$filelist") -lz -o "$workdir/$top" || exit 3
    exec "$workdir/$top" "$@"
    ;;
  *)
    echo "run_test.sh: unknown simulator '$simulator'" >&2
    exit 2
    ;;
esac
