#!/usr/bin/env bash
# Runs every unit testbench and top-level test in parallel, one result line each in a fixed order
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/test
sim_run=${SIM_RUN:?SIM_RUN names the simulator script}
timeout_s=${TEST_TIMEOUT:-900}
# The shared top-level Verilator build competes with the first runs for the cores
build_timeout_s=${BUILD_TIMEOUT:-2400}
max_jobs=${JOBS:-$(nproc)}
[[ $max_jobs -ge 1 ]] 2>/dev/null || max_jobs=1
cd "$root"

passed=0
failed=0
known=0
known_list=dv/known_failures.txt

# Every Verilator run writes line, branch and cover-point data for make coverage
coverage_dir=$build/coverage
coverage_build=(--coverage-line --coverage-user)
rm -rf "$coverage_dir"
mkdir -p "$coverage_dir"
: >"$coverage_dir/expected"

coverage_file() {
  local file=$coverage_dir/${1//\//_}.dat
  echo "$file" >>"$coverage_dir/expected"
  echo "+verilator+coverage+file+$file"
}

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

# Job table
# A job has an id (empty for a build that only others wait on), a log, the index of a build
# it needs, and a command, which is stored quoted by printf %q and run with eval.
job_ids=()
job_logs=()
job_needs=()
job_commands=()

add_job() {
  local id=$1 log=$2 needs=$3
  shift 3
  job_ids+=("$id")
  job_logs+=("$log")
  job_needs+=("$needs")
  job_commands+=("$(printf '%q ' "$@")")
  mkdir -p "$(dirname "$log")"
}

add_broken() {
  local id=$1 log=$2 message=$3
  add_job "$id" "$log" "" echo "FAIL $message"
}

# Unit testbenches: every tb*.f of every dv/unit/<unit>/
for unit_dir in dv/unit/*/; do
  unit=$(basename "$unit_dir")
  top=tb_$unit
  lists=("$unit_dir"tb*.f)
  if [[ ! -f ${lists[0]} ]]; then
    add_broken "$unit" "$build/$unit/missing.log" "no file list in $unit_dir"
    continue
  fi
  read_c_files "$unit_dir/c_files"

  seeds=()
  if [[ -f $unit_dir/seeds ]]; then
    mapfile -t seeds < <(grep -E '^[0-9]+' "$unit_dir/seeds")
  fi

  for list in "${lists[@]}"; do
    variant=$(basename "$list" .f)
    name=$unit
    [[ $variant != tb ]] && name=$unit/${variant#tb_}
    dir=$build/$name

    if [[ ${#seeds[@]} -eq 0 ]]; then
      add_broken "$name:sim" "$dir/seeds.log" "no seeds in $unit_dir"
      continue
    fi

    for seed in "${seeds[@]}"; do
      add_job "$name:sim:$seed" "$dir/sim_$seed.log" "" \
        "$sim_run" "$dir/sim_$seed" "$top" "$seed" "$list" "${c_files[@]}"
    done
    add_job "$name:verilator:${seeds[0]}" "$dir/verilator.log" "" \
      scripts/verilator_run.sh "$dir/verilator" "$top" "${seeds[0]}" "$list" "${c_files[@]}" -- \
      "${coverage_build[@]}" "$(coverage_file "$name")"
  done
done

# Top-level tests: name, seed and parameter overrides a line
top_present=0
missing=()
for needed in dv/top/tb.f dv/top/tests.txt dv/top/verilator_tests.txt; do
  if [[ -f $needed ]]; then
    top_present=1
  else
    missing+=("$needed")
  fi
done
if [[ $top_present -eq 1 && ${#missing[@]} -gt 0 ]]; then
  add_broken top "$build/top/missing.log" "top-level testbench incomplete, missing ${missing[*]}"
elif [[ $top_present -eq 1 ]]; then
  read_c_files dv/top/c_files

  # The test-plan cover points go into both simulators until tb.f lists them itself
  cover_list=()
  if ! grep -q 'dv/coverage/cover.f' dv/top/tb.f; then
    cover_list=(-f dv/coverage/cover.f)
  fi

  while read -r test seed overrides; do
    [[ -z $test || $test == \#* ]] && continue
    dir=$build/top/$test
    # shellcheck disable=SC2086
    add_job "top/$test:sim:$seed" "$dir/sim_$seed.log" "" \
      "$sim_run" "$dir/sim_$seed" tb_top "$seed" dv/top/tb.f "${c_files[@]}" -- \
      "${cover_list[@]}" +TEST="$test" $overrides
  done <dv/top/tests.txt

  # One Verilator build serves every listed test, so only plusargs may follow a test
  top_build=${#job_ids[@]}
  add_job "" "$build/top/verilator.log" "" env BUILD_THREADS="$(nproc)" \
    scripts/verilator_run.sh --build-only "$build/top/verilator" tb_top 1 dv/top/tb.f "${c_files[@]}" \
    -- --x-initial unique "${coverage_build[@]}" "${cover_list[@]}"
  while read -r test seed overrides; do
    [[ -z $test || $test == \#* ]] && continue
    id=top/$test:verilator:$seed
    log=$build/top/$test/verilator_$seed.log
    plusargs=()
    read -ra plusargs <<<"$overrides"
    if [[ " $overrides" == *" -"* ]]; then
      add_broken "$id" "$log" "dv/top/verilator_tests.txt takes plusargs only ($overrides)"
    else
      add_job "$id" "$log" "$top_build" \
        "$build/top/verilator/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +SEED="$seed" +TEST="$test" \
        "${plusargs[@]}" "$(coverage_file "top/$test:$seed")"
    fi
  done <dv/top/verilator_tests.txt
fi

# Job runner
status_dir=$build/status
rm -rf "$status_dir"
mkdir -p "$status_dir"

run_job() {
  local index=$1 log=${job_logs[$1]} needs=${job_needs[$1]} start status ok child= limit=$timeout_s
  [[ -z ${job_ids[$1]} ]] && limit=$build_timeout_s
  trap 'kill $child 2>/dev/null' TERM

  if [[ -n $needs ]]; then
    while [[ ! -f $status_dir/$needs ]]; do sleep 2; done
    read -r ok _ <"$status_dir/$needs"
  fi
  start=$SECONDS
  if [[ -n $needs && $ok != 0 ]]; then
    echo "FAIL no build, see ${job_logs[$needs]#"$root"/}" >"$log"
    status=1
  else
    # With exec, the child is timeout itself, which passes a TERM on to the job's process group
    eval "exec timeout $limit ${job_commands[$index]}" >"$log" 2>&1 &
    child=$!
    wait "$child"
    status=$?
    [[ $status -eq 124 ]] && echo "FAIL timeout after $limit s" >>"$log"
  fi

  # A build passes on its exit status alone
  if [[ -n ${job_ids[$index]} ]]; then
    judge $status "$log"
    status=$?
  fi
  echo "$status $((SECONDS - start))" >"$status_dir/$index.tmp"
  mv "$status_dir/$index.tmp" "$status_dir/$index"
}

next_report=0
flush_results() {
  local ok seconds
  while [[ $next_report -lt ${#job_ids[@]} && -f $status_dir/$next_report ]]; do
    if [[ -n ${job_ids[$next_report]} ]]; then
      read -r ok seconds <"$status_dir/$next_report"
      report "${job_ids[$next_report]}" "$ok" "${job_logs[$next_report]}" "$seconds"
    fi
    next_report=$((next_report + 1))
  done
}

trap 'kill $(jobs -p) 2>/dev/null; exit 130' INT TERM

# The top-level build goes first because its tests wait on it
launch_order=("${!job_ids[@]}")
if [[ -n ${top_build:-} ]]; then
  launch_order=("$top_build" "${launch_order[@]:0:top_build}" "${launch_order[@]:top_build+1}")
fi
for index in "${launch_order[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $max_jobs ]]; do
    wait -n
    flush_results
  done
  run_job "$index" &
done
while [[ -n $(jobs -rp) ]]; do
  wait -n
  flush_results
done

# A job that died before writing its status counts as failed
for index in "${!job_ids[@]}"; do
  [[ -f $status_dir/$index ]] || echo "1 0" >"$status_dir/$index"
done
flush_results

[[ $known -gt 0 ]] && echo "$known known-failing (dv/known_failures.txt)"
echo "$passed passed, $failed failed"
echo "make test of $(date -u '+%F %T') UTC, $passed passed, $failed failed" >"$coverage_dir/finished"
[[ $failed -eq 0 ]]
