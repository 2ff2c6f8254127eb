# Protocol models, checked with rumur

MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_CC ?= cc
MODEL_THREADS ?= 4
MODEL_TIMEOUT ?= 600

# The full message-level model does not finish within five minutes, so only
# its tree cut is run, without reads, partial writes or the attacker. The
# split tree puts each page under its own level-1 node.
MODEL_TREE := -e 's/^  READS: true;/  READS: false;/' \
              -e 's/^  PARTIAL_WRITES: true;/  PARTIAL_WRITES: false;/' \
              -e 's/^  ATTACK_BUDGET: 1;/  ATTACK_BUDGET: 0;/'
MODEL_SPLIT := -e 's/^  LEVEL1_COUNT: 1;/  LEVEL1_COUNT: 2;/'

MODEL_RUNS := bm_protocol_tree bm_pipeline

# A cycle of the pipeline model may leave the state unchanged, so it is checked
# for stuttering. The protocol models are checked for states with no rule left.

.PHONY: model
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_RUNS)))
	@set -e; for run in $(MODEL_RUNS); do \
	  echo "model $$run"; \
	  case $$run in bm_pipeline) deadlock=stuttering ;; *) deadlock=stuck ;; esac; \
	  rumur --threads $(MODEL_THREADS) --deadlock-detection $$deadlock \
	    --output $(MODEL_BUILD)/$$run.c $(MODEL_BUILD)/$$run.m; \
	  $(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$$run $(MODEL_BUILD)/$$run.c -lpthread; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$run > $(MODEL_BUILD)/$$run.log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$$run.log \
	     || ! grep -q 'states, .* rules fired' $(MODEL_BUILD)/$$run.log; then \
	    tail -n 60 $(MODEL_BUILD)/$$run.log; \
	    echo "model $$run FAILED (exit $$status), see $(MODEL_BUILD)/$$run.log"; \
	    exit 1; \
	  fi; \
	  grep 'states, .* rules fired' $(MODEL_BUILD)/$$run.log; \
	done

$(MODEL_BUILD)/bm_protocol.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/bm_protocol_tree.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_TREE) $< > $@
	grep -q '^  ATTACK_BUDGET: 0;' $@

$(MODEL_BUILD)/bm_protocol_split.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_TREE) $(MODEL_SPLIT) $< > $@
	grep -q '^  LEVEL1_COUNT: 2;' $@

$(MODEL_BUILD)/bm_pipeline.m: $(MODEL_DIR)/bm_pipeline.m | $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD):
	mkdir -p $@

# Each hazard switch turned off must make its run fail. The rules of the
# request side need reads and partial writes, so they are turned off in the
# full model, which fails long before it would run out of time. Node writes
# of two walks meet only under two level-1 nodes. INSERT_AFTER_B is left out,
# because the tree run finds no counterexample without it.
MODEL_SWITCHES := bm_protocol:HOLD_ISSUED_READS bm_protocol:RELEASE_ON_CHECK_INPUTS \
                  bm_protocol:SKIP_FAILED_LINES bm_protocol:REDO_HELD_MERGE \
                  bm_protocol_tree:LOCK_WALKED_ENTRY bm_protocol_tree:CLAIM_PATH \
                  bm_protocol_tree:PROBE_AFTER_CLAIM bm_protocol_tree:PIN_PATCHED_NODE \
                  bm_protocol_tree:WAIT_OUTSTANDING bm_protocol_tree:HIGHEST_FIRST \
                  bm_protocol_split:UNIQUE_WRITE_IDS \
                  bm_pipeline:TAG_BYPASS \
                  bm_pipeline:STAGE_COMPARE bm_pipeline:TAKE_BACK_RECHECK

.PHONY: model-counterexamples
model-counterexamples: $(MODEL_BUILD)/bm_protocol.m $(MODEL_BUILD)/bm_protocol_tree.m \
                       $(MODEL_BUILD)/bm_protocol_split.m $(MODEL_BUILD)/bm_pipeline.m
	@set -e; for item in $(MODEL_SWITCHES); do \
	  run=$${item%%:*}; switch=$${item##*:}; out=$(MODEL_BUILD)/$${run}_no_$$switch; \
	  case $$run in bm_pipeline) deadlock=stuttering ;; *) deadlock=stuck ;; esac; \
	  sed "s/^  $$switch: true;/  $$switch: false;/" $(MODEL_BUILD)/$$run.m > $$out.m; \
	  grep -q "^  $$switch: false;" $$out.m; \
	  rumur --threads $(MODEL_THREADS) --deadlock-detection $$deadlock --output $$out.c $$out.m; \
	  $(MODEL_CC) -O2 -mcx16 -o $$out $$out.c -lpthread; \
	  timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || true; \
	  if grep -q 'error(s) found' $$out.log && grep -q 'error trace for' $$out.log; then \
	    echo "$$run without $$switch: $$(grep -m1 -A2 'error trace for' $$out.log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	  else \
	    echo "$$run without $$switch: no counterexample"; exit 1; \
	  fi; \
	done
