# Protocol models, checked with rumur

MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_CC ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# The message-level model runs at four sizes, because the full model does not
# finish within five minutes. The request run keeps reads, partial writes and
# the attacker over one tree level, one walk slot and one page. The tree run
# keeps two tree levels and two walk slots, with full writes only, no
# attacker and no dirty victims for update walks' inserts. The replay run
# adds node replay to it with one walk slot. The age run keeps one tree
# level, one walk slot, dirty victims and full writes over two pages with no
# attacker, so that the oldest request lets no other walk ahead. The split
# tree puts each page under its own level-1 node and is used only for a
# counterexample.
MODEL_REQUEST := -e 's/^  TREE_LEVELS: 2;/  TREE_LEVELS: 1;/' \
                 -e 's/^  WALK_SLOTS: 2;/  WALK_SLOTS: 1;/' \
                 -e 's/^  LINE_COUNT: 3;/  LINE_COUNT: 2;/' \
                 -e 's/^  PAGE_COUNT: 2;/  PAGE_COUNT: 1;/'
MODEL_WRITES := -e 's/^  READS: true;/  READS: false;/' \
                -e 's/^  PARTIAL_WRITES: true;/  PARTIAL_WRITES: false;/' \
                -e 's/^  ATTACK_LINES: true;/  ATTACK_LINES: false;/'
MODEL_NO_VICTIM := -e 's/^  DIRTY_VICTIM: true;/  DIRTY_VICTIM: false;/'
MODEL_QUIET := $(MODEL_WRITES) -e 's/^  ATTACK_BUDGET: 1;/  ATTACK_BUDGET: 0;/'
MODEL_TREE := $(MODEL_QUIET) $(MODEL_NO_VICTIM)
MODEL_REPLAY := $(MODEL_WRITES) $(MODEL_NO_VICTIM) -e 's/^  WALK_SLOTS: 2;/  WALK_SLOTS: 1;/'
MODEL_AGE := $(MODEL_QUIET) \
             -e 's/^  TREE_LEVELS: 2;/  TREE_LEVELS: 1;/' \
             -e 's/^  WALK_SLOTS: 2;/  WALK_SLOTS: 1;/'
MODEL_SPLIT := -e 's/^  LEVEL1_COUNT: 1;/  LEVEL1_COUNT: 2;/'

MODEL_RUNS := bm_protocol_request bm_protocol_tree bm_protocol_replay bm_protocol_age \
              bm_pipeline

# A cycle of the pipeline model may leave the state unchanged, so it is checked
# for stuttering. The protocol models are checked for states with no rule left,
# and for their liveness properties, which rumur checks in every run.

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

$(MODEL_BUILD)/bm_protocol_request.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_REQUEST) $< > $@
	grep -q '^  TREE_LEVELS: 1;' $@
	grep -q '^  PAGE_COUNT: 1;' $@

$(MODEL_BUILD)/bm_protocol_tree.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_TREE) $< > $@
	grep -q '^  ATTACK_BUDGET: 0;' $@
	grep -q '^  DIRTY_VICTIM: false;' $@

$(MODEL_BUILD)/bm_protocol_replay.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_REPLAY) $< > $@
	grep -q '^  ATTACK_LINES: false;' $@
	grep -q '^  DIRTY_VICTIM: false;' $@
	grep -q '^  WALK_SLOTS: 1;' $@

$(MODEL_BUILD)/bm_protocol_age.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_AGE) $< > $@
	grep -q '^  WALK_SLOTS: 1;' $@

$(MODEL_BUILD)/bm_protocol_split.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_TREE) $(MODEL_SPLIT) $< > $@
	grep -q '^  LEVEL1_COUNT: 2;' $@

$(MODEL_BUILD)/bm_pipeline.m: $(MODEL_DIR)/bm_pipeline.m | $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD):
	mkdir -p $@

# Each item names the run at whose size the switch, turned off, must give a
# counterexample, and further switches to turn off with it after a +. Node
# writes of two walks meet only under two level-1 nodes. The pin of the
# oldest request also guards the patched node, so PIN_PATCHED_NODE fails only
# without the age order. HIGHEST_FIRST, INSERT_AFTER_B and AGE_ORDER give
# none at any size run so far. INHERIT_AGE is checked with deadlock detection
# off, so that the liveness property has to find the hang.
MODEL_SWITCHES := bm_protocol_request:HOLD_ISSUED_READS \
                  bm_protocol_request:RELEASE_ON_CHECK_INPUTS \
                  bm_protocol_request:SKIP_FAILED_LINES \
                  bm_protocol_request:REDO_HELD_MERGE \
                  bm_protocol_tree:LOCK_WALKED_ENTRY bm_protocol_tree:CLAIM_PATH \
                  bm_protocol_tree:PROBE_AFTER_CLAIM bm_protocol_tree:PIN_PATCHED_NODE+AGE_ORDER \
                  bm_protocol_tree:WAIT_OUTSTANDING \
                  bm_protocol_split:UNIQUE_WRITE_IDS \
                  bm_protocol_age:INHERIT_AGE \
                  bm_pipeline:TAG_BYPASS \
                  bm_pipeline:STAGE_COMPARE bm_pipeline:TAKE_BACK_RECHECK

.PHONY: model-counterexamples
model-counterexamples: $(addprefix model-without-,$(subst :,-no-,$(MODEL_SWITCHES)))

# One target per switch, so that make -j2 runs two of them at once
model-without-%: $(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_RUNS) bm_protocol_split))
	@set -e; item=$*; run=$${item%%-no-*}; switch=$${item##*-no-}; \
	out=$(MODEL_BUILD)/$${run}_no_$$switch; \
	case $$run:$$switch in bm_pipeline:*) deadlock=stuttering ;; *:INHERIT_AGE) deadlock=off ;; \
	  *) deadlock=stuck ;; esac; \
	cp $(MODEL_BUILD)/$$run.m $$out.m; \
	for name in $$(echo $$switch | tr + ' '); do \
	  sed -i "s/^  $$name: true;/  $$name: false;/" $$out.m; \
	  grep -q "^  $$name: false;" $$out.m; \
	done; \
	rumur --threads $(MODEL_THREADS) --deadlock-detection $$deadlock --output $$out.c $$out.m; \
	$(MODEL_CC) -O2 -mcx16 -o $$out $$out.c -lpthread; \
	timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || true; \
	if grep -q 'error(s) found' $$out.log && grep -q 'error trace for' $$out.log; then \
	  echo "$$run without $$switch: $$(grep -m1 -A2 'error trace for' $$out.log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	  grep 'states, .* rules fired' $$out.log || true; \
	elif grep -q 'error(s) found' $$out.log && grep -q 'liveness property .* violated' $$out.log; then \
	  echo "$$run without $$switch: $$(grep -m1 'liveness property .* violated' $$out.log | sed 's/^[[:space:]]*//')"; \
	  grep 'states, .* rules fired' $$out.log || true; \
	else \
	  echo "$$run without $$switch: no counterexample"; exit 1; \
	fi
