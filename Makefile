# Alrescha-VENC build and test entry points
SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F := rtl/alr_venc.f
MACRO_F := rtl/macros_sim.f
UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
ALL_TOP_TESTS := $(patsubst dv/tests/%.test,%,$(wildcard dv/tests/*.test))
# The longest tests start first, so they do not finish last
LONGEST_TESTS := sao_nv12_40x1080 sao_p010_40x1080 tall_64x1080 tall_32x1088_p010 \
                 $(filter rc_%,$(ALL_TOP_TESTS)) latency_64x256
TOP_TESTS := $(filter $(ALL_TOP_TESTS),$(LONGEST_TESTS)) \
             $(filter-out long_% $(LONGEST_TESTS),$(ALL_TOP_TESTS))
LONG_TESTS := $(filter long_%,$(ALL_TOP_TESTS))
MUTANT_TESTS := $(shell grep -v '^\#' dv/mutants/enabled.txt 2>/dev/null | cut -f1)

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-assign unique --x-initial unique

# Unit testbenches build side by side, two compile jobs each
UNIT_JOBS ?= 2

# Compiler cache for the Verilator builds. A mutant copy differs from the tree in one line, so
# it reuses the objects of every unchanged module. Paths are taken relative to the tree, and
# the precompiled header's macros and times are not hashed, so copies in other folders hit.
OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all ci lint elab test test-units test-top test-model test-long mutants clean
.PHONY: $(addprefix test-unit-,$(UNITS)) $(addprefix test-top-,$(ALL_TOP_TESTS))

all: lint elab test

# What CI runs: lint and elaboration beside every test, then the mutants of
# the units whose own tests pass, with one summary at the end. Lint and
# elaboration go into the results, so a failure there fails the run.
ci:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) top-build test-units test-top test-model \
	  check-lint check-elab
	@python3 dv/mutants/run.py dv/mutants/mutants.tsv $(BUILD)/mutants $(BUILD)/results.txt $(MUTANT_TESTS)
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

.PHONY: check-lint check-elab
check-lint check-elab: check-%:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory $* > $(BUILD)/$*.log 2>&1; \
	  then echo "PASS $*" >> $(BUILD)/results.txt; \
	  else echo "FAIL $*" >> $(BUILD)/results.txt; fi

lint:
	verilator --lint-only -Wall -F $(MACRO_F) -F $(RTL_F) --top-module alr_venc
	slang -q --top alr_venc -F $(MACRO_F) -F $(RTL_F)

elab:
	$(ELAB_CMD)

test:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) top-build test-units test-top test-model
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

test-units: $(addprefix test-unit-,$(UNITS))

test-top: $(addprefix test-top-,$(TOP_TESTS))

# Unit testbench: dv/unit/NAME/tb.f with top tb_NAME, under Verilator and, unless
# UNIT_SIM=0 (the mutant runs), the simulator
UNIT_SIM ?= 1
$(addprefix test-unit-,$(UNITS)): test-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if verilator $(VERILATOR_FLAGS) -j $(UNIT_JOBS) -F dv/unit/$*/tb.f --top-module tb_$* \
	      -Mdir $(BUILD)/unit/$*/vl > $(BUILD)/unit/$*/vl-build.log 2>&1 && \
	    $(BUILD)/unit/$*/vl/Vtb_$* +seed=$(SEED) +verilator+seed+$(SEED) \
	      > $(BUILD)/unit/$*/vl-run.log 2>&1 && \
	    grep -q "TEST PASSED" $(BUILD)/unit/$*/vl-run.log; \
	  then echo "PASS unit-$*-verilator" >> $(BUILD)/results.txt; \
	  else echo "FAIL unit-$*-verilator" >> $(BUILD)/results.txt; fi
	@if [ "$(UNIT_SIM)" = 1 ]; then \
	  if $(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*) \
	      > $(BUILD)/unit/$*/sim-run.log 2>&1 && \
	    grep -q "TEST PASSED" $(BUILD)/unit/$*/sim-run.log; \
	  then echo "PASS unit-$*-sim" >> $(BUILD)/results.txt; \
	  else echo "FAIL unit-$*-sim" >> $(BUILD)/results.txt; fi; fi

# Full-size and long top-level runs (dv/tests/long_*.test), outside CI
test-long:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-top-,$(LONG_TESTS))
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

# Figures of the pans and the CBR tests, printed after their runs
MOTION_TESTS := pan_whole_128x64 pan_quarter_128x64
RATE_TESTS := $(filter rc_%,$(TOP_TESTS))
.PHONY: test-motion test-rate
test-motion test-rate: test-%:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix test-top-,$(if $(filter motion,$*),$(MOTION_TESTS),$(RATE_TESTS)))
	@python3 dv/tests/cases/measure.py $* $(foreach test,$(if $(filter motion,$*),$(MOTION_TESTS),$(RATE_TESTS)),$(BUILD)/top/$(test) dv/tests/$(test).test)

