#!/usr/bin/env bash
# ============================================================================
# run_test.sh : builds and runs one testbench on either simulator
# ============================================================================
# Usage: run_test.sh SIMULATOR TOP FILELIST SEED WORKDIR [PLUSARGS...]
#        run_test.sh build SIMULATOR TOP FILELIST
# SIMULATOR is "verilator", "sim" (the project simulator, Poppy) or
# "native" (a C program built from the file list). The build form only
# builds the model, so that the runs of one top can share it.
# Models are kept per top and file list under $LQ_BUILD (build/ if unset).
# A build joins the make job server it is started under; outside one it
# takes $LQ_BUILD_JOBS compile jobs (nproc if unset).
set -euo pipefail

build=${LQ_BUILD:-build}
root=$(pwd -P)

# ----------------------------------------------------------------------------
# Verilator model, one per top, file list and option set
# ----------------------------------------------------------------------------
# The C++ is split into many files, so the compile can use every job.
# Functions are split too, except coroutines, which Verilator cannot split.
verilator_options=(--main --exe --timing --assert --timescale 1ps/1ps
  -Wno-fatal -Wno-lint -Wno-style
  --output-split 20000 --output-split-cfuncs 20000)

# Line and branch coverage of the RTL when LQ_COVERAGE names a Verilator
# configuration file, which turns coverage off outside rtl/. Such a model
# has its own key, and each run writes coverage.dat in its work folder.
# Its C++ is compiled at -O0: at -Os the whole-switch model took over half
# an hour of processor time to compile, far more than its runs gain.
coverage_config=${LQ_COVERAGE:-}
compile_options=()
if [ -n "$coverage_config" ]; then
  verilator_options+=(--coverage-line "$coverage_config")
  compile_options=(OPT_FAST=-O0)
fi

