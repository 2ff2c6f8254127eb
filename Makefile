# Blida-MEE build, lint and test entry points

include tools/tools.mk
include model/model.mk
include scripts/mutant_proof.mk

BUILD := build

RTL_LISTS := $(if $(wildcard rtl/bm_top.f),rtl/bm_top.f,$(wildcard rtl/bm_*.f))
LINT_WAIVERS := $(wildcard rtl/bm_lint_waivers.vlt)
SYNTH_UNITS := bm_pad_engine bm_mac_engine

.PHONY: all lint test elab coverage synth-units synth formal mutants clean pnr gate

all: lint test elab

lint:
	@test -n "$(RTL_LISTS)" || { echo "lint: no file list in rtl/"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for list in $(RTL_LISTS); do \
	  top=$$(basename $$list .f); \
	  if verilator --lint-only -Wall $(LINT_WAIVERS) -f $$list --top-module $$top \
	      -Mdir $(BUILD)/lint/$$top > $(BUILD)/lint/$$top.verilator.log 2>&1; then \
	    echo "PASS   verilator $$top"; \
	  else \
	    grep -E '^%(Warning|Error)' $(BUILD)/lint/$$top.verilator.log; \
	    echo "FAIL   verilator $$top"; status=1; \
	  fi; \
	  if slang -q -f $$list --top $$top > $(BUILD)/lint/$$top.slang.log 2>&1 && \
	      ! grep -q 'warning:' $(BUILD)/lint/$$top.slang.log; then \
	    echo "PASS   slang $$top"; \
	  else \
	    cat $(BUILD)/lint/$$top.slang.log; \
	    echo "FAIL   slang $$top"; status=1; \
	  fi; \
	done; \
	exit $$status

test:
	@SIM_RUN=$(SIM_RUN) scripts/run_tests.sh

elab:
	@test -n "$(RTL_LISTS)" || { echo "elab: no file list in rtl/"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for list in $(RTL_LISTS); do \
	  top=$$(basename $$list .f); \
	  if $(ELAB_RUN) $$top $$list > $(BUILD)/elab/$$top.log 2>&1; then \
	    echo "PASS   elab $$top"; \
	  else \
	    cat $(BUILD)/elab/$$top.log; \
	    echo "FAIL   elab $$top"; status=1; \
	  fi; \
	done; \
	exit $$status

synth-units:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  if [ -f rtl/$$unit.f ]; then \
	    $(SYNTH_RUN) $$unit rtl/$$unit.f $(BUILD)/synth-units || status=1; \
	  else \
	    echo "$$unit: no rtl/$$unit.f"; status=1; \
	  fi; \
	done; \
	exit $$status

synth:
	@test -f rtl/bm_top.f || { echo "synth: rtl/bm_top.f is missing"; exit 1; }
	$(SYNTH_RUN) bm_top rtl/bm_top.f $(BUILD)/synth

# Proof runs of make formal as job:task, longest first, two at a time
FORMAL_RUNS := bm_req_tracker_full:answered bm_req_tracker_full:bmc \
  bm_req_tracker_full:progress_short \
  bm_req_tracker_full:order_bmc bm_meta_merge:prove bm_meta_mshr:prove \
  bm_req_tracker:order bm_meta_merge:cover bm_meta_mshr:cover bm_req_tracker:prove
FORMAL_JOBS ?= 2

formal:
	@mkdir -p $(BUILD)/formal
	@echo $(FORMAL_RUNS) | tr ' ' '\n' | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  job=$${1%%:*}; task=$${1##*:}; log=$(BUILD)/formal/$${job}_$$task.log; \
	  if (cd formal && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$$job $$job.sby $$task) \
	      > $$log 2>&1; then \
	    grep -E "DONE \(" $$log; \
	  else \
	    tail -n 20 $$log; \
	    echo "FAIL   formal $$job $$task"; exit 1; \
	  fi' sh {}

mutants:
	@SIM_RUN=$(SIM_RUN) scripts/mutant_ci.sh

coverage:
	@scripts/coverage.sh

clean:
	rm -rf $(BUILD)

# Layout, outside CI: every unit of the default build alone, from syn/config.mk and syn/bm.sdc,
# after the border check of the port budgets in syn/bm.sdc.
# PNR_JOBS units run at once with PNR_CORES threads each, and PNR_PARAMS_<unit> gives a unit
# parameters of its own (make pnr PNR_PARAMS_bm_req_tracker=NUM_READ_TRACKERS=8).
PNR_UNITS := bm_req_tracker bm_mac_engine bm_meta_cache bm_tree_engine bm_pad_engine bm_reenc_seq \
  bm_ctr_mgr bm_mem_port bm_ctrl bm_mac_share bm_pad_share bm_top_glue
PNR_JOBS ?= 1
PNR_CORES ?= 2
export PNR_CORES

# The tracker is laid out at 8 read trackers, because the flat equivalence proof of the full
# 32-tracker netlist gives no answer.
PNR_PARAMS_bm_req_tracker ?= NUM_READ_TRACKERS=8

.PHONY: $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@mkdir -p $(BUILD)/pnr
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) -O $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	python3 syn/pnr_check.py --all-units $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(BUILD)/pnr
	@status=0; \
	python3 syn/budget_check.py > $(BUILD)/pnr/budget_$*.txt || { cat $(BUILD)/pnr/budget_$*.txt; status=1; }; \
	$(PNR_RUN) $* $(BUILD)/pnr/$* $(PNR_PARAMS_$*) || status=1; \
	$(EQUIV_RUN) $* $(BUILD)/pnr/$* $(PNR_PARAMS_$*) || status=1; \
	exit $$status

# Synthesized default build in the simulator, outside CI
gate:
	$(GATE_RUN) $(BUILD)/gate smoke 1
