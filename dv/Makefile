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
TEST_TIMEOUT ?= 600

BUILD := $(ROOT)/build/harness
COV_BUILD := $(ROOT)/build/harness-cov
SIM_BUILD := $(ROOT)/build/harness-sim
LOGS := $(BUILD)/logs

# Design sources
RTL_DIR ?= $(ROOT)/rtl
RTL_ARGS := -F $(RTL_DIR)/fa_acl.f -F $(RTL_DIR)/fa_macros_sim.f $(ROOT)/dv/tests/backdoor.vlt
RTL_DEPS := $(RTL_DIR)/fa_acl.f $(RTL_DIR)/fa_macros_sim.f $(ROOT)/dv/tests/backdoor.vlt \
  $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh $(RTL_DIR)/macros/*.sv)

# Harness, tests, model and generator; files with their own main are left out
MODEL_CPPS := $(wildcard $(ROOT)/dv/model/*.cpp $(ROOT)/dv/gen/*.cpp)
MODEL_SRCS := $(filter-out $(shell grep -l "int main" $(MODEL_CPPS) /dev/null),$(MODEL_CPPS))
TB_SRCS := $(wildcard $(ROOT)/dv/harness/*.cpp $(ROOT)/dv/tests/*.cpp) $(MODEL_SRCS)
TB_HDRS := $(wildcard $(ROOT)/dv/harness/*.h $(ROOT)/dv/tests/*.h) \
           $(wildcard $(ROOT)/dv/model/*.h $(ROOT)/dv/gen/*.h)
TB_INCS := -I$(ROOT)/dv/harness -I$(ROOT)/dv/tests -I$(ROOT)/dv/model -I$(ROOT)/dv/gen

# Random initial values are drawn at run time from the test seed
VERILATE_FLAGS := --cc --exe --build -j $(JOBS) --top-module fa_acl_top \
  --assert --x-assign unique --x-initial unique \
  -CFLAGS "-std=c++17 -O1 $(TB_INCS)" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
  -o fa_tb

# Test list, name:seed
TESTS := t_smoke:101 t_fields:102 t_ipv6:103 t_tcam_priority:104 t_default:105 \
  t_ranges:106 t_backpressure_cmds:107 t_parity_slot:108 t_parity_two:109 \
  t_parity_action:110 t_latency:111 t_throughput:112 t_guard:113 t_reset:114 \
  t_apb:115 t_random:116 t_scrub:117 t_counters:118 t_counter_race:119 \
  t_counter_saturation:120 t_counter_parity:121 t_policer:122 t_policer_burst:123 \
  t_policer_read:124 t_dscp_color:125 \
  t_place_ranges:301 t_place_range_limit:302 t_place_wildcards:303 t_place_v6_ports:304 \
  t_place_four_moves:305 t_place_five_moves:306 t_place_delete_moved:307 t_place_v6_moves:308 \
  t_place_parity_modify:309 t_place_parity_insert:310 t_place_status:311 t_place_random:312 \
  t_place_reset:313 t_place_churn:314 t_place_count_max:315 t_place_counter_clear:316 \
  t_place_backtrack:317 t_place_move_upset:318 t_insert_time:126 \
  t_fill_acl_1:1 t_fill_acl_2:2 t_fill_acl_3:3

SELFTEST_SRC := $(wildcard $(ROOT)/dv/model/model_selftest.cpp)

.PHONY: build test coverage sim clean mutant-build mutant-run unit-counter unit-policer fill

build: $(BUILD)/fa_tb

$(BUILD)/fa_tb: $(RTL_DEPS) $(TB_SRCS) $(TB_HDRS)
	@echo "Building the testbench in $(BUILD)"
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATE_FLAGS) --Mdir $(BUILD)/obj $(RTL_ARGS) $(TB_SRCS)
	cp $(BUILD)/obj/fa_tb $@

$(BUILD)/model_selftest: $(SELFTEST_SRC) $(MODEL_SRCS) $(TB_HDRS)
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -Wall $(TB_INCS) -o $@ $(SELFTEST_SRC) $(MODEL_SRCS)

# Run one list of tests with one binary, counting a missing binary as failures
define run_tests
	pass=0; fail=0; mkdir -p $(3); \
	if [ -n "$(SELFTEST_SRC)" ] && $(MAKE) --no-print-directory $(BUILD)/model_selftest; then \
	  if timeout $(TEST_TIMEOUT) $(BUILD)/model_selftest > $(3)/model_selftest.log 2>&1; then \
	    pass=$$((pass + 1)); echo "PASS model_selftest"; \
	  else fail=$$((fail + 1)); tail -n 20 $(3)/model_selftest.log; echo "FAIL model_selftest"; fi; \
	else fail=$$((fail + 1)); echo "FAIL model_selftest (not built)"; fi; \
	if [ -n "$(4)" ]; then \
	  for unit in counter policer; do \
	    if timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory unit-$$unit; then \
	      pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  done; \
	  echo "Running t_smoke with seed 101 on the second simulator"; \
	  if timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory sim > $(3)/sim_t_smoke.log 2>&1 \
	     && grep -q "^PASS t_smoke" $(3)/sim_t_smoke.log; then \
	    pass=$$((pass + 1)); echo "PASS t_smoke on the second simulator"; \
	  else fail=$$((fail + 1)); tail -n 20 $(3)/sim_t_smoke.log; echo "FAIL t_smoke on the second simulator"; fi; \
	fi; \
	for entry in $(TESTS); do \
	  name=$${entry%%:*}; seed=$${entry##*:}; log=$(3)/$$name.log; \
	  echo "Running $$name with seed $$seed"; \
	  if [ ! -x $(1) ]; then fail=$$((fail + 1)); echo "FAIL $$name (testbench not built)"; continue; fi; \
	  if timeout $(TEST_TIMEOUT) $(1) --test $$name --seed $$seed $(2) > $$log 2>&1 \
	     && grep -q "^PASS $$name" $$log; then \
	    pass=$$((pass + 1)); tail -n 1 $$log; \
	  else \
	    fail=$$((fail + 1)); grep -E "^(ERROR|%Error)" $$log | head -n 10; \
	    grep -E "^FAIL" $$log || echo "FAIL $$name (no verdict, see $$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

test:
	@$(MAKE) --no-print-directory build || { echo "Testbench build failed"; rm -f $(BUILD)/fa_tb; }
	@$(call run_tests,$(BUILD)/fa_tb,,$(LOGS),sim)

coverage:
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/fa_tb
	@$(VERILATOR) $(VERILATE_FLAGS) --coverage-line --coverage-user --Mdir $(COV_BUILD)/obj \
	  $(RTL_ARGS) $(TB_SRCS) && cp $(COV_BUILD)/obj/fa_tb $(COV_BUILD)/fa_tb \
	  || echo "Coverage build failed"
	@rm -f $(COV_BUILD)/logs/*.dat
	@$(call run_tests,$(COV_BUILD)/fa_tb,--coverage-file $(COV_BUILD)/logs/$$name.dat,$(COV_BUILD)/logs); \
	status=$$?; \
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_BUILD)/logs/*.dat && \
	$(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat && \
	awk -F'[:,]' '/^DA:/ {lines++; if ($$3 > 0) hit++} \
	  /^BRDA:/ {branches++; if ($$5 != "-" && $$5 > 0) taken++} \
	  END { if (lines == 0 || branches == 0) { print "No line or branch coverage data"; exit 1 } \
	        printf "Lines %d of %d (%.1f%%)\n", hit, lines, 100 * hit / lines; \
	        printf "Branches %d of %d (%.1f%%)\n", taken, branches, 100 * taken / branches }' \
	  $(COV_BUILD)/merged.info || status=1; \
	echo "Cover points:"; \
	grep v_user $(COV_BUILD)/merged.dat | tr '\001\002' '|=' | \
	  sed -E "s/.*\|h=([^']*)' ([0-9]+)$$/  \1 \2/"; \
	exit $$status

sim:
	@rm -rf $(SIM_BUILD)
	@mkdir -p $(SIM_BUILD)
	$(SIM_VERILATE) $(VERILATE_FLAGS) --Mdir $(SIM_BUILD)/obj $(RTL_ARGS) $(TB_SRCS)
	$(SIM_BUILD)/obj/fa_tb --test t_smoke --seed 101

# Counter unit testbench
UNIT_COUNTER_BUILD := $(BUILD)/unit-counter
UNIT_COUNTER_SEED ?= 201
UNIT_COUNTER_SRCS := $(RTL_DIR)/fa_pkg.sv $(RTL_DIR)/fa_ram_1r1w.sv \
  $(RTL_DIR)/macros/fakeregfile_128x64.sv $(RTL_DIR)/fa_counter.sv \
  $(ROOT)/dv/unit/counter/tb_counter.sv

unit-counter:
	@echo "Running unit_counter with seed $(UNIT_COUNTER_SEED)"
	@mkdir -p $(UNIT_COUNTER_BUILD)
	@if $(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) \
	     --top-module tb_counter -I$(RTL_DIR) --Mdir $(UNIT_COUNTER_BUILD)/obj -o tb_counter \
	     $(UNIT_COUNTER_SRCS) > $(UNIT_COUNTER_BUILD)/build.log 2>&1; then \
	  timeout $(TEST_TIMEOUT) $(UNIT_COUNTER_BUILD)/obj/tb_counter +seed=$(UNIT_COUNTER_SEED) \
	    > $(UNIT_COUNTER_BUILD)/unit_counter.log 2>&1; \
	  grep -E "^(ERROR|%Error)" $(UNIT_COUNTER_BUILD)/unit_counter.log | head -n 10; \
	  grep -q "^PASS unit_counter" $(UNIT_COUNTER_BUILD)/unit_counter.log && echo "PASS unit_counter" \
	    || { echo "FAIL unit_counter (see $(UNIT_COUNTER_BUILD)/unit_counter.log)"; exit 1; }; \
	else tail -n 20 $(UNIT_COUNTER_BUILD)/build.log; echo "FAIL unit_counter (not built)"; exit 1; fi

# Policer unit testbench
UNIT_POLICER_BUILD := $(BUILD)/unit-policer
UNIT_POLICER_SEED ?= 202
UNIT_POLICER_SRCS := $(RTL_DIR)/fa_pkg.sv $(RTL_DIR)/fa_ram_1r1w.sv \
  $(RTL_DIR)/macros/fakeregfile_128x64.sv $(RTL_DIR)/fa_policer_refill.sv \
  $(RTL_DIR)/fa_policer_loop.sv $(RTL_DIR)/fa_policer.sv $(ROOT)/dv/unit/policer/tb_policer.sv

# The testbench forces the policer's time register to skip long idle times, which Verilator
# reports as a second driver of it
unit-policer:
	@echo "Running unit_policer with seed $(UNIT_POLICER_SEED)"
	@mkdir -p $(UNIT_POLICER_BUILD)
	@if $(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) \
	     -Wno-MULTIDRIVEN \
	     --top-module tb_policer -I$(RTL_DIR) --Mdir $(UNIT_POLICER_BUILD)/obj -o tb_policer \
	     $(UNIT_POLICER_SRCS) > $(UNIT_POLICER_BUILD)/build.log 2>&1; then \
	  timeout $(TEST_TIMEOUT) $(UNIT_POLICER_BUILD)/obj/tb_policer +seed=$(UNIT_POLICER_SEED) \
	    > $(UNIT_POLICER_BUILD)/unit_policer.log 2>&1; \
	  grep -E "^(ERROR|%Error)" $(UNIT_POLICER_BUILD)/unit_policer.log | head -n 10; \
	  grep -q "^PASS unit_policer" $(UNIT_POLICER_BUILD)/unit_policer.log && echo "PASS unit_policer" \
	    || { echo "FAIL unit_policer (see $(UNIT_POLICER_BUILD)/unit_policer.log)"; exit 1; }; \
	else tail -n 20 $(UNIT_POLICER_BUILD)/build.log; echo "FAIL unit_policer (not built)"; exit 1; fi

# Build and run one test on a mutated copy of the design
mutant-build:
	@test -n "$(WORK_DIR)" || { echo "WORK_DIR must be set"; exit 2; }
	@$(MAKE) --no-print-directory $(WORK_DIR)/fa_tb BUILD=$(WORK_DIR)

mutant-run:
	@seed=""; for entry in $(TESTS); do [ "$${entry%%:*}" = "$(TEST)" ] && seed=$${entry##*:}; done; \
	[ -n "$$seed" ] || { echo "unknown test $(TEST)"; exit 2; }; \
	$(WORK_DIR)/fa_tb --test $(TEST) --seed $$seed > $(WORK_DIR)/$(TEST).log 2>&1; status=$$?; \
	tail -n 3 $(WORK_DIR)/$(TEST).log; \
	[ $$status -eq 0 ] && grep -q "^PASS $(TEST)" $(WORK_DIR)/$(TEST).log

# Table fill: the model's figures for every set, then the fill test of the firewall and
# IP-chain sets. The ACL sets run in the test list.
FILL_SEEDS ?= 1 2 3
FILL_MODEL_RUNS := $(foreach seed,$(FILL_SEEDS),acl:$(seed)) firewall:1 ipchain:1
FILL_RUNS := firewall:t_fill_firewall:1 ipchain:t_fill_ipchain:1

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
	rm -rf $(BUILD) $(COV_BUILD) $(SIM_BUILD)
