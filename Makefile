# Futtsu-ACL build

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/pnr.mk
include $(ROOT)/syn/asap7.mk
include $(ROOT)/syn/pnr/sizes.mk

TOP  ?= fa_acl_top
JOBS ?= $(shell nproc 2>/dev/null || echo 2)

RTL_DIR       := $(ROOT)/rtl
DESIGN_LIST   := $(RTL_DIR)/fa_acl.f
MACRO_LIST    := $(RTL_DIR)/fa_macros_sim.f
LINT_WAIVERS  := $(RTL_DIR)/lint/waivers.vlt
SLANG_WAIVERS := $(RTL_DIR)/lint/slang.f
SDC           := $(ROOT)/syn/fa_acl.sdc

BUILD_DIR  := $(ROOT)/build
LINT_DIR   := $(BUILD_DIR)/lint
ELAB_DIR   := $(BUILD_DIR)/elab
SYNTH_DIR  := $(BUILD_DIR)/synth
MUTANT_DIR := $(BUILD_DIR)/mutants

# List the entries of a file list as paths
list_entries = $(addprefix $(dir $(1)),$(shell sed -e 's://.*$$::' -e '/^[[:space:]]*$$/d' -e '/^[[:space:]]*[-+]/d' $(1)))
DESIGN_FILES := $(call list_entries,$(DESIGN_LIST))
MACRO_MODELS := $(call list_entries,$(MACRO_LIST))

STEP_TIMEOUT ?= 900

.PHONY: help lint lint-verilator lint-slang gen-check elab test coverage sim gate formal mutants synth pnr pnr-summary \
  equiv clean lists check-tools check-synth-tools

# Units laid out one by one, because the whole block is past 40,000 cells. Some
# are laid out at the reduced sizes of syn/pnr/sizes.mk. fa_update_engine is
# wiring only and is laid out as its nine units. fa_rst_sync stands for the top
# level, whose only other logic is one gate.
PNR_UNITS ?= fa_lookup_front \
  fa_lookup_back fa_tcam fa_merge fa_action_table fa_counter fa_policer fa_result_fifo \
  fa_op_port fa_cmd_exec fa_rule_seq fa_rule_dir fa_range_planner fa_copy_gen fa_slot_placer \
  fa_fix_queue fa_fix_seq fa_host_if fa_rst_sync

help:
	@echo "Targets:"
	@echo "  lint        Verilator -Wall and slang on the shipped file lists (TOP=$(TOP))"
	@echo "  gen-check   the committed ECC tables against their generator (part of lint)"
	@echo "  elab        synthesis elaboration check: no latch, loop, undriven or multiply driven net"
	@echo "  test        unit and top-level tests on both simulators, with coverage counts"
	@echo "  coverage    line, branch and cover point figures of the last test run"
	@echo "  sim         every top-level test on the second simulator"
	@echo "  gate        the synthesized netlist: reset from unknown state and t_smoke"
	@echo "  formal      key flow, counter, relocation and SECDED code proofs, and their properties in the simulator"
	@echo "  mutants     mutant table in dv/mutants/mutants.tsv"
	@echo "  synth       full-size synthesis and the TCAM alone, report in build/synth/report.txt"
	@echo "  synth-UNIT  synthesis of one unit on its own"
	@echo "  pnr         layout of every unit at both corners, outside CI (pnr-UNIT for one)"
	@echo "  equiv       equivalence of every routed unit with its RTL, after pnr (equiv-UNIT for one)"
	@echo "  check-tools the programs that CI needs"
	@echo "  clean       remove build/"
	@echo "Tools and their versions are listed in tools/README.rst."

check-tools:
	@for program in $(TOOLS_CI); do \
	  if command -v $$program > /dev/null 2>&1; then \
	    echo "tools: found $$program"; \
	  else \
	    echo "tools: FAIL: $$program is not installed"; exit 1; \
	  fi; \
	done

check-synth-tools:
	@for program in $(TOOLS_SYNTH); do \
	  command -v $$program > /dev/null 2>&1 || { echo "tools: FAIL: $$program is not installed"; exit 1; }; \
	done

