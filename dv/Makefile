# Top-level testbench

SHELL := /bin/bash

DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(DV_DIR)/..)

include $(ROOT)/tools/tools.mk

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SIM_VERILATE ?= $(VERILATOR)
CXX ?= g++
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1500

BUILD := $(ROOT)/build/harness
SIM_BUILD := $(ROOT)/build/harness-sim
LOGS := $(BUILD)/logs
SIM_LOGS := $(SIM_BUILD)/logs
COVERAGE_DATA := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := $(DV_DIR)/coverage/exclusions.tsv
COVERAGE_LIMIT ?= 90
TEST_PLAN := $(ROOT)/doc/test_plan.rst

# Design sources
RTL_DIR ?= $(ROOT)/rtl
list_files = $(addprefix $(dir $(1)),$(shell sed -e 's://.*$$::' -e '/^[[:space:]]*$$/d' -e '/^[[:space:]]*[-+]/d' $(1)))
TB_SV := $(ROOT)/dv/tests/backdoor.sv $(ROOT)/dv/harness/ram_fill.sv
RTL_ARGS := -F $(RTL_DIR)/fa_acl.f -F $(RTL_DIR)/fa_macros_sim.f $(TB_SV)
RTL_DEPS := $(RTL_DIR)/fa_acl.f $(RTL_DIR)/fa_macros_sim.f $(TB_SV) \
  $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh $(RTL_DIR)/macros/*.sv)

# Harness, tests, model and generator; files with their own main are left out
MODEL_CPPS := $(wildcard $(ROOT)/dv/model/*.cpp $(ROOT)/dv/gen/*.cpp)
MODEL_SRCS := $(filter-out $(shell grep -l "int main" $(MODEL_CPPS) /dev/null),$(MODEL_CPPS))
TB_SRCS := $(wildcard $(ROOT)/dv/harness/*.cpp $(ROOT)/dv/tests/*.cpp) $(MODEL_SRCS)
TB_HDRS := $(wildcard $(ROOT)/dv/harness/*.h $(ROOT)/dv/tests/*.h) \
           $(wildcard $(ROOT)/dv/model/*.h $(ROOT)/dv/gen/*.h)
TB_INCS := -I$(ROOT)/dv/harness -I$(ROOT)/dv/tests -I$(ROOT)/dv/model -I$(ROOT)/dv/gen -I$(ROOT)/include

# Random initial values are drawn at run time from the test seed
# Compile the run-once code (coverage setup, initial values) at -O0 and keep the files ungrouped,
# because at -O1 the coverage setup file alone took six minutes and grouped files left cores idle.
# No -O level goes in -CFLAGS, which would override these levels.
VERILATE_FLAGS := --cc --exe --build -j $(JOBS) --output-groups 0 \
  --top-module fa_acl_top --assert --x-assign unique --x-initial unique \
  -CFLAGS "-std=c++17 $(TB_INCS)" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -o fa_tb

# Build the test binary with line, branch and cover point counts, so that one run of the
# suite gives both the verdicts and the coverage figures. Mutant copies build without them.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
COVERAGE_FLAGS := --coverage-line --coverage-user
endif

# Test list, name:seed
TESTS := t_smoke:101 t_fields:102 t_ipv6:103 t_tcam_priority:104 t_default:105 \
  t_ranges:106 t_backpressure_cmds:107 t_slot_uncorrectable:108 t_two_slots_uncorrectable:109 \
  t_action_uncorrectable:110 t_latency:111 t_throughput:112 t_guard:113 t_reset:114 \
  t_apb:115 t_random:116 t_scrub:117 t_counters:118 t_counter_race:119 \
  t_counter_saturation:120 t_counter_uncorrectable:121 t_policer:122 t_policer_burst:123 \
  t_policer_read:124 t_dscp_color:125 \
  t_place_ranges:301 t_place_range_limit:302 t_place_wildcards:303 t_place_v6_ports:304 \
  t_place_four_moves:305 t_place_five_moves:306 t_place_delete_moved:307 t_place_v6_moves:308 \
  t_place_modify_uncorrectable:309 t_place_insert_uncorrectable:310 t_place_status:311 t_place_random:312 \
  t_place_reset:313 t_place_churn:314 t_place_count_max:315 t_place_counter_clear:316 \
  t_link_uncorrectable:401 t_link_mismatch:402 t_dir_uncorrectable:403 t_delete_slot_uncorrectable:404 \
  t_cleanup_uncorrectable:405 t_move_bad_link:406 t_checker_tie:407 t_link_read:408 t_cpl_backpressure:409 \
  t_cleanup_mismatch:410 \
  t_place_backtrack:317 t_place_move_upset:318 \
  t_mac_match:1401 t_mac_counters:1402 t_mac_place_ranges:1403 t_mac_place_wildcards:1404 \
  t_mac_place_moves:1405 t_mac_delete_modify:1406 t_mac_bad_arg:1407 t_mac_mixed:1408 \
  t_make_valid_uncorrectable:501 t_modify_pair_uncorrectable:502 t_insert_dir_upset:503 \
  t_unknown_opcode:510 t_move_bad_entry:511 t_move_own_entry_upset:512 t_tcam_link_init:515 \
  t_move_entry_unc_links:513 t_move_stale_neighbour:514 t_move_stale_own_list:516 t_part_positions:517 \
  t_upset_delete_passes:601 t_upset_modify_passes:602 t_upset_next_move_resident:603 \
  t_upset_next_move_full:604 t_upset_rollback_mismatch:605 t_upset_next_move_chain:606 \
  t_upset_delete_link:607 t_upset_modify_link:608 t_upset_insert_link:609 \
  t_upset_move_own_link:610 t_upset_move_prev_link:611 t_upset_move_next_link:612 \
  t_upset_move_head_entry:613 \
  t_move_link_sweep:619 \
  t_cmd_bound_insert:701 t_cmd_bound_walks:702 t_cmd_bound_other:703 \
  t_dir_upset_delete_walks:711 t_dir_upset_modify_walks:712 t_dir_upset_first_check:713 \
  t_dir_upset_valid_walk:714 t_dir_upset_partition_cleanup:715 t_dir_upset_check_cleanup:716 \
  t_dir_upset_rollback:717 t_dir_upset_retry:718 \
  t_ecc_slot_fields:801 t_ecc_ipv6_half:802 t_ecc_two_words:803 t_ecc_action:804 \
  t_ecc_scrub_repair:805 t_ecc_fix_race:806 t_ecc_stuck_bit:807 t_ecc_fix_full:808 \
  t_ecc_cpl_full:809 t_ecc_counter_raw:810 t_ecc_dir_links:811 t_ecc_init_random:812 \
  t_ecc_latency:813 t_ecc_reset_traffic:814 \
  t_ecc_scrub_corners:815 t_ecc_encoded_keep:816 t_ecc_hard_pair:817 t_ecc_drop_pair:818 \
  t_ecc_action_clean:819 t_ecc_clear_race:820 \
  t_slot_corrected:901 t_two_slots_corrected:902 t_action_corrected:903 \
  t_scrub_corrected:904 t_counter_corrected:905 t_link_corrected:906 t_dir_corrected:907 \
  t_delete_slot_corrected:908 t_cleanup_corrected:909 t_move_link_corrected:910 \
  t_move_entry_corrected:911 t_make_valid_corrected:912 t_modify_pair_corrected:913 \
  t_insert_dir_corrected:914 t_move_own_entry_corrected:915 t_place_move_corrected:916 \
  t_place_modify_corrected:917 t_place_insert_corrected:918 \
  t_upset_delete_passes_corrected:921 t_upset_modify_passes_corrected:922 \
  t_upset_delete_link_corrected:923 t_upset_modify_link_corrected:924 \
  t_upset_insert_link_corrected:925 t_upset_rollback_corrected:926 \
  t_upset_next_move_resident_corrected:927 t_upset_next_move_chain_corrected:928 \
  t_upset_next_move_full_corrected:929 t_upset_move_own_link_corrected:930 \
  t_upset_move_prev_link_corrected:931 t_upset_move_next_link_corrected:932 \
  t_upset_move_head_entry_corrected:933 \
  t_dir_upset_delete_walks_corrected:941 t_dir_upset_modify_walks_corrected:942 \
  t_dir_upset_first_check_corrected:943 t_dir_upset_valid_walk_corrected:944 \
  t_dir_upset_partition_cleanup_corrected:945 t_dir_upset_check_cleanup_corrected:946 \
  t_dir_upset_rollback_corrected:947 t_dir_upset_retry_corrected:948 \
  t_ecc_fix_during_walk:960 t_ecc_pair_error_on_match:961 t_ecc_fix_bank_merge:962 t_ecc_hard_burst:963 \
  t_ecc_hard_order:964 \
  t_mac_pcp_color:1201 t_mac_reserved_kinds:1202 t_mac_defaults:1203 t_mac_ecc_fields:1204 \
  t_mac_part_profile:1205 t_mac_reset:1206 t_mac_reserved_counts:1207 t_mac_reserved_clear:1208 \
  t_mac_reserved_entry:1209 \
  t_udf_extract:1501 t_udf_setup:1502 t_udf_args:1503 t_udf_raw_tcam:1504 \
  t_udf_match:1601 t_udf_v6:1602 t_udf_place:1603 t_udf_upsets:1604 t_udf_reset:1605 \
  t_fill_acl_1:1 t_fill_acl_2:2 t_fill_acl_3:3

# In make test the second simulator runs the reset tests and a set of the others that reaches every
# line, branch and cover point that the Verilator tests reach, but for those that only the slow tests
# reach, and make sim runs every test there. dv/coverage/sim_ci_set.py computes the set as a cover
# weighted by each test's time there (--keep "$(SIM_RESET_TESTS)" --skip "$(SIM_SLOW_TESTS)").
SIM_SLOW_TESTS ?= t_throughput t_random t_place_churn t_fill_acl_1 t_fill_acl_2 t_fill_acl_3
SIM_RESET_TESTS ?= t_reset t_place_reset t_ecc_init_random t_ecc_reset_traffic t_counters t_policer t_mac_reset \
  t_udf_reset t_tcam_link_init
# The set above was computed before the user-defined fields. These UDF tests were added to it by
# hand, the shortest ones there, and the set was not computed again.
SIM_UDF_TESTS ?= t_udf_args t_udf_raw_tcam t_udf_match t_udf_v6 t_udf_upsets
SIM_CI_TESTS ?= $(SIM_RESET_TESTS) t_action_corrected t_action_uncorrectable t_apb t_checker_tie \
  t_cmd_bound_other t_counter_corrected t_counter_saturation t_counter_uncorrectable \
  t_delete_slot_uncorrectable t_dir_corrected t_dir_upset_check_cleanup t_dir_upset_delete_walks \
  t_dir_upset_first_check t_dir_upset_modify_walks t_dir_upset_rollback t_ecc_action_clean \
  t_ecc_clear_race t_ecc_counter_raw t_ecc_cpl_full t_ecc_dir_links t_ecc_drop_pair \
  t_ecc_encoded_keep t_ecc_fix_full t_ecc_hard_pair t_ecc_ipv6_half t_ecc_latency \
  t_ecc_pair_error_on_match t_ecc_scrub_corners t_ecc_scrub_repair t_ecc_slot_fields \
  t_insert_dir_corrected t_insert_dir_upset t_link_mismatch t_link_read t_move_bad_link \
  t_move_own_entry_upset t_place_backtrack t_place_five_moves t_place_modify_uncorrectable \
  t_place_range_limit t_place_ranges t_place_status t_place_v6_moves t_place_v6_ports \
  t_place_wildcards t_slot_uncorrectable t_upset_delete_passes_corrected t_upset_insert_link \
  t_upset_move_next_link_corrected t_upset_next_move_chain_corrected t_upset_next_move_resident \
  $(SIM_UDF_TESTS)
SIM_TESTS_IN_TEST ?= $(filter $(addsuffix :%,$(SIM_CI_TESTS)),$(TESTS))

SELFTEST_SRC := $(wildcard $(ROOT)/dv/model/model_selftest.cpp)
# Tests that fail on a known issue of the README; they run and report, and do not fail the step
KNOWN_FAILURES ?=

RUN_TESTS := bash $(DV_DIR)/run_tests.sh -j $(JOBS) -t $(TEST_TIMEOUT) -k "$(KNOWN_FAILURES)"

.PHONY: build test coverage sim sim-build gate gate-build gate-reset gate-inputs clean mutant-build \
  mutant-run selftest fill FORCE

build: $(BUILD)/fa_tb

# Rebuild when the coverage setting changes
$(BUILD)/coverage.setting: FORCE
	@mkdir -p $(BUILD)
	@echo '$(COVERAGE_FLAGS)' | cmp -s - $@ || echo '$(COVERAGE_FLAGS)' > $@

# Each binary is removed before it is built, so that a failed build leaves none to run
$(BUILD)/fa_tb: $(RTL_DEPS) $(TB_SRCS) $(TB_HDRS) $(BUILD)/coverage.setting
	@echo "Building the testbench in $(BUILD)"
	@rm -f $@
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATE_FLAGS) $(COVERAGE_FLAGS) --Mdir $(BUILD)/obj $(RTL_ARGS) $(TB_SRCS)
	cp $(BUILD)/obj/fa_tb $@

$(BUILD)/model_selftest: $(SELFTEST_SRC) $(MODEL_SRCS) $(TB_HDRS)
	@rm -f $@
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -Wall $(TB_INCS) -o $@ $(SELFTEST_SRC) $(MODEL_SRCS)

selftest: $(BUILD)/model_selftest
	@$(BUILD)/model_selftest

# Build everything first, then run the self-test, the unit testbenches, the top-level tests and
# the tests on the second simulator side by side. A binary that fails to build fails its tests.
test:
	@$(MAKE) --no-print-directory -k build sim-build $(if $(SELFTEST_SRC),$(BUILD)/model_selftest) \
	  || echo "A testbench build failed"
	@$(RUN_TESTS) -b $(BUILD)/fa_tb -s $(SIM_BUILD)/fa_tb -l $(LOGS) -c $(COVERAGE_DATA) $(TEST_ORDER)

# Start the longest runs first, so that none of them is left running alone at the end of the step
TESTS_FIRST ?= t_fill_acl_1 t_fill_acl_2 t_fill_acl_3 t_throughput t_random t_place_churn \
  t_place_random t_cmd_bound_insert t_ecc_reset_traffic t_ecc_init_random
TEST_ORDER = $(foreach name,$(TESTS_FIRST),$(filter $(name):%,$(TESTS))) \
  $(if $(SELFTEST_SRC),make:selftest) $(addprefix make:,$(UNIT_RUNS) $(FOUR_STATE_RUNS)) \
  $(addprefix second:,$(SIM_TESTS_IN_TEST)) $(filter-out $(addsuffix :%,$(TESTS_FIRST)),$(TESTS))

# Coverage of the last test run, or of a new one when there is none for the current build
coverage:
	@if [ ! -f $(LOGS)/passed.txt ] || [ $(BUILD)/fa_tb -nt $(LOGS)/passed.txt ]; then \
	  echo "coverage: no test run of the current build, running the tests"; \
	  $(MAKE) --no-print-directory test || true; \
	fi
	@rm -f $(BUILD)/coverage.dat $(BUILD)/coverage.info
	@ls $(COVERAGE_DATA)/*.dat > /dev/null 2>&1 || { echo "coverage: FAIL: no coverage data in $(COVERAGE_DATA)"; exit 1; }
	@$(VERILATOR_COVERAGE) --write $(BUILD)/coverage.dat $(COVERAGE_DATA)/*.dat \
	  || { echo "coverage: FAIL: the coverage data cannot be merged"; exit 1; }
	@$(VERILATOR_COVERAGE) --write-info $(BUILD)/coverage.info $(BUILD)/coverage.dat > /dev/null \
	  || { echo "coverage: FAIL: no line report"; exit 1; }
	@$(PYTHON) $(DV_DIR)/coverage/check.py --data $(BUILD)/coverage.dat --rtl $(RTL_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --plan $(TEST_PLAN) --passed $(LOGS)/passed.txt --known $(LOGS)/known.txt \
	  --limit $(COVERAGE_LIMIT) --report $(BUILD)/coverage.txt

# Second simulator, through its Verilator-compatible front end
$(SIM_BUILD)/fa_tb: $(RTL_DEPS) $(TB_SRCS) $(TB_HDRS)
	@echo "Building the testbench for the second simulator in $(SIM_BUILD)"
	@rm -rf $@ $(SIM_BUILD)/obj
	@mkdir -p $(SIM_BUILD)
	$(SIM_VERILATE) $(VERILATE_FLAGS) --Mdir $(SIM_BUILD)/obj $(RTL_ARGS) $(TB_SRCS)
	cp $(SIM_BUILD)/obj/fa_tb $@

sim-build: $(SIM_BUILD)/fa_tb

sim:
	@$(MAKE) --no-print-directory sim-build || echo "Second simulator build failed"
	@$(RUN_TESTS) -s $(SIM_BUILD)/fa_tb -l $(SIM_LOGS) $(addprefix second:,$(TESTS))

# Gate level: the synthesized netlist with the kit's cell models and the macro models
NETLIST ?= $(ROOT)/build/synth/fa_acl_top/fa_acl_top.v
GATE_BUILD := $(ROOT)/build/gate
GATE_TESTS ?= t_smoke:101
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_SOURCES = -I$(RTL_DIR) $(GATE_CELLS) $(call list_files,$(RTL_DIR)/fa_macros_sim.f) $(NETLIST)

gate-inputs:
	@test -n "$(FLOW_HOME)" || { echo "gate: FAIL: FLOW_HOME is not set, so the cell models cannot be found"; exit 1; }
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "gate: FAIL: no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -f $(NETLIST) || { echo "gate: FAIL: no netlist at $(NETLIST), run make synth first"; exit 1; }

$(GATE_BUILD)/fa_tb: $(NETLIST) $(TB_SRCS) $(TB_HDRS) $(TB_SV) | gate-inputs
	@echo "Building the testbench on the netlist in $(GATE_BUILD)"
	@rm -rf $@ $(GATE_BUILD)/obj
	@mkdir -p $(GATE_BUILD)
	$(SIM_VERILATE) $(VERILATE_FLAGS) --Mdir $(GATE_BUILD)/obj $(GATE_SOURCES) \
	  $(TB_SV) $(TB_SRCS)
	cp $(GATE_BUILD)/obj/fa_tb $@

gate-build: $(GATE_BUILD)/fa_tb

# Reset of the netlist from unknown state: every control output must be known
gate-reset: gate-inputs
	@mkdir -p $(GATE_BUILD)
	@echo "Resetting the netlist from unknown state"
	@$(GATE_SIM_RUN) --top tb_gate_reset $(GATE_SOURCES) $(DV_DIR)/gate/tb_gate_reset.sv \
	  > $(GATE_BUILD)/tb_gate_reset.log 2>&1; status=$$?; \
	  grep -E "^(ERROR|Reset|STATUS|PASS|FAIL)" $(GATE_BUILD)/tb_gate_reset.log | head -n 30; \
	  [ $$status -eq 0 ] && grep -q "^PASS tb_gate_reset" $(GATE_BUILD)/tb_gate_reset.log

gate:
	@$(MAKE) --no-print-directory gate-build || echo "Gate-level testbench build failed"
	@$(RUN_TESTS) -b $(GATE_BUILD)/fa_tb -l $(GATE_BUILD)/logs make:gate-reset $(GATE_TESTS)

# Unit testbenches, at the chip's size and at each reduced size of the layouts
UNIT_COUNTER_SEED ?= 201
UNIT_POLICER_SEED ?= 202
UNIT_COUNTER_SEED_1024 ?= 203
UNIT_COUNTER_SEED_2048 ?= 205
UNIT_POLICER_REDUCED_SEED ?= 204

UNIT_counter_SRCS := $(RTL_DIR)/fa_pkg.sv $(RTL_DIR)/fa_ram_1r1w.sv \
  $(RTL_DIR)/macros/fakeregfile_128x64.sv $(RTL_DIR)/fa_secded_enc.sv \
  $(RTL_DIR)/fa_secded_dec.sv $(RTL_DIR)/fa_counter.sv \
  $(ROOT)/dv/unit/counter/tb_counter.sv
UNIT_policer_SRCS := $(RTL_DIR)/fa_pkg.sv $(RTL_DIR)/fa_ram_1r1w.sv \
  $(RTL_DIR)/macros/fakeregfile_128x64.sv $(RTL_DIR)/fa_policer_refill.sv \
  $(RTL_DIR)/fa_policer_loop.sv $(RTL_DIR)/fa_policer.sv $(ROOT)/dv/unit/policer/tb_policer.sv

UNIT_counter_FLAGS :=
# The policer testbench forces the policer's time register to skip long idle times, which
# Verilator reports as a second driver of it
UNIT_policer_FLAGS := -Wno-MULTIDRIVEN

# Take the reduced sizes from the layout settings, so that every size that the layouts and
# the equivalence check use is also tested. The counter inside fa_lookup_back is sized by
# CounterPairs.
include $(ROOT)/syn/pnr/sizes.mk
pnr_param = $(patsubst $(2)=%,%,$(filter $(2)=%,$(PNR_PARAMS_$(1))))
UNIT_COUNTER_SIZES := $(sort $(call pnr_param,fa_counter,NumPairs) \
  $(call pnr_param,fa_lookup_back,CounterPairs))
UNIT_POLICER_SIZES := $(sort $(call pnr_param,fa_policer,NumMeters) \
  $(call pnr_param,fa_lookup_back,NumMeters))
UNIT_RUNS := unit-counter $(addprefix unit-counter-,$(UNIT_COUNTER_SIZES)) \
  unit-policer $(addprefix unit-policer-,$(UNIT_POLICER_SIZES))

# Build and run one unit testbench in its own folder: target, unit, seed and the top
# parameter, which is empty at the chip's size. It is compiled at -O1, because at the default
# -Os the counter testbench's tasks, inlined into one initial block, took over a minute to compile.
define unit_testbench
.PHONY: $(1)
$(1):
	@echo "Running $(1), tb_$(2)$(if $(4), at $(4)), with seed $(3)"
	@mkdir -p $(BUILD)/$(1)
	@if $(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) \
	     -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	     $(UNIT_$(2)_FLAGS) $(if $(4),-G$(4)) \
	     --top-module tb_$(2) -I$(RTL_DIR) --Mdir $(BUILD)/$(1)/obj -o tb_$(2) \
	     $(UNIT_$(2)_SRCS) > $(BUILD)/$(1)/build.log 2>&1; then \
	  timeout $(TEST_TIMEOUT) $(BUILD)/$(1)/obj/tb_$(2) +seed=$(3) \
	    > $(BUILD)/$(1)/$(subst -,_,$(1)).log 2>&1; \
	  grep -E "^(ERROR|%Error)" $(BUILD)/$(1)/$(subst -,_,$(1)).log | head -n 10; \
	  grep -q "^PASS unit_$(2)" $(BUILD)/$(1)/$(subst -,_,$(1)).log && echo "PASS $(1)" \
	    || { echo "FAIL $(1) (see $(BUILD)/$(1)/$(subst -,_,$(1)).log)"; exit 1; }; \
	else tail -n 20 $(BUILD)/$(1)/build.log; echo "FAIL $(1) (not built)"; exit 1; fi
endef

$(eval $(call unit_testbench,unit-counter,counter,$(UNIT_COUNTER_SEED),))
$(eval $(call unit_testbench,unit-policer,policer,$(UNIT_POLICER_SEED),))
$(foreach size,$(UNIT_COUNTER_SIZES),$(eval $(call unit_testbench,unit-counter-$(size),counter,$(or $(UNIT_COUNTER_SEED_$(size)),$(error no seed for unit-counter-$(size))),NumPairs=$(size))))
$(foreach size,$(UNIT_POLICER_SIZES),$(eval $(call unit_testbench,unit-policer-$(size),policer,$(UNIT_POLICER_REDUCED_SEED),NumMeters=$(size))))

# Four-state runs of the RTL from unknown state into traffic: tb_four_state covers every
# profile and opcode, tb_four_state_engine the update engine, errors and their repair,
# backpressure and a reset in mid-traffic, and tb_four_state_udf the user-defined fields. Each
# fails on a missing simulator, an assertion, an unknown control output or a run that stops
# before its end.
FOUR_STATE_BUILD := $(ROOT)/build/fourstate
FOUR_STATE_RUNS := four-state four-state-engine four-state-udf

# Run one four-state testbench: target and top module
define four_state_run
.PHONY: $(1)
$(1):
	@mkdir -p $(FOUR_STATE_BUILD)
	@command -v $(firstword $(FOUR_STATE_SIM_RUN)) > /dev/null 2>&1 \
	  || { echo "FAIL $(1) (the simulator is not installed)"; exit 1; }
	@echo "Running $(2) on the RTL in four states"
	@$(FOUR_STATE_SIM_RUN) --top $(2) -I$(DV_DIR)/fourstate -F $(RTL_DIR)/fa_acl.f \
	  -F $(RTL_DIR)/fa_macros_sim.f $(DV_DIR)/fourstate/$(2).sv > $(FOUR_STATE_BUILD)/$(2).log 2>&1; \
	  status=$$$$?; \
	  grep -E "^(ERROR cycle|Reset|STATUS|SCRUB_STATUS|WALK_STATUS|Phase|PASS|FAIL)" \
	    $(FOUR_STATE_BUILD)/$(2).log | head -n 40; \
	  grep -o "[^ ]*: assertion .* failed" $(FOUR_STATE_BUILD)/$(2).log | sort | uniq -c \
	    | sed "s/^ *\([0-9]*\) \(.*\)/\2 (\1 times)/"; \
	  if [ $$$$status -ne 0 ] || grep -q "assertion .* failed" $(FOUR_STATE_BUILD)/$(2).log; then \
	    echo "FAIL $(1) (exit $$$$status, see $(FOUR_STATE_BUILD)/$(2).log)"; exit 1; \
	  fi; \
	  grep -q "^PASS $(2) " $(FOUR_STATE_BUILD)/$(2).log \
	    || { echo "FAIL $(1) (the run did not reach its end, see $(FOUR_STATE_BUILD)/$(2).log)"; exit 1; }
endef

$(eval $(call four_state_run,four-state,tb_four_state))
$(eval $(call four_state_run,four-state-engine,tb_four_state_engine))
$(eval $(call four_state_run,four-state-udf,tb_four_state_udf))

# Build and run one test on a mutated copy of the design. A top-level test builds the harness,
# and unit-counter or unit-policer builds only that unit testbench at the chip's size.
MUTANT_UNIT := $(patsubst unit-%,%,$(filter unit-counter unit-policer,$(TEST)))
MUTANT_UNIT_SEED_counter := $(UNIT_COUNTER_SEED)
MUTANT_UNIT_SEED_policer := $(UNIT_POLICER_SEED)
MUTANT_WORK = $(abspath $(WORK_DIR))

# Keep one set of C++ files per module and name the sources relative to the copy's folder,
# so that every file of a module that the row leaves alone is the same as in the build of the
# unchanged design (BASE_WORK), whose objects are then reused. The dataflow optimizer is left
# out because it numbers its temporaries across the whole design, so one changed module
# renamed them in every file. Loops of more than 1,000 statements (the harness's macro fill
# among them) stay loops, which halves the C++ and the time to verilate each row. These
# options change the generated C++, not what it simulates.
MUTANT_VERILATE_FLAGS := -fno-inline -fno-dfg --unroll-stmts 1000 --output-groups 0
MUTANT_RTL_ARGS = $(subst $(RTL_DIR)/,$(notdir $(RTL_DIR))/,$(RTL_ARGS))
MUTANT_REUSE = $(if $(BASE_WORK),MAKE="$(PYTHON) $(DV_DIR)/mutants/reuse.py" \
  MUTANT_BASE_OBJ=$(abspath $(BASE_WORK))/obj)

mutant-build:
	@test -n "$(WORK_DIR)" || { echo "WORK_DIR must be set"; exit 2; }
	@rm -rf $(MUTANT_WORK)/fa_tb $(MUTANT_WORK)/obj
	@mkdir -p $(MUTANT_WORK)/obj
ifneq ($(MUTANT_UNIT),)
	cd $(dir $(abspath $(RTL_DIR))) && $(MUTANT_REUSE) $(VERILATOR) --binary --timing --assert \
	  --x-assign unique --x-initial unique -j $(JOBS) $(UNIT_$(MUTANT_UNIT)_FLAGS) \
	  $(MUTANT_VERILATE_FLAGS) --top-module tb_$(MUTANT_UNIT) -I$(notdir $(RTL_DIR)) \
	  --Mdir $(MUTANT_WORK)/obj -o tb_$(MUTANT_UNIT) \
	  $(subst $(RTL_DIR)/,$(notdir $(RTL_DIR))/,$(UNIT_$(MUTANT_UNIT)_SRCS))
	cp $(MUTANT_WORK)/obj/tb_$(MUTANT_UNIT) $(MUTANT_WORK)/fa_tb
else
	cd $(dir $(abspath $(RTL_DIR))) && $(MUTANT_REUSE) $(VERILATOR) $(VERILATE_FLAGS) \
	  $(MUTANT_VERILATE_FLAGS) --Mdir $(MUTANT_WORK)/obj $(MUTANT_RTL_ARGS) $(TB_SRCS)
	cp $(MUTANT_WORK)/obj/fa_tb $(MUTANT_WORK)/fa_tb
endif

mutant-run:
ifneq ($(MUTANT_UNIT),)
	@$(MUTANT_WORK)/fa_tb +seed=$(MUTANT_UNIT_SEED_$(MUTANT_UNIT)) > $(MUTANT_WORK)/$(TEST).log 2>&1; \
	status=$$?; tail -n 3 $(MUTANT_WORK)/$(TEST).log; \
	[ $$status -eq 0 ] && grep -q "^PASS unit_$(MUTANT_UNIT)" $(MUTANT_WORK)/$(TEST).log
else
	@seed=""; for entry in $(TESTS); do [ "$${entry%%:*}" = "$(TEST)" ] && seed=$${entry##*:}; done; \
	[ -n "$$seed" ] || { echo "unknown test $(TEST)"; exit 2; }; \
	$(MUTANT_WORK)/fa_tb --test $(TEST) --seed $$seed > $(MUTANT_WORK)/$(TEST).log 2>&1; status=$$?; \
	tail -n 3 $(MUTANT_WORK)/$(TEST).log; \
	[ $$status -eq 0 ] && grep -q "^PASS $(TEST)" $(MUTANT_WORK)/$(TEST).log
endif

# Table fill: the model's figures for every set, then the fill tests of the sets without a
# target. The ACL sets run in the test list.
FILL_SEEDS ?= 1 2 3
FILL_MODEL_RUNS := $(foreach seed,$(FILL_SEEDS),acl:$(seed)) firewall:1 ipchain:1 mac:1 mixed:1 udf:1
FILL_RUNS := firewall:t_fill_firewall:1 ipchain:t_fill_ipchain:1 mac:t_fill_mac:1 mixed:t_fill_mixed:1 udf:t_fill_udf:1

$(BUILD)/fa_fill: $(ROOT)/dv/gen/fa_fill_main.cpp $(MODEL_SRCS) $(TB_HDRS)
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -Wall $(TB_INCS) -o $@ $(ROOT)/dv/gen/fa_fill_main.cpp $(MODEL_SRCS)

fill:
	@$(MAKE) --no-print-directory build || { echo "Testbench build failed"; rm -f $(BUILD)/fa_tb; }
	@$(MAKE) --no-print-directory $(BUILD)/fa_fill || { echo "Fill tool build failed"; rm -f $(BUILD)/fa_fill; }
	@pass=0; fail=0; mkdir -p $(LOGS); \
	for run in $(FILL_MODEL_RUNS); do \
	  style=$${run%%:*}; seed=$${run##*:}; \
	  echo "Filling the model with the $$style set of seed $$seed"; \
	  if [ -x $(BUILD)/fa_fill ] && $(BUILD)/fa_fill --style $$style --seed $$seed > $(LOGS)/fa_fill_$${style}_$$seed.log 2>&1; then \
	    pass=$$((pass + 1)); tail -n 1 $(LOGS)/fa_fill_$${style}_$$seed.log; \
	  else fail=$$((fail + 1)); echo "FAIL fa_fill $$style seed $$seed"; fi; \
	done; \
	for run in $(FILL_RUNS); do \
	  rest=$${run#*:}; name=$${rest%%:*}; seed=$${rest##*:}; log=$(LOGS)/$${name}_$$seed.log; \
	  echo "Running $$name with seed $$seed"; \
	  if [ ! -x $(BUILD)/fa_tb ]; then fail=$$((fail + 1)); echo "FAIL $$name (testbench not built)"; continue; fi; \
	  if timeout $(TEST_TIMEOUT) $(BUILD)/fa_tb --test $$name --seed $$seed > $$log 2>&1 \
	     && grep -q "^PASS $$name" $$log; then \
	    pass=$$((pass + 1)); grep "slots in use" $$log | tail -n 1; tail -n 1 $$log; \
	  else \
	    fail=$$((fail + 1)); grep "slots in use" $$log | tail -n 1; grep -E "^(ERROR|%Error)" $$log | head -n 10; \
	    grep -E "^FAIL" $$log || echo "FAIL $$name (no verdict, see $$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD) $(SIM_BUILD) $(GATE_BUILD) $(FOUR_STATE_BUILD)
