#!/usr/bin/env bash
# Runs one testbench in Poppy: sim_run.sh [--build-only] BUILD_DIR TOP SEED FILE_LIST [C_FILES..] [-- ARGS..]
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
extra=("$@")

mkdir -p "$build_dir"
dpi=()

# DPI-C models are linked into a shared library so that they can call libcrypto
if [[ ${#c_files[@]} -gt 0 ]]; then
  svdpi_dir=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
  gcc -O2 -shared -fPIC -I"$svdpi_dir" -o "$build_dir/libdpi.so" "${c_files[@]}" -lcrypto
  dpi=(-sv_lib "$(realpath "$build_dir")/libdpi")
fi

if [[ $build_only -eq 1 ]]; then
  exec poppy sim -f "$file_list" --top "$top" --timescale 1ns/1ps --lint-only "${extra[@]}"
fi

exec poppy sim -f "$file_list" --top "$top" --seed "$seed" --timescale 1ns/1ps "${dpi[@]}" "${extra[@]}"
