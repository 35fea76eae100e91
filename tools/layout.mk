# Synthesis and layout of one unit at a time, for make pnr

PNR_DIR := $(BUILD)/pnr
PNR_MAX_CELLS := 40000
PNR_CORES := 3
PNR_UNITS := $(sort $(filter-out common,$(notdir $(basename $(wildcard rtl/*/*.f)))))

pnr_list = $(firstword $(wildcard rtl/*/$(1).f))

# Each unit is synthesized alone at the slow corner, with the RAMs left to their Liberty models
pnr_synth_cmd = mkdir -p $(PNR_DIR)/$(1)/synth \
  && printf '+incdir+rtl/common\n-f rtl/common/common.f\n-f %s\n' $(call pnr_list,$(1)) \
    >$(PNR_DIR)/$(1)/files.f \
  && SYNTH_TOP=tsk_$(1) SYNTH_RESET=rst_ni SYNTH_LIST=$(PNR_DIR)/$(1)/files.f \
    SYNTH_SDC=syn/constraints.sdc SYNTH_OUT=$(PNR_DIR)/$(1)/synth SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" \
    SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(PNR_CORES) gatesyn tools/synth.tcl \
    >$(PNR_DIR)/$(1)/synth/synth.log 2>&1

# Cell count from the synthesis report, empty if the report lacks it
pnr_cells = awk '$$3 == "cells" {print $$1; exit}' $(PNR_DIR)/$(1)/synth/cells.rpt

# The flow copies the netlist instead of running Yosys, and every later stage runs in laypnr
pnr_cmd = rm -rf $(PNR_DIR)/$(1)/flow && $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=tsk_$(1) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1)/flow \
  OPENROAD_EXE=$$(command -v laypnr) SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$(1)/synth/tsk_$(1).v \
  NUM_CORES=$(PNR_CORES) >$(PNR_DIR)/$(1)/flow.log 2>&1

pnr_checks = $(PNR_DIR)/$(1)/flow/reports/asap7/tsk_$(1)/base/6_route_checks.rpt \
  $(PNR_DIR)/$(1)/flow/logs/asap7/tsk_$(1)/base/5_2_route.log

# One line per unit in result: passed, failed or skipped, then the figures
$(PNR_DIR)/%/result:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if ! ( $(call pnr_synth_cmd,$*) ); then \
	  echo "failed synthesis" >$@; exit 1; fi; \
	cells=$$($(call pnr_cells,$*)); \
	if [ -z "$$cells" ]; then echo "failed no cell count" >$@; exit 1; fi; \
	if [ $$cells -gt $(PNR_MAX_CELLS) ]; then echo "skipped synth_cells $$cells" >$@; exit 0; fi; \
	echo "pnr: $* has $$cells cells, layout log in $(PNR_DIR)/$*/flow.log"; \
	( $(call pnr_cmd,$*) ) && flow=passed || flow=failed; \
	seconds=$$(( $$(date +%s) - start )); \
	if syn/check_route.sh $(call pnr_checks,$*) >$@.checks && [ $$flow = passed ]; then \
	  verdict=passed; else verdict=failed; fi; \
	echo "$$verdict synth_cells $$cells flow $$flow seconds $$seconds $$(cat $@.checks)" >$@; \
	[ $$verdict = passed ]
