#!/usr/bin/env bash
# Runs the mutant rows of the units in dv/mutants/units_in_ci.txt; a survivor must be waived
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
units_file=$root/dv/mutants/units_in_ci.txt
cd "$root"

for needed in "$table" "$units_file"; do
  if [[ ! -f $needed ]]; then
    echo "mutants: ${needed#"$root"/} is missing"
    exit 1
  fi
done

mapfile -t units < <(grep -v '^\s*\(#\|$\)' "$units_file" | awk '{print $1}')

killed=0
survived=0
waived=0
broken=0
rows=0
while IFS=$'\t' read -r id unit _ _ _ _ _ _ waiver; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ " ${units[*]} " == *" $unit "* ]] || continue
  rows=$((rows + 1))
  scripts/mutant_run.sh "$id"
  case $? in
    0) killed=$((killed + 1)) ;;
    1)
      if [[ -n ${waiver:-} ]]; then
        echo "$id: waived ($waiver)"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
done <"$table"

echo "mutants: $rows rows, $killed killed, $waived waived, $survived survived, $broken no build or line gone"
[[ $survived -eq 0 && $broken -eq 0 ]]
