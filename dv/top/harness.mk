# Top-level harness: C++ testbench around tsk_top, built by Verilator or by the simulator's
# Verilator-compatible flow (set VERILATE_<sim> in the tool include)

TOP_DIR := dv/top
TOP_BUILD := $(BUILD)/top/$(SIM)
VERILATE_verilator := verilator
VERILATE ?= $(or $(VERILATE_$(SIM)),verilator)

TOP_MODEL_SOURCES := $(addprefix $(TOP_DIR)/,model.cpp physics.cpp gen.cpp)
TOP_SOURCES := $(addprefix $(TOP_DIR)/,main.cpp env.cpp backdoor.cpp chip.cpp) \
  $(sort $(wildcard $(TOP_DIR)/tests*.cpp)) $(TOP_MODEL_SOURCES)
TOP_HEADERS := $(wildcard $(TOP_DIR)/*.h)
TOP_RTL_FILES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh rtl/common/sim/*.sv)

# OUT_LATENCY of the harness build; the default build is the block's default
TOP_OUT_LATENCY ?= 240
TOP_VARIANT := $(if $(filter 240,$(TOP_OUT_LATENCY)),default,latency$(TOP_OUT_LATENCY))
TOP_HARNESS_BIN := $(TOP_BUILD)/$(TOP_VARIANT)/Vtsk_top
TOP_BUILD_JOBS ?= $(NPROC)
TOP_SELFTEST_BIN := $(BUILD)/top/selftest/model_selftest

# $(1) OUT_LATENCY, $(2) SPY_DEPTH, $(3) build folder, $(4) further options. The configuration
# file makes the stored words of the RAM macro models and the copies of the three-copy
# registers public, for the upset tests.
top_harness_cmd = $(VERILATE) --cc --exe --build -O2 --assert -Wno-fatal -Werror-USERFATAL \
  --x-assign unique $(4) \
  --x-initial unique +incdir+rtl/common -f rtl/tsk_top.f -f rtl/macros_sim.f --top-module tsk_top \
  -GOUT_LATENCY=$(1) -GSPY_DEPTH=$(2) --build-jobs $(TOP_BUILD_JOBS) -Mdir $(3) -o Vtsk_top \
  --output-groups 0 --output-split 4000 --output-split-cfuncs 500 \
  -CFLAGS "-O2 -std=c++17 -DOUT_LATENCY=$(1) -DSPY_DEPTH=$(2)" $(abspath $(TOP_DIR)/upset.vlt) \
  $(abspath $(TOP_SOURCES))

TOP_HARNESS_DEPS := $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL_FILES) $(TOP_DIR)/harness.mk \
  $(TOP_DIR)/upset.vlt

$(TOP_HARNESS_BIN): $(TOP_HARNESS_DEPS)
	@mkdir -p $(@D)
	@$(call top_harness_cmd,$(TOP_OUT_LATENCY),32,$(@D)) >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "top harness build failed, log in $(@D)/build.log"; exit 1; }

# A Verilator harness reaches the public variables through its own scope table. The simulator's
# harness reaches them only over VPI, which slows every test of that harness about threefold,
# so there the upset tests run on a harness of their own, built with VPI.
ifeq ($(SIM),verilator)
TOP_UPSET_BIN := $(TOP_HARNESS_BIN)
else
TOP_UPSET_BIN := $(TOP_BUILD)/$(TOP_VARIANT)_vpi/Vtsk_top

$(TOP_UPSET_BIN): $(TOP_HARNESS_DEPS)
	@mkdir -p $(@D)
	@$(call top_harness_cmd,$(TOP_OUT_LATENCY),32,$(@D),--vpi) >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "top harness build failed, log in $(@D)/build.log"; exit 1; }

# The shorter stem makes this rule win over the general one for the upset tests
$(BUILD)/test/$(SIM)/top/upset_%.result: $(TOP_UPSET_BIN)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if timeout $(TEST_TIMEOUT) $(TOP_UPSET_BIN) --test upset_$* \
	  --seed $(call top_seed,upset_$*) >$(@:.result=.log) 2>&1; then verdict=passed; \
	  else verdict=failed; fi; \
	echo "$$verdict $$(( $$(date +%s) - start ))" >$@
endif

$(TOP_SELFTEST_BIN): $(TOP_DIR)/selftest.cpp $(TOP_MODEL_SOURCES) $(TOP_HEADERS)
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -o $@ $(TOP_DIR)/selftest.cpp $(TOP_MODEL_SOURCES)

# The model's own checks run without the RTL
$(BUILD)/test/$(SIM)/top/model_selftest.result: $(TOP_SELFTEST_BIN)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if timeout $(TEST_TIMEOUT) $(TOP_SELFTEST_BIN) >$(@:.result=.log) 2>&1; \
	  then verdict=passed; else verdict=failed; fi; \
	echo "$$verdict $$(( $$(date +%s) - start ))" >$@

.PHONY: accept long top-harness depth servo-convergence

top-harness: $(TOP_HARNESS_BIN) $(TOP_UPSET_BIN)

# Long runs outside CI: 20,000 back-to-back crossings with every lane full and single upsets in
# every table kind, on one block and on the four blocks of a chip, on the harness of the upset
# tests
accept: $(TOP_UPSET_BIN)
	@$(TOP_UPSET_BIN) --test accept --seed 20000 | tee $(TOP_BUILD)/accept.log | \
	  grep -E '^(measured latency|latency L|accept:|ERROR)'
	@$(TOP_UPSET_BIN) --test chip_accept --seed 20000 | tee $(TOP_BUILD)/chip_accept.log | \
	  grep -E '^(chip_accept|ERROR)'

# Long forms of the tests that CI runs shortened, outside CI, NPROC at a time
LONG_TEST_LIST := $(TOP_DIR)/long_tests.txt
LONG_TESTS := $(if $(wildcard $(LONG_TEST_LIST)), \
  $(shell awk '$$1 !~ /^(#|$$)/ {print $$1}' $(LONG_TEST_LIST)))
LONG_RESULTS := $(BUILD)/long/$(SIM)
LONG_TIMEOUT ?= 7200

long: $(TOP_HARNESS_BIN)
	@rm -rf $(LONG_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(NPROC) \
	  $(addprefix $(LONG_RESULTS)/,$(addsuffix .result,$(LONG_TESTS))) 2>&1 \
	  | grep -v 'not remade because of errors' || true
	@dv/summary.sh $(LONG_RESULTS) $(LONG_TESTS)

$(LONG_RESULTS)/%.result: $(TOP_HARNESS_BIN)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if timeout $(LONG_TIMEOUT) $(TOP_HARNESS_BIN) --test $* \
	  --seed $$(awk '$$1 == "$*" {print $$2; exit}' $(LONG_TEST_LIST)) >$(@:.result=.log) 2>&1; \
	  then verdict=passed; else verdict=failed; fi; \
	echo "$$verdict $$(( $$(date +%s) - start ))" >$@

# The calibration servo's convergence over every channel, 14 steps at ORBIT_LEN 1,040, outside CI
servo-convergence: $(TOP_HARNESS_BIN)
	@$(TOP_HARNESS_BIN) --test servo_convergence_long --seed 1 | \
	  tee $(TOP_BUILD)/servo_convergence.log | grep -E '^(servo_convergence_long|ERROR)'

# Traffic at the smallest OUT_LATENCY that elaboration accepts, the pipeline depth
depth:
	$(MAKE) --no-print-directory TOP_OUT_LATENCY=$(shell sed -n 's/.*PipelineDepth = \([0-9]*\);.*/\1/p' rtl/common/tsk_pkg.sv) depth-run

depth-run: $(TOP_HARNESS_BIN)
	@$(TOP_HARNESS_BIN) --test traffic --seed 1 | tee $(TOP_BUILD)/depth.log | \
	  grep -E '^(measured latency|latency L|traffic:|ERROR)'
