#!/usr/bin/env bash
# Runs every unit testbench and top-level test, one result line each
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/test
sim_run=${SIM_RUN:?SIM_RUN names the simulator script}
timeout_s=${TEST_TIMEOUT:-900}
cd "$root"

passed=0
failed=0
known=0
known_list=dv/known_failures.txt

is_known() {
  [[ -f $known_list ]] || return 1
  local pattern
  while read -r pattern _; do
    [[ -z $pattern || $pattern == \#* ]] && continue
    # shellcheck disable=SC2053
    [[ $1 == $pattern ]] && return 0
  done <"$known_list"
  return 1
}

# A run passes on exit 0 with at least one PASS line and no FAIL line
judge() {
  local status=$1 log=$2
  [[ $status -eq 0 ]] && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"
}

report() {
  local id=$1 ok=$2 log=$3 seconds=$4
  if [[ $ok -eq 0 ]]; then
    printf 'PASS   %-44s %5ss\n' "$id" "$seconds"
    passed=$((passed + 1))
  elif is_known "$id"; then
    printf 'KNOWN  %-44s %5ss  %s\n' "$id" "$seconds" "${log#"$root"/}"
    known=$((known + 1))
  else
    printf 'FAIL   %-44s %5ss  %s\n' "$id" "$seconds" "${log#"$root"/}"
    failed=$((failed + 1))
  fi
}

run_logged() {
  local log=$1
  shift
  local start=$SECONDS status
  timeout "$timeout_s" "$@" >"$log" 2>&1
  status=$?
  [[ $status -eq 124 ]] && echo "FAIL timeout after $timeout_s s" >>"$log"
  elapsed=$((SECONDS - start))
  return $status
}

read_c_files() {
  local list=$1
  c_files=()
  [[ -f $list ]] || return 0
  local line
  while read -r line; do
    [[ -z $line || $line == \#* ]] && continue
    c_files+=("$line")
  done <"$list"
}

# Unit testbenches: every tb*.f of every dv/unit/<unit>/
for unit_dir in dv/unit/*/; do
  unit=$(basename "$unit_dir")
  top=tb_$unit
  lists=("$unit_dir"tb*.f)
  if [[ ! -f ${lists[0]} ]]; then
    mkdir -p "$build/$unit"
    echo "FAIL no file list in $unit_dir" >"$build/$unit/missing.log"
    report "$unit" 1 "$build/$unit/missing.log" 0
    continue
  fi
  read_c_files "$unit_dir/c_files"

  for list in "${lists[@]}"; do
    variant=$(basename "$list" .f)
    name=$unit
    [[ $variant != tb ]] && name=$unit/${variant#tb_}
    dir=$build/$name
    mkdir -p "$dir"

    seeds=()
    if [[ -f $unit_dir/seeds ]]; then
      mapfile -t seeds < <(grep -E '^[0-9]+' "$unit_dir/seeds")
    fi
    if [[ ${#seeds[@]} -eq 0 ]]; then
      echo "FAIL no seeds in $unit_dir" >"$dir/seeds.log"
      report "$name:sim" 1 "$dir/seeds.log" 0
      continue
    fi

    for seed in "${seeds[@]}"; do
      log=$dir/sim_$seed.log
      run_logged "$log" "$sim_run" "$dir/sim" "$top" "$seed" "$list" "${c_files[@]}"
      judge $? "$log"
      report "$name:sim:$seed" $? "$log" "$elapsed"
    done

    log=$dir/verilator.log
    run_logged "$log" scripts/verilator_run.sh "$dir/verilator" "$top" "${seeds[0]}" "$list" "${c_files[@]}"
    judge $? "$log"
    report "$name:verilator:${seeds[0]}" $? "$log" "$elapsed"
  done
done

# Top-level tests: name, seed and parameter overrides a line
if [[ -f dv/top/tests.txt ]]; then
  read_c_files dv/top/c_files
  if [[ ! -f dv/top/tb.f ]]; then
    mkdir -p "$build/top"
    echo "FAIL dv/top/tests.txt lists tests but dv/top/tb.f is missing" >"$build/top/missing.log"
    report top 1 "$build/top/missing.log" 0
  else
    while read -r test seed overrides; do
      [[ -z $test || $test == \#* ]] && continue
      dir=$build/top/$test
      mkdir -p "$dir"
      log=$dir/sim_$seed.log
      # shellcheck disable=SC2086
      run_logged "$log" "$sim_run" "$dir/sim" tb_top "$seed" dv/top/tb.f "${c_files[@]}" -- \
        +TEST="$test" $overrides
      judge $? "$log"
      report "top/$test:sim:$seed" $? "$log" "$elapsed"
    done <dv/top/tests.txt
  fi
fi

[[ $known -gt 0 ]] && echo "$known known-failing (dv/known_failures.txt)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
