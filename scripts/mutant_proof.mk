# Equivalence proof of one surviving mutant row, outside CI (make mutant-proof ID=M018)
# PARAMS overrides parameters of the unit top for the proof (PARAMS=CACHE_KB=4).

.PHONY: mutant-proof

mutant-proof:
	@test -n "$(ID)" || { echo "mutant-proof: name the row with ID=<id>"; exit 1; }
	@PROOF_PARAMS="$(PARAMS)" python3 scripts/mutant_proof.py $(ID)
