# Sign-off commands: equivalence of the routed netlists and the netlist from unknown values

EQUIV_TOOL := eqcheck
GATES_TOOL := poppy
SIGNOFF := $(BUILD)/signoff

# Jobs times threads stays within the three cores that sign-off may take
SIGNOFF_JOBS ?= 3
SIGNOFF_THREADS ?= 1
EQUIV_WALL ?= 1200

# Physical-only cells are found by their LEF, which gives them supply pins alone
SIGNOFF_LEFS := $(wildcard $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_*.lef) \
  $(addprefix $(FLOW_HOME)/platforms/asap7/lef/,$(addsuffix .lef,$(MACROS)))

# $(1) is the layout top's name, $(2) its module, $(3) its layout folder, $(4) its file list and
# $(5) its parameters
equiv_layout_cmd = SIGNOFF_STD_LIBS="$(SLOW_LIBS)" SIGNOFF_MACRO_LIBS="$(MACRO_LIBS)" \
  SIGNOFF_DONT_USE="$(DONT_USE)" SIGNOFF_SDC=syn/constraints.sdc SIGNOFF_LEFS="$(SIGNOFF_LEFS)" \
  SIGNOFF_THREADS=$(SIGNOFF_THREADS) SIGNOFF_WALL=$(EQUIV_WALL) \
  tools/signoff_equiv.sh $(1) $(2) $(SIGNOFF)/equiv/$(1) $(3) $(4) $(5)

# The top netlist of make synth, built again in the sign-off folder
SIGNOFF_NETLIST := $(SIGNOFF)/top/synth/tsk_top.v
signoff_synth_cmd = $(MAKE) --no-print-directory synth BUILD=$(SIGNOFF)/top NPROC=$(SIGNOFF_JOBS)

# Four-state run from unknown values with the kit's cell models, timing paths off
ASAP7_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATES_TIMEOUT ?= 2400
gates_cmd = timeout $(GATES_TIMEOUT) poppy sim -nospecify --timescale 1ns/10ps --threads 1 \
  --build-threads $(SIGNOFF_JOBS) -f dv/gates/tb.f $(ASAP7_CELL_MODELS) $(1) --top tb_gates \
  --seed $(SEED)

# The top harness around the netlist, built by the simulator's Verilator-compatible front end.
# It takes some 10 GB while it builds. The netlist has the default OUT_LATENCY and SPY_DEPTH,
# and the harness must be told the same values.
gates_harness_cmd = $(VERILATE_poppy) --cc --exe --build -O2 --assert -Wno-fatal --x-assign unique \
  --x-initial unique -f rtl/macros_sim.f $(ASAP7_CELL_MODELS) $(1) --top-module tsk_top \
  --build-jobs $(SIGNOFF_JOBS) -Mdir $(2) -o Vtsk_top --output-groups 0 --output-split 4000 \
  --output-split-cfuncs 500 -CFLAGS "-O2 -std=c++17 -DOUT_LATENCY=240 -DSPY_DEPTH=32" \
  $(abspath $(TOP_SOURCES))
