# Simulator, synthesis and equivalence bindings for the Makefile

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Simulator: tools/sim_run.sh BUILD_DIR TOP SEED FILE_LIST [C_FILES..] [-- ARGS..]
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Design rule check on the whole design: tools/elab.sh TOP FILE_LIST LOG
ELAB_RUN := $(TOOLS_DIR)/elab.sh

# Synthesis of one unit at the slow corner: tools/synth.sh TOP FILE_LIST OUT_DIR
SYNTH_RUN := $(TOOLS_DIR)/synth.sh

# Synthesis and layout of one unit: tools/pnr.sh UNIT OUT_DIR [PARAM=VALUE..]
PNR_RUN := $(TOOLS_DIR)/pnr.sh

# Routed netlist against the RTL: tools/eqcheck.sh UNIT UNIT_DIR [PARAM=VALUE..]
EQUIV_RUN := $(TOOLS_DIR)/eqcheck.sh

# Synthesized default build in the simulator: tools/gate.sh OUT_DIR [TEST] [SEED]
GATE_RUN := $(TOOLS_DIR)/gate.sh

SIM_VERSION = poppy --version
SYNTH_VERSION = gatesyn --version

# Top parameters given on the make command line go to synthesis (make synth META_CACHE_KB=64)
SYNTH_PARAMS ?= $(foreach name,META_CACHE_KB NUM_READ_TRACKERS,$(if $(value $(name)),$(name)=$(value $(name))))
export SYNTH_PARAMS
