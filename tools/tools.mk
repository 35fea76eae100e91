# Command lines of the team's simulator, synthesis and layout tools

# The team simulator runs the tests unless SIM names another
SIM ?= poppy

SIM_TOOL_poppy := poppy
ELAB_TOOL := gatesyn
SYNTH_TOOL := gatesyn
PNR_TOOL := laypnr

# Unit testbench: $(1) is the folder name under dv/unit
sim_unit_poppy = timeout $(TEST_TIMEOUT) poppy sim -f dv/unit/$(1)/tb.f $(wildcard dv/unit/$(1)/*.c) \
  --top tb_$(1) --seed $(SEED)

# Latches, loops, undriven and multiply driven nets are refused. $(1) is the top, $(2) its
# sources, $(3) the macro models, which stay black boxes, and $(4) parameters of the top as
# NAME=VALUE words.
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix -G,$(4)) \
  $(foreach model,$(3),--ours $(model) --blackbox $(notdir $(basename $(model)))) $(2)

synth_cmd = SYNTH_TOP=tsk_top SYNTH_RESET=rst_ni SYNTH_LIST=rtl/tsk_top.f SYNTH_SDC=syn/constraints.sdc \
  SYNTH_OUT=$(BUILD)/synth SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
  SYNTH_INSTANCE_CELLS=1 SYNTH_THREADS=$(NPROC) gatesyn tools/synth.tcl

# A surviving mutant against the unchanged RTL, for dv/mutants/run.sh: the reference of the
# unchanged copy against synthesis of the mutated one, in mode replace
mutant_checker_env = MUTANT_CHECKER=$(CURDIR)/tools/mutant_equiv.sh MUTANT_STD_LIBS="$(SLOW_LIBS)" \
  MUTANT_MACRO_LIBS="$(MACRO_LIBS)" MUTANT_DONT_USE="$(DONT_USE)"

# The top harness is built by the simulator's Verilator-compatible front end
VERILATE_poppy := poppy verilate

include tools/signoff.mk
include tools/layout.mk
