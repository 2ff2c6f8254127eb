# Protocol models, checked with rumur

MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_CC ?= cc
MODEL_TIMEOUT ?= 900

# The one-page run trades the second page for a third upstream request.
MODEL_ONE_PAGE := -e 's/^  LINE_COUNT: 3;/  LINE_COUNT: 2;/' \
                  -e 's/^  PAGE_COUNT: 2;/  PAGE_COUNT: 1;/' \
                  -e 's/^  REQUEST_BUDGET: 2;/  REQUEST_BUDGET: 3;/'

MODEL_RUNS := bm_protocol bm_protocol_one_page bm_pipeline

# A cycle of the pipeline model may leave the state unchanged, so it is checked
# for stuttering. The protocol models are checked for states with no rule left.

.PHONY: model
model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .m,$(MODEL_RUNS)))
	@set -e; for run in $(MODEL_RUNS); do \
	  echo "model $$run"; \
	  case $$run in bm_pipeline) deadlock=stuttering ;; *) deadlock=stuck ;; esac; \
	  rumur --deadlock-detection $$deadlock --output $(MODEL_BUILD)/$$run.c $(MODEL_BUILD)/$$run.m; \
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

$(MODEL_BUILD)/bm_protocol_one_page.m: $(MODEL_DIR)/bm_protocol.m | $(MODEL_BUILD)
	sed $(MODEL_ONE_PAGE) $< > $@
	grep -q '^  REQUEST_BUDGET: 3;' $@

$(MODEL_BUILD)/bm_pipeline.m: $(MODEL_DIR)/bm_pipeline.m | $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD):
	mkdir -p $@

# Each hazard switch turned off must make its model fail.
MODEL_SWITCHES := bm_protocol:HOLD_ISSUED_READS bm_protocol:RELEASE_ON_CHECK_INPUTS \
                  bm_protocol:SKIP_FAILED_LINES bm_protocol:PIN_WALK_PARENT \
                  bm_protocol:LOCK_WALKED_ENTRY bm_protocol:REDO_HELD_MERGE \
                  bm_pipeline:TAG_BYPASS \
                  bm_pipeline:STAGE_COMPARE bm_pipeline:TAKE_BACK_RECHECK

.PHONY: model-counterexamples
model-counterexamples: | $(MODEL_BUILD)
	@set -e; for item in $(MODEL_SWITCHES); do \
	  run=$${item%%:*}; switch=$${item##*:}; out=$(MODEL_BUILD)/$${run}_no_$$switch; \
	  case $$run in bm_pipeline) deadlock=stuttering ;; *) deadlock=stuck ;; esac; \
	  sed "s/^  $$switch: true;/  $$switch: false;/" $(MODEL_DIR)/$$run.m > $$out.m; \
	  grep -q "^  $$switch: false;" $$out.m; \
	  rumur --deadlock-detection $$deadlock --output $$out.c $$out.m; \
	  $(MODEL_CC) -O2 -mcx16 -o $$out $$out.c -lpthread; \
	  timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || true; \
	  if grep -q 'error(s) found' $$out.log; then \
	    echo "$$run without $$switch: $$(grep -m1 -A2 'error trace for' $$out.log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	  else \
	    echo "$$run without $$switch: no counterexample"; exit 1; \
	  fi; \
	done
