# Layout and equivalence commands

PNR_DIR     = $(BUILD_DIR)/pnr
EQUIV_DIR   = $(BUILD_DIR)/equiv
PNR_CONFIG  = $(ROOT)/syn/pnr/config.mk
PNR_CHECK   = $(PYTHON) $(ROOT)/syn/pnr/check_layout.py
PNR_CORES   ?= 4
PNR_TIMEOUT ?= 3600
EQUIV_WALL  ?= 1800

TOOLS_PNR = $(GATESYN) $(LAYPNR) $(EQCHECK) $(PYTHON)

# The stock flow wants the router by its full path
LAYPNR_EXE = $(shell command -v $(LAYPNR))

# Synthesis of one unit for layout, keeping the inner stages for eqcheck
pnr_synth = SYNTH_TOP=$(1) SYNTH_FILELIST=$(DESIGN_LIST) SYNTH_SDC=$(SDC) SYNTH_OUT=$(PNR_DIR)/$(1)/synth \
  SYNTH_STAGES=$(PNR_DIR)/$(1)/synth/stages SYNTH_PARAMS="$(PNR_PARAMS_$(1))" \
  SYNTH_LIBS="$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
  SYNTH_THREADS=$(PNR_CORES) timeout $(STEP_TIMEOUT) \
  $(GATESYN) --run-record $(PNR_DIR)/$(1)/synth/record.json $(SYNTH_SCRIPT)
pnr_synth_check = $(PYTHON) $(TOOLS_DIR)/run_record.py --step synthesis \
  $(PNR_DIR)/$(1)/synth/record.json $(PNR_DIR)/$(1)/synth/synth.log

# The stock OpenROAD-flow-scripts with laypnr in place of openroad
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL timeout $(PNR_TIMEOUT) $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(PNR_DIR)/$(1) \
  SYNTH_NETLIST_FILES=$(PNR_DIR)/$(1)/synth/$(1).v \
  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES)

# Routed netlist of one unit
pnr_netlist = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v

EQUIV_CMD = bash $(TOOLS_DIR)/equiv.sh

.PHONY: check-pnr-tools

check-pnr-tools:
	@for program in $(TOOLS_PNR); do \
	  command -v $$program > /dev/null 2>&1 || { echo "tools: FAIL: $$program is not installed"; exit 1; }; \
	done
	@[ -f "$(FLOW_HOME)/Makefile" ] || { echo "tools: FAIL: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }

pnr-%: lists check-pnr-tools
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr: $* synthesis at the slow corner$(if $(PNR_PARAMS_$*), with $(PNR_PARAMS_$*))"
	@start=$$(date +%s); \
	  $(call pnr_synth,$*) > $(PNR_DIR)/$*/synth/synth.log 2>&1; status=$$?; \
	  $(call pnr_synth_check,$*) --exit-code $$status --warnings report || exit 1; \
	  echo "pnr: $* layout on $(PNR_CORES) cores, log in $(PNR_DIR)/$*/flow.log"; \
	  $(call pnr_flow,$*) > $(PNR_DIR)/$*/flow.log 2>&1; status=$$?; \
	  echo "pnr: $* took $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ]; then tail -n 20 $(PNR_DIR)/$*/flow.log; echo "pnr: FAIL: $* flow exited with $$status"; fi; \
	  $(PNR_CHECK) --unit $* --work $(PNR_DIR)/$* --summary $(PNR_DIR)/$*/summary.json && [ $$status -eq 0 ]

equiv-%: check-pnr-tools
	@EQUIV_TOP=$* EQUIV_PARAMS="$(PNR_PARAMS_$*)" EQUIV_FILELIST=$(DESIGN_LIST) EQUIV_NETLIST=$(call pnr_netlist,$*) \
	  EQUIV_STAGES=$(PNR_DIR)/$*/synth/stages EQUIV_OUT=$(EQUIV_DIR)/$* EQUIV_WALL=$(EQUIV_WALL) \
	  EQUIV_LIBS="$(ASAP7_CELL_LIBS)" EQUIV_MODELS="$(MACRO_MODELS)" \
	  GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQUIV_THREADS=$(PNR_CORES) $(EQUIV_CMD)
