#!/usr/bin/env bash
# Runs the mutant rows of the units in dv/mutants/units_in_ci.txt in parallel; a survivor must be waived
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
units_file=$root/dv/mutants/units_in_ci.txt
results=$root/build/mutants/ci
max_jobs=${JOBS:-$(nproc)}
[[ $max_jobs -ge 1 ]] 2>/dev/null || max_jobs=1
cd "$root"

for needed in "$table" "$units_file"; do
  if [[ ! -f $needed ]]; then
    echo "mutants: ${needed#"$root"/} is missing"
    exit 1
  fi
done

mapfile -t units < <(grep -v '^\s*\(#\|$\)' "$units_file" | awk '{print $1}')

ids=()
waivers=()
while IFS=$'\t' read -r id unit _ _ _ _ _ _ waiver; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ " ${units[*]} " == *" $unit "* ]] || continue
  ids+=("$id")
  waivers+=("${waiver:-}")
done <"$table"

rm -rf "$results"
mkdir -p "$results"

killed=0
survived=0
waived=0
proved=0
timed_out=0
broken=0

# Rows are printed in table order as soon as every row above them has finished
declare -A index_of
statuses=()
next_report=0
flush_results() {
  local id
  while [[ $next_report -lt ${#ids[@]} && -n ${statuses[$next_report]:-} ]]; do
    id=${ids[$next_report]}
    cat "$results/$id.log"
    case ${statuses[$next_report]} in
      0) killed=$((killed + 1)) ;;
      1)
        if [[ ${waivers[$next_report]} == proved* ]]; then
          echo "$id: ${waivers[$next_report]}"
          proved=$((proved + 1))
        elif [[ -n ${waivers[$next_report]} ]]; then
          echo "$id: waived (${waivers[$next_report]})"
          waived=$((waived + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      4) timed_out=$((timed_out + 1)) ;;
      *) broken=$((broken + 1)) ;;
    esac
    next_report=$((next_report + 1))
  done
}

reap_one() {
  local pid status
  wait -n -p pid
  status=$?
  [[ -n ${pid:-} ]] || return 1
  statuses[${index_of[$pid]}]=$status
  flush_results
}

trap 'kill $(jobs -p) 2>/dev/null; exit 130' INT TERM

for index in "${!ids[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $max_jobs ]]; do
    reap_one
  done
  scripts/mutant_run.sh "${ids[$index]}" >"$results/${ids[$index]}.log" 2>&1 &
  index_of[$!]=$index
done
while [[ $next_report -lt ${#ids[@]} ]]; do
  reap_one || break
done

# A row whose status was lost counts as broken
for index in "${!ids[@]}"; do
  [[ -n ${statuses[$index]:-} ]] || statuses[$index]=2
done
flush_results

echo "mutants: ${#ids[@]} rows, $killed killed, $proved proved equivalent, $waived waived," \
  "$survived survived, $timed_out timed out, $broken no build or line gone"
[[ $survived -eq 0 && $timed_out -eq 0 && $broken -eq 0 && $waived -le 2 ]]
