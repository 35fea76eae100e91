# Synthesis and layout of one layout top at a time, for make pnr

PNR_DIR := $(BUILD)/pnr
PNR_MAX_CELLS := 40000
PNR_CORES := 3

# The layout tops: name, module, file list and the module's parameters. A cell_limit:N word
# among the parameters is the top's own cell limit, and never reaches synthesis or the
# equivalence check.
PNR_TABLE := syn/layout_tops.txt
PNR_UNITS := $(shell awk '$$1 !~ /^(#|$$)/ {print $$1}' $(PNR_TABLE))
pnr_row = $(shell awk -v name=$(1) '$$1 == name {print; exit}' $(PNR_TABLE))
pnr_module = $(word 2,$(call pnr_row,$(1)))
pnr_list = $(word 3,$(call pnr_row,$(1)))
pnr_fields = $(wordlist 4,99,$(call pnr_row,$(1)))
pnr_params = $(filter-out cell_limit:%,$(call pnr_fields,$(1)))
pnr_limit_words = $(filter cell_limit:%,$(call pnr_fields,$(1)))
pnr_limit = $(strip $(if $(call pnr_limit_words,$(1)), \
  $(patsubst cell_limit:%,%,$(call pnr_limit_words,$(1))),$(PNR_MAX_CELLS)))

# Each top is synthesized alone at the slow corner, with the RAMs left to their Liberty models
pnr_synth_cmd = mkdir -p $(PNR_DIR)/$(1)/synth \
  && printf '+incdir+rtl/common\n-f rtl/common/common.f\n-f %s\n' $(call pnr_list,$(1)) \
    >$(PNR_DIR)/$(1)/files.f \
  && SYNTH_TOP=$(call pnr_module,$(1)) SYNTH_PARAMS="$(call pnr_params,$(1))" SYNTH_RESET=rst_ni \
    SYNTH_LIST=$(PNR_DIR)/$(1)/files.f SYNTH_SDC=syn/constraints.sdc SYNTH_OUT=$(PNR_DIR)/$(1)/synth \
    SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(PNR_CORES) \
    gatesyn tools/synth.tcl >$(PNR_DIR)/$(1)/synth/synth.log 2>&1

# Cell count from the synthesis report, empty if the report lacks it
pnr_cells = awk '$$3 == "cells" {print $$1; exit}' $(PNR_DIR)/$(1)/synth/cells.rpt

# The flow copies the netlist instead of running Yosys, and every later stage runs in laypnr.
# The flow's own makefile is not safe under -j, so it runs one job even when make pnr runs
# several tops at once.
pnr_cmd = rm -rf $(PNR_DIR)/$(1)/flow && $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(call pnr_module,$(1)) \
  WORK_HOME=$(abspath $(PNR_DIR))/$(1)/flow OPENROAD_EXE=$$(command -v laypnr) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/$(1)/synth/$(call pnr_module,$(1)).v \
  NUM_CORES=$(PNR_CORES) >$(PNR_DIR)/$(1)/flow.log 2>&1

pnr_checks = $(PNR_DIR)/$(1)/flow/reports/asap7/$(call pnr_module,$(1))/base/6_route_checks.rpt \
  $(PNR_DIR)/$(1)/flow/logs/asap7/$(call pnr_module,$(1))/base/5_2_route.log

# One line per top in result: passed or failed, then the figures. Every top of the table must
# fit the flow, so one past its limit fails. A limit of the row's own is taken only for a top
# built at full size, and must be one number.
$(PNR_DIR)/%/result:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	limit='$(call pnr_limit,$*)'; \
	if [ -n "$(call pnr_limit_words,$*)" ] && [ -n "$(call pnr_params,$*)" ]; then \
	  echo "failed cell_limit with parameters" >$@; exit 1; fi; \
	case $$limit in ''|*[!0-9]*) echo "failed cell_limit not a number" >$@; exit 1;; esac; \
	if ! ( $(call pnr_synth_cmd,$*) ); then \
	  echo "failed synthesis" >$@; exit 1; fi; \
	cells=$$($(call pnr_cells,$*)); \
	if [ -z "$$cells" ]; then echo "failed no cell count" >$@; exit 1; fi; \
	if [ $$cells -gt $$limit ]; then \
	  echo "failed synth_cells $$cells over_limit 1 cell_limit $$limit" >$@; exit 1; fi; \
	echo "pnr: $* has $$cells cells (limit $$limit), layout log in $(PNR_DIR)/$*/flow.log"; \
	( $(call pnr_cmd,$*) ) && flow=passed || flow=failed; \
	seconds=$$(( $$(date +%s) - start )); \
	if syn/check_route.sh $(call pnr_checks,$*) >$@.checks && [ $$flow = passed ]; then \
	  verdict=passed; else verdict=failed; fi; \
	echo "$$verdict synth_cells $$cells flow $$flow seconds $$seconds $$(cat $@.checks)" >$@; \
	[ $$verdict = passed ]
