#!/usr/bin/env bash
# Builds and runs one testbench in Verilator: verilator_run.sh [--build-only] BUILD_DIR TOP SEED FILE_LIST [C_FILES..] [-- ARGS..]
set -euo pipefail

build_only=0
if [[ ${1:-} == --build-only ]]; then
  build_only=1
  shift
fi

build_dir=$1
top=$2
seed=$3
file_list=$4
shift 4

c_files=()
while [[ $# -gt 0 && $1 != -- ]]; do
  c_files+=("$1")
  shift
done
[[ ${1:-} == -- ]] && shift

# Plusargs go to the run, everything else to the build
build_args=()
run_args=()
for arg in "$@"; do
  if [[ $arg == +* ]]; then
    run_args+=("$arg")
  else
    build_args+=("$arg")
  fi
done

# Run-time code is optimised and set-up code is not. Coverage puts one registration call per
# point into the set-up code, which takes gcc many minutes at -O1 on the top-level testbench.
svdpi_dir=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
rm -rf "$build_dir"
verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps -j "${BUILD_THREADS:-2}" \
  -f "$file_list" "${c_files[@]}" --top-module "$top" -Mdir "$build_dir" \
  -CFLAGS "-I$svdpi_dir" -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0" \
  -LDFLAGS -lcrypto "${build_args[@]}"
[[ $build_only -eq 1 ]] && exit 0
"$build_dir/V$top" +verilator+seed+"$seed" "${run_args[@]}"
