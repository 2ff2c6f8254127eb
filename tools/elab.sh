#!/usr/bin/env bash
# Chip rules on the elaborated design: elab.sh TOP FILE_LIST
set -euo pipefail

top=$1
file_list=$2
root=$(cd "$(dirname "$0")/.." && pwd)

# Macro and cell models are trusted declarations, and the clock gate is the only latch allowed
trusted=()
for model in "$root"/dv/macros/*.sv; do
  trusted+=(--ours "$model")
done

gate=()
if grep -q 'bm_clock_gate\.sv' "$file_list"; then
  gate=(--blackbox bm_clock_gate)
fi

exec gatesyn lint --top "$top" --rules chip --no-latches "${gate[@]}" "${trusted[@]}" -f "$file_list"
