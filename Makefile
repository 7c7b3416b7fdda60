# Alrescha-VENC build and test entry points
SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F := rtl/alr_venc.f
MACRO_F := rtl/macros_sim.f
UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TOP_TESTS := $(patsubst dv/tests/%.test,%,$(wildcard dv/tests/*.test))

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                   --x-assign unique --x-initial unique

.PHONY: all lint elab test test-units test-top clean
.PHONY: $(addprefix test-unit-,$(UNITS)) $(addprefix test-top-,$(TOP_TESTS))

all: lint elab test

lint:
	verilator --lint-only -Wall -F $(MACRO_F) -F $(RTL_F) --top-module alr_venc
	slang -q --top alr_venc -F $(MACRO_F) -F $(RTL_F)

elab:
	$(ELAB_CMD)

test:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) test-units test-top
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

test-units: $(addprefix test-unit-,$(UNITS))

test-top: $(addprefix test-top-,$(TOP_TESTS))

# Unit testbench: dv/unit/NAME/tb.f with top tb_NAME, under Verilator and the simulator
$(addprefix test-unit-,$(UNITS)): test-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if verilator $(VERILATOR_FLAGS) -F dv/unit/$*/tb.f --top-module tb_$* \
	      -Mdir $(BUILD)/unit/$*/vl > $(BUILD)/unit/$*/vl-build.log 2>&1 && \
	    $(BUILD)/unit/$*/vl/Vtb_$* +seed=$(SEED) +verilator+seed+$(SEED) \
	      > $(BUILD)/unit/$*/vl-run.log 2>&1 && \
	    grep -q "TEST PASSED" $(BUILD)/unit/$*/vl-run.log; \
	  then echo "PASS unit-$*-verilator" >> $(BUILD)/results.txt; \
	  else echo "FAIL unit-$*-verilator" >> $(BUILD)/results.txt; fi
	@if $(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*) \
	      > $(BUILD)/unit/$*/sim-run.log 2>&1 && \
	    grep -q "TEST PASSED" $(BUILD)/unit/$*/sim-run.log; \
	  then echo "PASS unit-$*-sim" >> $(BUILD)/results.txt; \
	  else echo "FAIL unit-$*-sim" >> $(BUILD)/results.txt; fi

# Top-level test: dv/tests/NAME.test holds the arguments of the top-level runner
$(addprefix test-top-,$(TOP_TESTS)): test-top-%:
	@mkdir -p $(BUILD)/top/$*
	@if bash dv/run_top.sh $* $(BUILD)/top/$* > $(BUILD)/top/$*/run.log 2>&1; \
	  then echo "PASS top-$*" >> $(BUILD)/results.txt; \
	  else echo "FAIL top-$*" >> $(BUILD)/results.txt; fi

clean:
	rm -rf $(BUILD)