# Check that the file lists name every design file and that every entry exists
lists:
	@echo "lists: checking $(notdir $(DESIGN_LIST)) and $(notdir $(MACRO_LIST))"
	@status=0; \
	for file in $(DESIGN_FILES) $(MACRO_MODELS); do \
	  [ -f $$file ] || { echo "lists: FAIL: $$file is listed but missing"; status=1; }; \
	done; \
	for file in $(RTL_DIR)/fa_*.sv; do \
	  case " $(DESIGN_FILES) " in *" $$file "*) ;; *) echo "lists: FAIL: $$file is not in $(notdir $(DESIGN_LIST))"; status=1;; esac; \
	done; \
	for file in $(wildcard $(RTL_DIR)/macros/*.sv); do \
	  case " $(MACRO_MODELS) " in *" $$file "*) ;; *) echo "lists: FAIL: $$file is not in $(notdir $(MACRO_LIST))"; status=1;; esac; \
	done; \
	[ "$(notdir $(firstword $(DESIGN_FILES)))" = fa_pkg.sv ] || { echo "lists: FAIL: fa_pkg.sv must come first"; status=1; }; \
	exit $$status

lint: gen-check lint-verilator lint-slang

# Regenerate the ECC tables into build/ and compare them with the committed files
GEN_DIR := $(BUILD_DIR)/gen
ECC_MATRIX_GEN := $(RTL_DIR)/gen/fa_ecc_matrix.py
ECC_MATRIX_FILES := rtl/fa_ecc_matrix.svh dv/model/fa_ecc_matrix.h doc/ecc_matrix.rst

gen-check:
	@echo "gen-check: regenerating the ECC tables into $(GEN_DIR)"
	@rm -rf $(GEN_DIR)
	@mkdir -p $(GEN_DIR)
	@$(PYTHON) $(ECC_MATRIX_GEN) --root $(GEN_DIR) > $(GEN_DIR)/gen.log 2>&1; status=$$?; \
	  cat $(GEN_DIR)/gen.log; \
	  if [ $$status -ne 0 ]; then echo "gen-check: FAIL: the generator exited with $$status"; exit 1; fi
	@status=0; \
	for file in $(ECC_MATRIX_FILES); do \
	  if cmp -s $(GEN_DIR)/$$file $(ROOT)/$$file; then \
	    echo "gen-check: $$file matches"; \
	  else \
	    echo "gen-check: FAIL: $$file differs from the generator's output"; status=1; \
	  fi; \
	done; \
	exit $$status

lint-verilator: lists
	@mkdir -p $(LINT_DIR)
	@echo "lint: Verilator -Wall on $(TOP)"
	@$(LINT_VERILATOR_CMD) > $(LINT_DIR)/verilator.log 2>&1; status=$$?; \
	  cat $(LINT_DIR)/verilator.log; \
	  if [ $$status -ne 0 ]; then echo "lint: FAIL: Verilator exited with $$status"; exit 1; fi; \
	  if grep -q '^%Warning' $(LINT_DIR)/verilator.log; then echo "lint: FAIL: Verilator warnings"; exit 1; fi; \
	  echo "lint: Verilator pass"

lint-slang: lists
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang on $(TOP)"
	@$(LINT_SLANG_CMD) > $(LINT_DIR)/slang.log 2>&1; status=$$?; \
	  cat $(LINT_DIR)/slang.log; \
	  if [ $$status -ne 0 ]; then echo "lint: FAIL: slang exited with $$status"; exit 1; fi; \
	  if ! grep -q '^Build succeeded: 0 errors, 0 warnings' $(LINT_DIR)/slang.log; then echo "lint: FAIL: slang reported problems"; exit 1; fi; \
	  echo "lint: slang pass"

elab: lists
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/record.json $(ELAB_DIR)/elab.log
	@echo "elab: reading $(TOP) as synthesis does, macros as black boxes"
	@timeout $(STEP_TIMEOUT) $(ELAB_CMD) > $(ELAB_DIR)/elab.log 2>&1; status=$$?; \
	  cat $(ELAB_DIR)/elab.log; \
	  echo "elab: exit code $$status"; \
	  $(ELAB_CHECK_CMD) --exit-code $$status $(foreach code,$(ELAB_ALLOWED_CODES),--allow $(code))

test:
	@echo "test: unit and top-level tests"
	$(MAKE) -C $(ROOT)/dv test

coverage:
	@echo "coverage: figures of the test run"
	$(MAKE) -C $(ROOT)/dv coverage

sim:
	@echo "sim: top-level tests on the second simulator"
	$(MAKE) -C $(ROOT)/dv sim

# Gate-level runs of the full-size netlist, synthesized first when it is missing or older
# than the design
NETLIST := $(SYNTH_DIR)/$(TOP)/$(TOP).v

$(NETLIST): $(DESIGN_FILES) $(DESIGN_LIST)
	$(MAKE) --no-print-directory synth-$(TOP)

gate: $(NETLIST)
	@echo "gate: the synthesized netlist in the simulator"
	$(MAKE) -C $(ROOT)/dv gate NETLIST=$(NETLIST)

# Formal proofs at small sizes, bounded where the README of dv/formal says so
# FORMAL_FULL=1 adds the unbounded counter proof and the longer runs of the slot placer.
# The jobs are listed longest first, so that the longest start first in the pool.
FORMAL_DIR := $(ROOT)/dv/formal
FORMAL_OUT := $(BUILD_DIR)/formal
FORMAL_FULL ?= 0
FORMAL_SEED ?= 401
FORMAL_PARALLEL ?= $(JOBS)
FORMAL_JOBS := search.sby:prove counter.sby:bmc move.sby:cover secded.sby:slot_prove move.sby:prove \
  flow.sby:prove flow.sby:cover placer.sby:bmc placer.sby:cover \
  $(foreach row,9 8 7 6 5 4 3 2 1 0,secded.sby:slot_row$(row)) search.sby:cover \
  secded.sby:slot_cover counter.sby:cover
FORMAL_SECDED := $(foreach code,packets bytes,$(foreach row,0 1 2 3 4 5 6 7,$(code)_row$(row))) \
  $(foreach code,action link dir,$(foreach row,0 1 2 3 4 5 6,$(code)_row$(row))) \
  $(foreach code,packets bytes action link dir,$(code)_prove $(code)_cover)
FORMAL_JOBS += $(addprefix secded.sby:,$(FORMAL_SECDED))
ifeq ($(FORMAL_FULL),1)
FORMAL_JOBS := placer.sby:deep counter.sby:prove placer.sby:cover_full $(FORMAL_JOBS)
endif
FORMAL_COUNTER_SRCS := $(addprefix $(RTL_DIR)/,fa_pkg.sv fa_ram_1r1w.sv macros/fakeregfile_128x64.sv \
  fa_secded_enc.sv fa_secded_dec.sv fa_counter.sv) $(addprefix $(FORMAL_DIR)/,fv_counter_ref.sv fv_counter_sva.sv tb_fv_counter.sv)
FORMAL_PLACER_SRCS := $(addprefix $(RTL_DIR)/,fa_pkg.sv fa_bucket_summary.sv fa_place_search.sv fa_place_move.sv \
  fa_slot_placer.sv) $(addprefix $(FORMAL_DIR)/,fv_placer.sv fv_write_sva.sv fv_placer_sva.sv tb_fv_placer.sv)
FORMAL_FLOW_SRCS := $(addprefix $(RTL_DIR)/,fa_pkg.sv fa_slot_arbiter.sv fa_result_fifo.sv) \
  $(addprefix $(FORMAL_DIR)/,fv_flow.sv fv_flow_sva.sv tb_fv_flow.sv)
FORMAL_MOVE_SRCS := $(addprefix $(RTL_DIR)/,fa_pkg.sv fa_bucket_summary.sv fa_place_move.sv) \
  $(addprefix $(FORMAL_DIR)/,fv_move.sv fv_write_sva.sv fv_move_sva.sv tb_fv_move.sv)
FORMAL_SECDED_SRCS := $(addprefix $(RTL_DIR)/,fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv) \
  $(addprefix $(FORMAL_DIR)/,fv_secded.sv fv_secded_sva.sv tb_fv_secded.sv)
FORMAL_FLOW_SIM := $(call formal_sim,tb_fv_flow,$(FORMAL_SEED),$(RTL_DIR) $(FORMAL_DIR),$(FORMAL_FLOW_SRCS))
FORMAL_COUNTER_SIM := $(call formal_sim,tb_fv_counter,$(FORMAL_SEED),$(RTL_DIR),$(FORMAL_COUNTER_SRCS))
FORMAL_PLACER_SIM := $(call formal_sim,tb_fv_placer,$(FORMAL_SEED),$(RTL_DIR) $(FORMAL_DIR),$(FORMAL_PLACER_SRCS))
FORMAL_MOVE_SIM := $(call formal_sim,tb_fv_move,$(FORMAL_SEED),$(RTL_DIR) $(FORMAL_DIR),$(FORMAL_MOVE_SRCS))
FORMAL_SECDED_SIM := $(call formal_sim,tb_fv_secded,$(FORMAL_SEED),$(RTL_DIR) $(FORMAL_DIR),$(FORMAL_SECDED_SRCS))

formal:
	@echo "formal: proofs $(FORMAL_JOBS) and the properties in the simulator with seed $(FORMAL_SEED)"
	@FORMAL_OUT=$(FORMAL_OUT) FORMAL_PARALLEL=$(FORMAL_PARALLEL) SBY=$(SBY) bash $(FORMAL_DIR)/run.sh "$(FORMAL_JOBS)" \
	  flow "$(FORMAL_FLOW_SIM)" counter "$(FORMAL_COUNTER_SIM)" placer "$(FORMAL_PLACER_SIM)" \
	  move "$(FORMAL_MOVE_SIM)" secded "$(FORMAL_SECDED_SIM)"

mutants:
	@echo "mutants: running the mutant table"
	MUTANT_OUT=$(MUTANT_DIR) bash $(ROOT)/dv/mutants/run.sh $(ROOT)/dv/mutants/mutants.tsv

synth: synth-fa_acl_top synth-fa_tcam
	@$(SYNTH_SUMMARY_CMD) --top-dir $(SYNTH_DIR)/fa_acl_top --tcam-dir $(SYNTH_DIR)/fa_tcam \
	  --ratio $(AREA_RATIO_LIMIT) --output $(SYNTH_DIR)/report.txt

synth-%: SYNTH_RUN_DIR = $(SYNTH_DIR)/$*
synth-%: lists check-synth-tools
	@mkdir -p $(SYNTH_RUN_DIR)
	@rm -f $(SYNTH_RUN_DIR)/record.json
	@echo "synth: $* at the slow corner"
	@SYNTH_TOP=$* SYNTH_FILELIST=$(DESIGN_LIST) SYNTH_SDC=$(SDC) SYNTH_OUT=$(SYNTH_RUN_DIR) \
	  SYNTH_LIBS="$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYNTH_THREADS=$(JOBS) timeout $(STEP_TIMEOUT) $(SYNTH_CMD) > $(SYNTH_RUN_DIR)/synth.log 2>&1; status=$$?; \
	  $(SYNTH_CHECK_CMD) --exit-code $$status --warnings report

# Lay out every unit even after one fails, then write the table. The table is a
# target of its own, so make -n runs only the sub-makes and they only print.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	exit $$status

pnr-summary:
	@mkdir -p $(PNR_DIR)
	@$(PYTHON) $(ROOT)/syn/pnr/summary.py $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/summary.json) \
	  > $(PNR_DIR)/summary.txt; status=$$?; \
	cat $(PNR_DIR)/summary.txt; \
	exit $$status

equiv:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
