# Torsk-L1T lint, tests, elaboration, synthesis and layout

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
SEED ?= 1
TEST_TIMEOUT ?= 1800
NPROC := $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow

include tools/tools.mk
-include dv/top/harness.mk

# Slow corner libraries and the cells the platform keeps out
ASAP7_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIBS)/asap7sc7p5t_, AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros, modelled for simulation and lint
MACRO_MODELS := $(shell cat rtl/macros_sim.f)
MACROS := $(notdir $(basename $(MACRO_MODELS)))
MACRO_LIBS := $(addprefix $(ASAP7_LIBS)/,$(addsuffix .lib,$(MACROS)))

# A unit is a folder of rtl/ with file lists of its own
UNITS := $(filter-out common lint top,$(sort $(notdir $(patsubst %/,%,$(dir $(wildcard rtl/*/*.f))))))
unit_lists = $(wildcard rtl/$(1)/*.f)

# Its tops are the modules of the folder that the top instantiates, or tsk_<unit> and tsk_<list>
TOP_SOURCE := rtl/top/tsk_top.sv
INSTANCE_LINE := s/^ *(tsk_[a-z0-9_]+) +(\#|[a-z_][a-z0-9_]* *\().*/\1/p
TOP_INSTANCES := $(if $(wildcard $(TOP_SOURCE)),$(shell sed -En '$(INSTANCE_LINE)' $(TOP_SOURCE)))
unit_tops = $(foreach module,$(sort $(TOP_INSTANCES) tsk_$(1) \
  $(addprefix tsk_,$(notdir $(basename $(call unit_lists,$(1)))))), \
  $(if $(wildcard rtl/$(1)/$(module).sv),$(module)))

# The whole design is built once the top and every unit list it names are there
TOP_LISTS := $(shell sed -n 's/^-f *//p' rtl/tsk_top.f)
TOP_MISSING := $(filter-out $(wildcard $(TOP_LISTS) $(TOP_SOURCE)),$(TOP_LISTS) $(TOP_SOURCE))

COMMON_FILES := +incdir+rtl/common -f rtl/common/common.f
WRAP_FILES := $(COMMON_FILES) rtl/lint/tsk_common_wrap.sv
LINT_FILES_tsk_common_wrap := $(WRAP_FILES) -f rtl/macros_sim.f
LINT_FILES_tsk_top := -f rtl/tsk_top.f -f rtl/macros_sim.f
$(foreach unit,$(UNITS),$(foreach module,$(call unit_tops,$(unit)), \
  $(eval LINT_FILES_$(module) := $(COMMON_FILES) -f rtl/macros_sim.f \
    $(addprefix -f ,$(call unit_lists,$(unit))))))
# The reduced-size layout wrappers of syn/, each with its own file list
LAYOUT_WRAPPERS := $(patsubst syn/%.f,tsk_%,$(wildcard syn/*_layout.f))
$(foreach module,$(LAYOUT_WRAPPERS),$(eval LINT_FILES_$(module) := $(COMMON_FILES) \
  -f rtl/macros_sim.f -f syn/$(module:tsk_%=%).f))
LINT_TOPS := $(strip tsk_common_wrap $(foreach unit,$(UNITS),$(call unit_tops,$(unit))) \
  $(LAYOUT_WRAPPERS) $(if $(TOP_MISSING),,tsk_top))

ELAB_TOP := $(if $(TOP_MISSING),tsk_common_wrap,tsk_top)
ELAB_FILES := $(if $(TOP_MISSING),$(WRAP_FILES),-f rtl/tsk_top.f)

# Parameters out of range as module:NAME=VALUE:check. Lint and the elaboration check must stop
# on each of them with the failure of that check.
BOUND_CASES := $(if $(TOP_MISSING),,tsk_top:OUT_LATENCY=100:a_latency_min \
  tsk_top:OUT_LATENCY=265:a_latency_max) tsk_out:OutOffset=3:a_offset_min \
  tsk_out:OutOffset=330:a_offset_slots tsk_out:OutOffset=501:a_offset_time
case_module = $(word 1,$(subst :, ,$(1)))
case_setting = $(word 2,$(subst :, ,$(1)))
case_check = $(word 3,$(subst :, ,$(1)))
case_log = $(BUILD)/$(1)/bounds/$(call case_module,$(2)).$(subst =,_,$(call case_setting,$(2)))

# A shell function that runs the command after a log and a check name, and returns 0 only if
# the command fails with that check's message
REFUSED := refused() { log=$$1; check=$$2; shift 2; \
  if "$$@" >$$log 2>&1; then echo "$$log: accepted, $$check did not stop it" >&2; return 1; fi; \
  grep -q "elaboration check $$check failed" $$log \
    || { echo "$$log: stopped, but not by $$check" >&2; return 1; }; }

# Verilator stops at a failed elaboration check at once only if it is an error, and only after
# the whole lint if it is a warning
lint_verilator = verilator --lint-only -Wall -Werror-USERFATAL rtl/lint/verilator.vlt \
  $(LINT_FILES_$(1)) --top-module $(1)
lint_slang = slang -q -Wextra -Werror --top $(1) $(LINT_FILES_$(1))

lint_bound = refused $(call case_log,lint,$(1)).verilator.log $(call case_check,$(1)) \
    $(call lint_verilator,$(call case_module,$(1))) -G$(call case_setting,$(1)) \
    || failed="$$failed verilator:$(1)"; \
  refused $(call case_log,lint,$(1)).slang.log $(call case_check,$(1)) \
    $(call lint_slang,$(call case_module,$(1))) -G$(call case_setting,$(1)) \
    || failed="$$failed slang:$(1)";

# The elaboration check reads the macro models apart, so they leave the file list
elab_bound = refused $(call case_log,elab,$(1)).log $(call case_check,$(1)) \
    $(call elab_cmd,$(call case_module,$(1)),$(subst -f rtl/macros_sim.f,, \
    $(LINT_FILES_$(call case_module,$(1)))),$(MACRO_MODELS),$(call case_setting,$(1))) \
    || failed="$$failed $(1)";

# Tests
UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TOP_TEST_LIST := dv/top/tests.txt
TOP_TESTS := $(if $(wildcard $(TOP_TEST_LIST)), \
  $(shell awk '$$1 !~ /^(#|$$)/ {print $$1}' $(TOP_TEST_LIST)))
TEST_IDS := $(strip $(addprefix unit/,$(UNIT_TESTS)) $(addprefix top/,$(TOP_TESTS)))
RESULTS := $(BUILD)/test/$(SIM)
PASS_LINE := ^[A-Za-z_]*:? *[0-9]+ passed, 0 failed
top_seed = $(shell awk '$$1 == "$(1)" {print $$2; exit}' $(TOP_TEST_LIST))

SIM_TOOL_verilator := verilator
VERILATOR_DIR = $(BUILD)/sim/verilator/unit/$(1)
sim_unit_verilator = mkdir -p $(VERILATOR_DIR) && verilator --binary --timing --assert \
  -Wno-fatal -Werror-USERFATAL -f dv/unit/$(1)/tb.f $(wildcard dv/unit/$(1)/*.c) \
  --top-module tb_$(1) -Mdir $(VERILATOR_DIR) -o Vtb \
  && timeout $(TEST_TIMEOUT) $(VERILATOR_DIR)/Vtb +verilator+seed+$(SEED)

ifeq ($(SIM_TOOL_$(SIM)),)
  $(error SIM must be one of $(patsubst SIM_TOOL_%,%,$(filter SIM_TOOL_%,$(.VARIABLES))))
endif

need = @for tool in $(1); do command -v $$tool >/dev/null \
  || { echo "$$tool not found on PATH" >&2; exit 1; }; done

.PHONY: all check-tools lint lint-format lint-bounds test elab synth pnr clean mutants formal

all: lint test elab

check-tools:
	$(call need,verilator slang verible-verilog-format timeout $(SIM_TOOL_$(SIM)) $(ELAB_TOOL))
	@echo "tools: all found"

lint:
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target lint-format \
	  $(addprefix lint-,$(LINT_TOPS)) lint-bounds
	$(if $(TOP_MISSING),@echo "lint: tsk_top is left out until these exist: $(TOP_MISSING)")

lint-bounds:
	$(call need,verilator slang)
	@mkdir -p $(BUILD)/lint/bounds
	@$(REFUSED); failed=; $(foreach case,$(BOUND_CASES),$(call lint_bound,$(case))) \
	if [ -n "$$failed" ]; then echo "lint-bounds: not refused:$$failed" >&2; exit 1; fi
	@echo "lint-bounds: Verilator and slang refused all $(words $(BOUND_CASES)) cases out of range"

# Every source must come out of the formatter unchanged. --verify is not used, because it
# passes a file that does not parse or that the formatter gave up on. The formatter moves a
# declaration of a named type that follows an `include to column 0 when its alignment group
# is left flush left, so a second pass keeps the spacing inside every alignment group, which
# indents each row from the syntax tree. Such a row then fails one pass or the other, and a
# label above it cures that. Some such rows pass both, an instance among them, so a row of a
# .sv file that begins in column 0 must also open or close a design unit or stand at its top
# level. A file that switches the formatter off fails.
FORMAT_SOURCES = $(shell find rtl dv syn -name '*.sv' -o -name '*.svh' | sort)
FORMAT_GROUPS := assignment_statement case_items class_member_variable distribution_items \
  enum_assignment_statement formal_parameters module_net_variable named_parameter named_port \
  port_declarations struct_union_members
FORMAT_KEEP_SPACING := $(FORMAT_GROUPS:%=--%_alignment=preserve)
FORMAT_TOP_LEVEL := module|endmodule|package|endpackage|interface|endinterface|program|endprogram|class|endclass|bind|import|typedef|function|endfunction|task|endtask|localparam|parameter

lint-format:
	$(call need,verible-verilog-format cmp mktemp)
	@sources="$(FORMAT_SOURCES)"; [ -n "$$sources" ] || { echo "lint-format: no sources" >&2; exit 1; }; \
	formatted=$$(mktemp); trap 'rm -f $$formatted' EXIT; \
	unformatted=; for file in $$sources; do \
	  if grep -Hn 'verilog_format: *off' $$file >&2; then unformatted="$$unformatted $$file"; continue; fi; \
	  for options in '' '$(FORMAT_KEEP_SPACING)'; do \
	    if ! verible-verilog-format --failsafe_success=false $$options $$file >$$formatted; then \
	      unformatted="$$unformatted $$file"; break; \
	    elif ! cmp -s $$file $$formatted; then \
	      echo "$$file:" >&2; diff $$file $$formatted | head -n 8 >&2 || true; \
	      unformatted="$$unformatted $$file"; break; \
	    fi; \
	  done; \
	  case $$file in *.sv) \
	    if grep -HnE '^[A-Za-z_]' $$file | grep -vE ':[0-9]+:($(FORMAT_TOP_LEVEL))\b' >&2; then \
	      unformatted="$$unformatted $$file"; fi ;; \
	  esac; \
	done; \
	if [ -n "$$unformatted" ]; then echo "not formatted:$$unformatted" >&2; exit 1; fi

lint-%:
	$(call need,verilator slang)
	$(call lint_verilator,$*)
	$(call lint_slang,$*)

test:
	$(call need,$(SIM_TOOL_$(SIM)) timeout)
	@rm -rf $(RESULTS)
	$(if $(TEST_IDS),@$(MAKE) --no-print-directory -k -j$(NPROC) \
	  $(addprefix $(RESULTS)/,$(addsuffix .result,$(TEST_IDS))) 2>&1 \
	  | grep -v 'not remade because of errors' || true)
	@dv/summary.sh $(RESULTS) $(TEST_IDS)

$(RESULTS)/unit/%.result:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if ( $(call sim_unit_$(SIM),$*) ) >$(@:.result=.log) 2>&1 \
	  && grep -Eq '$(PASS_LINE)' $(@:.result=.log); then verdict=passed; else verdict=failed; fi; \
	echo "$$verdict $$(( $$(date +%s) - start ))" >$@

$(RESULTS)/top/%.result: $(TOP_HARNESS_BIN)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if [ -n "$(TOP_HARNESS_BIN)" ] && timeout $(TEST_TIMEOUT) $(TOP_HARNESS_BIN) --test $* \
	  --seed $(call top_seed,$*) >$(@:.result=.log) 2>&1; then verdict=passed; else verdict=failed; fi; \
	echo "$$verdict $$(( $$(date +%s) - start ))" >$@

elab:
	$(call need,$(ELAB_TOOL))
	@mkdir -p $(BUILD)/elab
	$(call elab_cmd,$(ELAB_TOP),$(ELAB_FILES),$(MACRO_MODELS)) >$(BUILD)/elab/$(ELAB_TOP).log 2>&1 \
	  || { cat $(BUILD)/elab/$(ELAB_TOP).log; exit 1; }
	@echo "elab: $(ELAB_TOP) has no latch, loop, undriven or multiply driven net"
	@mkdir -p $(BUILD)/elab/bounds
	@$(REFUSED); failed=; $(foreach case,$(BOUND_CASES),$(call elab_bound,$(case))) \
	if [ -n "$$failed" ]; then echo "elab: not refused:$$failed" >&2; exit 1; fi
	@echo "elab: all $(words $(BOUND_CASES)) cases out of range were refused"

# The whole design. It fails unless every bit of a three-copy register ends as three flops.
synth:
	$(call need,$(SYNTH_TOOL))
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/tmr.rpt
	$(synth_cmd) 2>&1 | tee $(BUILD)/synth/synth.log
	@cat $(BUILD)/synth/area.rpt $(BUILD)/synth/slack.rpt $(BUILD)/synth/endpoints.rpt
	@head -12 $(BUILD)/synth/fanout.rpt
	@tail -n 2 $(BUILD)/synth/tmr.rpt
	@grep -qx 'verdict passed' $(BUILD)/synth/tmr.rpt \
	  || { echo "synth: not every three-copy bit has three flops, see $(BUILD)/synth/tmr.rpt" >&2; exit 1; }

# Every layout top of syn/layout_tops.txt is synthesized and laid out on its own, or only the
# ones LAYOUT_TOPS names
pnr:
	$(call need,$(SYNTH_TOOL) $(PNR_TOOL))
	@rm -f $(foreach top,$(or $(LAYOUT_TOPS),$(PNR_UNITS)),$(PNR_DIR)/$(top)/result)
	@$(MAKE) --no-print-directory -k $(foreach top,$(or $(LAYOUT_TOPS),$(PNR_UNITS)),$(PNR_DIR)/$(top)/result) \
	  || true
	@syn/pnr_summary.sh $(PNR_DIR) $(or $(LAYOUT_TOPS),$(PNR_UNITS))

# Mutants of the units in dv/mutants/units.txt, each on its own copy of rtl/, and the proofs
# of the survivors in dv/mutants/equivalent.txt
mutants:
	$(call need,$(SIM_TOOL_$(SIM)) timeout $(SYNTH_TOOL) $(EQUIV_TOOL) yosys yosys-abc sby)
	@BUILD=$(BUILD) $(mutant_checker_env) dv/mutants/run.sh \
	  $$(grep -Ev '^[[:space:]]*(#|$$)' dv/mutants/units.txt)

# Proofs, one .sby per property group, every task of each must pass
FORMAL_JOBS := $(sort $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_DIR := $(abspath $(BUILD))/formal
# The exchange proof, with a copy of the strap per byte of each lane, took 575 s on a machine
# loaded with synthesis and layouts
FORMAL_TIMEOUT ?= 900

formal:
	$(call need,sby yosys yosys-smtbmc yices-smt2 timeout)
	@mkdir -p $(FORMAL_DIR)
	@failed=; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  start=$$(date +%s); \
	  if (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_DIR)/$$name $$job) \
	    >$(FORMAL_DIR)/$$name.log 2>&1; then verdict=passed; \
	  else verdict=failed; failed="$$failed $$name"; fi; \
	  echo "formal: $$name $$verdict in $$(( $$(date +%s) - start )) s"; \
	  grep -h 'summary: *\(successful\|failed\|counterexample\)' $(FORMAL_DIR)/$$name.log || true; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed" >&2; exit 1; fi

clean:
	rm -rf $(BUILD)

# Line and branch coverage of the RTL, measured with Verilator over the unit and top tests.
# The top tests come first so that the long top build starts at once.
COV := $(BUILD)/cov
COV_TARGET ?= 90
COV_POINTS := dv/coverage/tsk_cover_points.sv
COV_FLAGS := --coverage-line --coverage-user

# The unit tests run for seconds, so their large coverage models and the simulator's own
# library are compiled without optimization. The top model is compiled at -O1 to shorten its
# build.
COV_UNIT_CFLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
COV_TOP_CFLAGS := -CFLAGS -O1
COV_TOP_BIN := $(COV)/top/build/Vtsk_top
COV_TOP_TESTS := $(filter-out model_selftest,$(TOP_TESTS))

# A chip test runs four blocks, and each writes a file named after it. upset_chip is one too,
# named with the upset tests so that it runs on their harness
COV_CHIP_TESTS := $(filter chip_% upset_chip,$(COV_TOP_TESTS))
COV_BLOCKS := A B C D
COV_DATA := $(foreach test,$(filter-out $(COV_CHIP_TESTS),$(COV_TOP_TESTS)), \
    $(COV)/top/$(test)/coverage.dat) \
  $(foreach test,$(COV_CHIP_TESTS),$(foreach block,$(COV_BLOCKS), \
    $(COV)/top/$(test)/coverage_$(block).dat)) \
  $(foreach test,$(UNIT_TESTS),$(COV)/unit/$(test)/coverage.dat)

.PHONY: coverage

coverage:
	$(call need,verilator verilator_coverage timeout)
	@rm -rf $(COV_DATA) $(COV)/report
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -s -k -j$(NPROC) $(COV_DATA) || true; \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s"
	@dv/coverage/report.sh $(COV) $(COV_TARGET) $(COV_DATA)

# A failing test still counts, and the report names it
$(COV)/unit/%/coverage.dat:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	verilator --binary --timing --assert $(COV_FLAGS) $(COV_UNIT_CFLAGS) \
	  -Wno-fatal -Werror-USERFATAL -f dv/unit/$*/tb.f $(COV_POINTS) \
	  $(wildcard dv/unit/$*/*.c) --top-module tb_$* -Mdir $(@D)/obj -o Vtb >$(@D)/build.log 2>&1 \
	  || { echo "coverage: unit $* did not build, log in $(@D)/build.log"; exit 1; }; \
	built=$$(date +%s); \
	timeout $(TEST_TIMEOUT) $(@D)/obj/Vtb +verilator+seed+$(SEED) +verilator+coverage+file+$@ \
	  >$(@D)/run.log 2>&1 || true; \
	echo "unit/$* build $$(( built - start )) s, run $$(( $$(date +%s) - built )) s" >$(@D)/time

$(COV_TOP_BIN): VERILATE := verilator
$(COV_TOP_BIN): $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL_FILES) dv/coverage/tsk_cov_write.sv \
  $(COV_POINTS)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(call top_harness_cmd,$(or $(TOP_OUT_LATENCY),240),32,$(@D)) $(COV_FLAGS) $(COV_TOP_CFLAGS) \
	  dv/coverage/tsk_cov_write.sv $(COV_POINTS) >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "coverage: top harness did not build"; exit 1; }; \
	echo "top build $$(( $$(date +%s) - start )) s" >$(@D)/time

cov_top_run = @mkdir -p $(@D); \
	start=$$(date +%s); \
	cd $(@D) && { timeout $(TEST_TIMEOUT) $(abspath $(COV_TOP_BIN)) --test $* \
	  --seed $(call top_seed,$*) >run.log 2>&1 || true; }; \
	echo "top/$* run $$(( $$(date +%s) - start )) s" >time

$(COV)/top/%/coverage.dat: $(COV_TOP_BIN)
	$(cov_top_run)

# One run makes the files of all four blocks
$(foreach block,$(COV_BLOCKS),$(COV)/top/%/coverage_$(block).dat): $(COV_TOP_BIN)
	$(cov_top_run)

# Sign-off: the routed netlist of every layout top against the RTL of its module at its
# parameters, and the top netlist from unknown values. PNR_DIR may name the layout folder of
# another build.
EQUIV_TOPS := $(or $(LAYOUT_TOPS),$(PNR_UNITS))
equiv_results = $(foreach top,$(1),$(SIGNOFF)/equiv/$(top)/result)

.PHONY: equiv gates gates-top

equiv:
	$(call need,$(SYNTH_TOOL) $(EQUIV_TOOL) timeout)
	@rm -f $(call equiv_results,$(EQUIV_TOPS))
	@$(MAKE) --no-print-directory -k -j$(SIGNOFF_JOBS) $(call equiv_results,$(EQUIV_TOPS)) || true
	@printf '%-16s %-18s %9s %9s %8s %8s\n' top result synth routed synth_s equiv_s; failed=; \
	for top in $(EQUIV_TOPS); do \
	  line=$$(tail -n 1 $(SIGNOFF)/equiv/$$top/result 2>/dev/null || echo "$$top missing"); \
	  verdict=$$(echo "$$line" | cut -d' ' -f2); \
	  field() { echo "$$line" | grep -o " $$1=[0-9]*" | cut -d= -f2; }; \
	  printf '%-16s %-18s %9s %9s %8s %8s\n' $$top $$verdict "$$(field synth_cells)" \
	    "$$(field routed_cells)" "$$(field synth_s)" "$$(field equiv_s)"; \
	  [ "$$verdict" = passed ] || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: not proved:$$failed" >&2; exit 1; fi
	@echo "equiv: every routed netlist equals its RTL"

$(SIGNOFF)/equiv/%/result:
	@echo "equiv: $* started"
	@$(if $(call pnr_module,$*),$(call equiv_layout_cmd,$*,$(call pnr_module,$*),$(PNR_DIR)/$*, \
	  $(call pnr_list,$*),$(call pnr_params,$*)),mkdir -p $(@D) && echo "$* not-in-table rc=1" >$@)
	@echo "equiv: $$(cat $@)"

SIGNOFF_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh) syn/constraints.sdc tools/synth.tcl \
  tools/tmr_keep.tcl

gates: $(SIGNOFF_NETLIST)
	$(call need,$(GATES_TOOL) timeout)
	@mkdir -p $(SIGNOFF)/gates
	@start=$$(date +%s); \
	if $(call gates_cmd,$(SIGNOFF_NETLIST)) >$(SIGNOFF)/gates/run.log 2>&1 \
	  && grep -Eq '$(PASS_LINE)' $(SIGNOFF)/gates/run.log; then verdict=passed; else verdict=failed; fi; \
	grep -E '^gates:' $(SIGNOFF)/gates/run.log || true; \
	echo "gates: $$verdict in $$(( $$(date +%s) - start )) s, log in $(SIGNOFF)/gates/run.log"; \
	[ $$verdict = passed ]

$(SIGNOFF_NETLIST): $(SIGNOFF_SOURCES)
	$(signoff_synth_cmd)

# One top test on the netlist, in the harness of dv/top
GATES_TOP_TEST ?= single_cell
GATES_HARNESS := $(SIGNOFF)/top/harness/Vtsk_top

gates-top: $(GATES_HARNESS)
	@start=$$(date +%s); \
	if timeout $(TEST_TIMEOUT) $(GATES_HARNESS) --test $(GATES_TOP_TEST) \
	  --seed $(call top_seed,$(GATES_TOP_TEST)) >$(SIGNOFF)/top/$(GATES_TOP_TEST).log 2>&1 \
	  && grep -Eq '$(PASS_LINE)' $(SIGNOFF)/top/$(GATES_TOP_TEST).log; then verdict=passed; \
	else verdict=failed; fi; \
	grep -E '^$(GATES_TOP_TEST):' $(SIGNOFF)/top/$(GATES_TOP_TEST).log || true; \
	echo "gates-top: $(GATES_TOP_TEST) $$verdict in $$(( $$(date +%s) - start )) s"; \
	[ $$verdict = passed ]

$(GATES_HARNESS): $(SIGNOFF_NETLIST) $(TOP_SOURCES) $(TOP_HEADERS)
	@mkdir -p $(@D)
	@$(call gates_harness_cmd,$(SIGNOFF_NETLIST),$(@D)) >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; echo "gates-top: harness build failed"; exit 1; }