# Random top-level tests outside CI, one per seed: make test-random SEEDS="101 102 103"
SEEDS ?= $(shell seq 101 110)
.PHONY: test-random
test-random:
	@mkdir -p $(BUILD)/random && rm -f $(BUILD)/results.txt
	@for seed in $(SEEDS); do printf 'draw = 1\nseed = %s\n' $$seed > $(BUILD)/random/random_$$seed.test; done
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix random-seed-,$(SEEDS))
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

# Under top/, so the seeds share the top-level testbench build
random-seed-%: top-build
	@mkdir -p $(BUILD)/top/random-$*
	@if bash dv/run_top.sh $(BUILD)/random/random_$*.test $(BUILD)/top/random-$* > $(BUILD)/top/random-$*/run.log 2>&1; \
	  then echo "PASS random-$*" >> $(BUILD)/results.txt; \
	  else echo "FAIL random-$*" >> $(BUILD)/results.txt; fi

# One-line RTL mutants (deliberate test bugs) against their catching tests
mutants:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	@python3 dv/mutants/run.py dv/mutants/mutants.tsv $(BUILD)/mutants $(BUILD)/results.txt $(MUTANT_TESTS)
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

# The top-level testbench, built once with every core before the top-level tests start.
# A failed build is a result of its own, and each test then fails on it too.
.PHONY: top-build
top-build:
	@mkdir -p $(BUILD)/top
	@if ! bash dv/run_top.sh --build $(BUILD)/top; then \
	  echo "FAIL top-build" >> $(BUILD)/results.txt; fi

# Top-level test: dv/tests/NAME.test holds the arguments of the top-level runner
$(addprefix test-top-,$(ALL_TOP_TESTS)): test-top-%: top-build
	@mkdir -p $(BUILD)/top/$*
	@if bash dv/run_top.sh $* $(BUILD)/top/$* > $(BUILD)/top/$*/run.log 2>&1; \
	  then echo "PASS top-$*" >> $(BUILD)/results.txt; \
	  else echo "FAIL top-$*" >> $(BUILD)/results.txt; fi

clean:
	rm -rf $(BUILD)

# C reference model
.PHONY: model model-check
model:
	@mkdir -p build/model
	gcc -O2 -std=c11 -Wall -Werror -o build/model/alr_model dv/model/*.c -lm

# Model alone against ffmpeg on generated sources
model-check: model
	bash dv/model/selfcheck.sh build/model/check

# The same self-check as test results
test-model:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory model > $(BUILD)/model-build.log 2>&1; then \
	  bash dv/model/selfcheck.sh $(BUILD)/model-check | \
	    awk '/^(PASS|FAIL) /{print $$1 " model-" $$2}' >> $(BUILD)/results.txt; \
	else echo "FAIL model-build" >> $(BUILD)/results.txt; fi

# Synthesis of one block at the slow corner, outside CI: make synth SYN_TOP=alr_tq
SYN_TOP ?= alr_venc
# In the whole design the units stay modules, so each gets its own cells and area
SYN_UNITS := alr_ctl alr_fetch alr_ime alr_intra alr_rc alr_fme alr_mrg alr_tq alr_md alr_lf alr_cabac
SYN_KEEP ?= $(if $(filter alr_venc,$(SYN_TOP)),$(SYN_UNITS))
.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	$(call syn_run,$(SYN_TOP),$(BUILD)/synth)

# Formal proofs at small sizes, one PASS or FAIL line each
.PHONY: formal
formal:
	@JOBS=$(JOBS) bash formal/run.sh $(BUILD)/formal