# Files that a model was built from: Verilator's own dependency list
# (sources, includes, file lists) and the compiler's (C sources and
# headers), kept if they lie in the tree.
model_inputs() {
  local obj=$1
  {
    sed -e 's/^[^:]*://' "$obj"/*__ver.d | tr ' ' '\n' | sed -e "s#^#$root/#" -e "s#^$root//#/#"
    cat "$obj"/*.d 2>/dev/null | grep -v '__ver\.d' | sed -e 's/^[^:]*://' -e 's/\\$//' |
      tr ' ' '\n' | grep -v '^$' | while read -r path; do
        case "$path" in
          /*) echo "$path" ;;
          *) echo "$obj/$path" ;;
        esac
      done
  } | grep -v '^$' | xargs -r realpath -m | grep "^$root/" | grep -v "^$(realpath -m "$obj")/" | sort -u | sed -e "s#^$root/##"
}

# SHA-1 of every file of the tree outside .git and the build folders
tree_hashes() {
  local out=$1 build_path
  build_path=$(realpath -m "$build")
  find "$root" \( -path "$root/.git" -o -path "$root/build" -o -path "$build_path" \) -prune -o \
    -type f -printf '%P\0' |
    (cd "$root" && xargs -0 -r sha1sum) >"$out"
}

# Manifest lines of the model's inputs from the hashes taken before the
# build. An input that was not in the tree then is hashed now.
manifest_of() {
  local inputs=$1 hashes=$2
  awk -v missing="$inputs.late" '
    NR == FNR { wanted[$0] = 1; next }
    { path = substr($0, 43); if (path in wanted) { print; delete wanted[path] } }
    END { printf "" >missing; for (path in wanted) print path >missing }
  ' "$inputs" "$hashes"
  xargs -r -d '\n' sha1sum <"$inputs.late"
}

# A testbench's main initial block becomes one coroutine, which Verilator
# cannot split. Files over 8 MB are compiled at -O0 and without the
# precompiled header, because the 20 MB one of tb_buf took over ten minutes
# of processor time at -Os and 77 s at -O0. Its tests then take 1.5 to 2.2
# times the processor time.
compile_plain() {
  local obj=$1 file
  find "$obj" -maxdepth 1 -name '*.cpp' -size +8M -printf '%f\n' | sort | while read -r file; do
    printf '%s: OPT_FAST = -O0\n%s: VK_PCH_I_FAST =\n' "${file%.cpp}.o" "${file%.cpp}.o"
  done
}

verilator_build() {
  local top=$1 filelist=$2
  local version key key_text model_dir jobs
  version=$(verilator --version)
  key_text=("$top" "$filelist" "${verilator_options[*]}" "$version" "$(declare -f compile_plain)")
  if [ ${#compile_options[@]} -gt 0 ]; then
    key_text+=("${compile_options[*]}")
  fi
  key=$(printf '%s\n' "${key_text[@]}" | sha1sum | cut -c1-12)
  model_dir=$build/verilator/${top}_${key}
  mkdir -p "$model_dir"
  model=$model_dir/obj/V$top
  (
    flock 9
    manifest=$model_dir/inputs.sha1
    if [ -x "$model" ] && [ -s "$manifest" ] && sha1sum --check --status "$manifest" 2>/dev/null; then
      exit 0
    fi
    rm -f "$manifest"
    start=$(date +%s)

    # Hashes of the tree taken before the build, so that a file edited while
    # the model builds is recorded as it was read and builds again next time
    tree_hashes "$model_dir/tree.sha1"

    # Inside a make job server, the compile takes its jobs from there
    jobs=${LQ_BUILD_JOBS:-$(nproc)}
    make_options=(-j "$jobs")
    case " ${MAKEFLAGS:-} " in
      *jobserver*) make_options=() ;;
    esac

    # Every compile runs in a session of its own, as every test does. With
    # the kernel's per-session scheduling groups, the compiles of one model
    # otherwise share a single test's part of a loaded machine. A kill of
    # the build's process group therefore misses them, and dv/run_tests.py
    # ends them by the mark LQ_RUN in their environment.
    # The compiler cache is shared by the tree and the mutant copies.
    compile_prefix="setsid -w"
    if command -v ccache >/dev/null; then
      compile_prefix="setsid -w ccache"
      export CCACHE_DIR=${LQ_COMPILER_CACHE:-$(realpath -m "$build/ccache")}
      export CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=1 CCACHE_MAXSIZE=20G
    fi
    make_options+=(OBJCACHE="$compile_prefix" "${compile_options[@]}")
    {
      verilator "${verilator_options[@]}" --Mdir "$model_dir/obj" --top-module "$top" -f "$filelist" &&
        compile_plain "$model_dir/obj" >"$model_dir/obj/plain.mk" &&
        make -C "$model_dir/obj" -f "V$top.mk" -f plain.mk "${make_options[@]}" "V$top"
    } >"$model_dir/build.log" 2>&1 || {
      cat "$model_dir/build.log"
      exit 3
    }
    model_inputs "$model_dir/obj" >"$model_dir/inputs.list"
    manifest_of "$model_dir/inputs.list" "$model_dir/tree.sha1" >"$manifest.new"
    mv "$manifest.new" "$manifest"
    echo "built $top from $filelist in $(($(date +%s) - start)) s"
  ) 9>"$model_dir/lock"
}

# ----------------------------------------------------------------------------
# Build only
# ----------------------------------------------------------------------------
if [ "${1:-}" = build ]; then
  simulator=$2
  top=$3
  filelist=$4
  case "$simulator" in
    verilator) verilator_build "$top" "$filelist" ;;
    # The simulator compiles in its run, and native programs take a second
    sim | native) ;;
    *)
      echo "run_test.sh: unknown simulator '$simulator'" >&2
      exit 2
      ;;
  esac
  exit 0
fi

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
simulator=$1
top=$2
filelist=$3
seed=$4
workdir=$5
shift 5
mkdir -p "$workdir"

case "$simulator" in
  verilator)
    verilator_build "$top" "$filelist"
    coverage_file=()
    if [ -n "$coverage_config" ]; then
      coverage_file=(+verilator+coverage+file+"$workdir/coverage.dat")
      rm -f "$workdir/coverage.dat"
    fi
    exec "$model" +seed="$seed" +verilator+seed+"$seed" "${coverage_file[@]}" "$@"
    ;;
  sim)
    # +lq_two_state=N starts lq_top from a random two-state state, seed N
    extra=()
    for word in "$@"; do
      case "$word" in
        +lq_two_state=*) extra=(--two-state=random:"${word#+lq_two_state=}" --two-state-module lq_top) ;;
      esac
    done

    # Poppy writes its DPI headers and the compiler's temporary files into
    # the working folder and leaves them when it is killed. It therefore
    # runs in a folder of the build whose links stand for the tree's
    # entries, so that every relative path of the lists and plusargs holds.
    # Parallel runs race to make the links: -T makes the loser fail instead
    # of putting a second link inside the linked folder of the tree.
    cache=$(realpath -m "$build/poppy")
    tree=$(realpath -m "$build/sim_tree")
    mkdir -p "$tree"
    for entry in "$root"/* "$root"/.[!.]*; do
      name=${entry##*/}
      if [ "$name" != .git ] && [ -e "$entry" ] && [ ! -L "$tree/$name" ]; then
        ln -snT "$entry" "$tree/$name" 2>/dev/null || true
      fi
    done
    cd "$tree"
    exec poppy sim -f "$filelist" --top "$top" --seed "$seed" --timescale 1ps/1ps \
      --cache "$cache" "${extra[@]}" +seed="$seed" "$@"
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
