# Tool commands and options

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Programs
VERILATOR ?= verilator
SLANG     ?= slang
GATESYN   ?= gatesyn
POPPY     ?= poppy
EQCHECK   ?= eqcheck
LAYPNR    ?= laypnr
PYTHON    ?= python3
SBY       ?= sby
EQY       ?= eqy

# Programs that the CI steps need, and those of synthesis
TOOLS_CI    = $(VERILATOR) verilator_coverage $(SLANG) $(GATESYN) $(POPPY) $(PYTHON) $(SBY) $(EQY) yosys
TOOLS_SYNTH = $(GATESYN) $(PYTHON)

# Lint
VERILATOR_LINT_FLAGS = --lint-only -Wall --Mdir $(LINT_DIR)/verilator
SLANG_LINT_FLAGS     = -Wextra -Wpedantic -Werror --error-limit 0

LINT_VERILATOR_CMD = $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(TOP) \
  $(LINT_WAIVERS) -F $(DESIGN_LIST) -F $(MACRO_LIST)
LINT_SLANG_CMD = $(SLANG) $(SLANG_LINT_FLAGS) --top $(TOP) \
  -f $(SLANG_WAIVERS) -F $(DESIGN_LIST) -F $(MACRO_LIST)

# Elaboration check: chip rules, no latches, macros kept as black boxes
# declared by their own models, which are trusted and not judged
ELAB_FLAGS = lint --rules chip --no-latches --portable --threads $(JOBS)
ELAB_BOXES = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))
ELAB_CMD = $(GATESYN) --run-record $(ELAB_DIR)/record.json $(ELAB_FLAGS) \
  --top $(TOP) $(ELAB_BOXES) -F $(DESIGN_LIST)
ELAB_CHECK_CMD = $(PYTHON) $(TOOLS_DIR)/run_record.py --step elab \
  $(ELAB_DIR)/record.json $(ELAB_DIR)/elab.log

# Warning codes of the elaboration check that are accepted, each with its reason
ELAB_ALLOWED_CODES =

# Synthesis
SYNTH_SCRIPT = $(TOOLS_DIR)/synth.tcl
SYNTH_CMD = $(GATESYN) --run-record $(SYNTH_RUN_DIR)/record.json $(SYNTH_SCRIPT)
SYNTH_CHECK_CMD = $(PYTHON) $(TOOLS_DIR)/run_record.py --step synthesis \
  $(SYNTH_RUN_DIR)/record.json $(SYNTH_RUN_DIR)/synth.log
SYNTH_SUMMARY_CMD = $(PYTHON) $(TOOLS_DIR)/synth_summary.py

# Simulation, for the testbench makefiles: sources, tops and seeds follow
SIM_RUN      = $(POPPY) sim
SIM_VERILATE = $(POPPY) verilate
SIM_RANDOM_START = --two-state=random:$(SEED) --two-state-module

# RTL runs in four states from unknown values: sources and top follow. One thread, because
# make test runs the run beside JOBS other entries.
FOUR_STATE_SIM_RUN = $(POPPY) sim --seed 1 --threads 1

# Netlist runs: four states from unknown values with the cell models' timing left out
GATE_SIM_RUN = $(POPPY) sim --seed 1 -nospecify

# Simulator run of one formal testbench: top, seed, include folders, sources
formal_sim = $(POPPY) sim --top $(1) --seed $(2) $(addprefix -I,$(3)) $(4)
