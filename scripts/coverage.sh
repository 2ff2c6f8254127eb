#!/usr/bin/env bash
# Merges the Verilator coverage data of the last make test and checks it against the targets
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
data_dir=$root/build/test/coverage
out=$root/build/coverage
exclusions=dv/coverage/exclusions.txt
minimum=${COVERAGE_MIN:-90}
cd "$root"

fail() {
  echo "FAIL   coverage: $*"
  exit 1
}

# Fresh data from every Verilator run of the last make test
[[ -f $data_dir/expected ]] || fail "no coverage data, run make test first"
[[ -f $data_dir/finished ]] || fail "the last make test did not finish"
[[ -f $exclusions ]] || fail "$exclusions is missing"

# A top-level Verilator run that stops on a listed known failure writes no data. It is named and
# left out, and any other run without data fails the step.
known_list=dv/known_failures.txt
is_known_run() {
  local pattern
  [[ -f $known_list ]] || return 1
  while read -r pattern _; do
    [[ -z $pattern || $pattern == \#* ]] && continue
    # shellcheck disable=SC2053
    [[ $1 == $pattern ]] && return 0
  done <"$known_list"
  return 1
}

files=()
missing=()
while read -r data; do
  [[ -z $data ]] && continue
  if [[ -s $data && ! $data -ot $data_dir/expected ]]; then
    files+=("$data")
  else
    run=$(basename "$data" .dat)
    id="top/${run#top_}"
    id="${id%:*}:verilator:${run##*:}"
    if [[ $run == top_* ]] && is_known_run "$id"; then
      echo "coverage: no data from ${data#"$root"/}, a listed known failure ($id), left out"
    else
      missing+=("${data#"$root"/}")
    fi
  fi
done <"$data_dir/expected"
[[ ${#missing[@]} -eq 0 ]] || fail "no data from ${missing[*]}"
[[ ${#files[@]} -gt 0 ]] || fail "the last make test ran nothing in Verilator"

# Sources edited after the test started make the data stale
changed=$(find rtl dv scripts/run_tests.sh scripts/verilator_run.sh -type f \
  -newer "$data_dir/expected" ! -path "$exclusions" -print -quit)
[[ -z $changed ]] || fail "data is stale, $changed changed after the last make test"

rm -rf "$out"
mkdir -p "$out"
verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1 ||
  fail "merge failed, see build/coverage/merge.log"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1 ||
  fail "lcov export failed, see build/coverage/merge.log"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >>"$out/merge.log" 2>&1 || fail "annotation failed, see build/coverage/merge.log"

echo "coverage of ${#files[@]} Verilator runs from $(cat "$data_dir/finished")"
python3 scripts/coverage_report.py --info "$out/merged.info" --data "$out/merged.dat" \
  --exclusions "$exclusions" --min "$minimum" --details "$out/uncovered.txt" |
  tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
