# ASAP7 slow-corner libraries for synthesis and the equivalence check, sourced with ROOT set

platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
nldm=$platform/lib/NLDM

# Standard cells first, since the first library sets the time unit, then the macros
slow_libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  slow_libs+=("$nldm/asap7sc7p5t_$group")
done
for model in "$ROOT"/dv/macros/fake*.sv; do
  slow_libs+=("$nldm/$(basename "$model" .sv).lib")
done

lib_args=()
for lib in "${slow_libs[@]}"; do
  lib_args+=(--lib "$lib")
done

dont_use_args=()
for pattern in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do
  dont_use_args+=(--dont-use "$pattern")
done
