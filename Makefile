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
LONG_TESTS := $(filter long_%,$(ALL_TOP_TESTS))
# Longest expected run first, so the last minutes of a run are not spent on one long test.
# A test missing from the ordered list still runs, after the others.
ORDERED_TESTS := $(filter-out $(LONG_TESTS),$(shell python3 dv/test_order.py dv/tests/*.test))
TOP_TESTS := $(ORDERED_TESTS) $(filter-out $(ORDERED_TESTS) $(LONG_TESTS),$(ALL_TOP_TESTS))
# Formal proofs as FILE-TASK, the ring proofs first because they take longest
FORMAL_PROOFS := $(shell bash formal/run.sh --list 2> /dev/null)
FORMAL_ORDER := $(filter ring-%,$(FORMAL_PROOFS)) $(filter-out ring-%,$(FORMAL_PROOFS))
MUTANT_TESTS := $(shell grep -v '^\#' dv/mutants/enabled.txt 2>/dev/null | cut -f1)

# Every Verilator testbench is built with line and branch coverage and the cover points, and
# the test runs write the data that make coverage merges, so no testbench is built twice. The
# top-level runner adds the same options to its own build.
COVERAGE_FLAGS := --coverage-line --coverage-user
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-assign unique --x-initial unique $(COVERAGE_FLAGS)
COVERAGE_DATA = $$(find $(BUILD)/unit $(BUILD)/top -mindepth 2 -maxdepth 2 -name coverage.dat \
  2> /dev/null)
# No output groups and small C++ files, so that a mutant's copy recompiles only the file that
# holds its changed line. Groups would follow the job count and hold half the model each.
SPLIT_FLAGS := --output-groups 0 --output-split 4000 --output-split-cfuncs 4000

# Unit testbenches build side by side, two compile jobs each, and behind the top-level
# testbench, which every top-level test and mutant waits for
UNIT_JOBS ?= 2
UNIT_NICE ?= 5
# The unit testbenches' stimulus compiles to very large functions, which take 2.5 times as
# long at -Os, Verilator's default, as at -O1, while the unit runs are short
UNIT_OPT ?= -O1
# Longest builds first. A unit not named here follows the others.
UNIT_ORDER := ime lf cabac fetch intra_rough ctl md fme tq
UNITS_BY_LENGTH := $(filter $(UNITS),$(UNIT_ORDER)) $(filter-out $(UNIT_ORDER),$(UNITS))

# Compiler cache for the Verilator builds. A mutant copy differs from the tree in one line, so
# it reuses the objects of every unchanged module. Paths are taken relative to the tree, and
# the precompiled header's macros and times are not hashed, so copies in other folders hit.
OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
# ccache keys on the locale variables. Python sets LC_CTYPE for its children when no locale
# is set (as under CI), so the builds that the mutant runner starts missed every object of
# the main build. One value for every job keeps the keys equal.
export LC_CTYPE := C.UTF-8

# Wall-clock and CPU time of one job, printed and kept for the summary's list of the longest.
# The CPU time is that of every process the job waited for, from the shell's own "times",
# which must run in the job's shell and not in a subshell.
JOB_START = start=$$(date +%s)
job_time = times > $(BUILD)/times.$$$$; \
  echo "time $(1) $$(($$(date +%s) - start)) s cpu $$(awk 'NR == 2 { \
    split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
    printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' $(BUILD)/times.$$$$) s" | \
  tee -a $(BUILD)/times.txt; rm -f $(BUILD)/times.$$$$

# Mutants as ID:TEST, TEST being the last test of the row. Only rows whose test is enabled
# build and run; the others report that they were not run.
MUTANT_ROWS := $(shell awk -F'\t' '!/^\#/ && NF == 9 { count = split($$9, tests, ","); \
  gsub(/ /, "", tests[count]); print $$1 ":" tests[count] }' dv/mutants/mutants.tsv)
MUTANT_IDS ?= $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))
mutant_test = $(word 2,$(subst :, ,$(filter $(1):%,$(MUTANT_ROWS))))
# Rows shown equivalent cannot be killed, so they are not run and report their proof
EQUIVALENT_MUTANTS := $(shell python3 dv/mutants/run.py equivalent dv/mutants/mutants.tsv)
ENABLED_MUTANTS := $(filter-out $(EQUIVALENT_MUTANTS),$(foreach id,$(MUTANT_IDS),$(if \
  $(filter $(call mutant_test,$(id)),$(MUTANT_TESTS)),$(id))))
TOP_MUTANTS := $(foreach id,$(ENABLED_MUTANTS),$(if $(filter top-%,$(call mutant_test,$(id))),$(id)))
UNIT_MUTANTS := $(filter-out $(TOP_MUTANTS),$(ENABLED_MUTANTS))

.PHONY: all ci ci-jobs lint elab test test-units test-top test-model test-long mutants clean
.PHONY: coverage coverage-runs coverage-report
.PHONY: $(addprefix test-unit-,$(UNITS)) $(addprefix test-top-,$(ALL_TOP_TESTS))
.PHONY: $(addprefix unit-build-,$(UNITS)) $(addprefix test-unit-,$(addsuffix -verilator,$(UNITS)))
.PHONY: $(addprefix test-unit-,$(addsuffix -sim,$(UNITS)))
.PHONY: mutant-table $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-run-,$(MUTANT_IDS))

all: lint elab test

# What CI runs: lint and elaboration beside every test and the mutants of the units whose own
# tests pass, in one make, with one summary at the end. Lint and elaboration go into the
# results, so a failure there fails the run.
ci:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt $(BUILD)/times.txt $(COVERAGE_DATA)
	-@$(MAKE) --no-print-directory -k -j $(JOBS) ci-jobs
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt $(BUILD)/times.txt

# Make starts runnable jobs in this order. The top-level build comes first because every
# top-level test waits for it, then the unit builds, then the mutants and the longest runs.
# A mutant that adds or removes a variable recompiles its whole testbench, so the mutants
# start early rather than end the run.
ci-jobs: top-build $(addprefix unit-build-,$(UNITS_BY_LENGTH)) \
  $(addprefix mutant-run-,$(TOP_MUTANTS)) $(addprefix mutant-run-,$(UNIT_MUTANTS)) \
  formal-list $(addprefix formal-,$(FORMAL_ORDER)) \
  $(addprefix test-top-,$(TOP_TESTS)) test-model check-lint check-elab \
  $(addprefix test-unit-,$(UNITS_BY_LENGTH)) mutant-table $(addprefix mutant-,$(MUTANT_IDS)) \
  coverage-report

.PHONY: check-lint check-elab
check-lint check-elab: check-%:
	@mkdir -p $(BUILD)
	@$(JOB_START); \
	if $(MAKE) --no-print-directory $* > $(BUILD)/$*.log 2>&1; \
	  then echo "PASS $*" >> $(BUILD)/results.txt; \
	  else echo "FAIL $*" >> $(BUILD)/results.txt; fi; \
	$(call job_time,$*)

lint:
	verilator --lint-only -Wall -F $(MACRO_F) -F $(RTL_F) --top-module alr_venc
	slang -q --top alr_venc -F $(MACRO_F) -F $(RTL_F)

elab:
	$(ELAB_CMD)

test:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt $(BUILD)/times.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) top-build $(addprefix unit-build-,$(UNITS_BY_LENGTH)) \
	  test-top test-model test-units
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt $(BUILD)/times.txt

test-units: $(addprefix test-unit-,$(UNITS_BY_LENGTH))

test-top: $(addprefix test-top-,$(TOP_TESTS))

# Unit testbench: dv/unit/NAME/tb.f with top tb_NAME, under Verilator and the simulator.
# The two runs write their streams to folders of their own, because they may overlap.
$(addprefix test-unit-,$(UNITS)): test-unit-%: test-unit-%-verilator test-unit-%-sim

# The binary is removed first, so a failed build never leaves an older one to run
$(addprefix unit-build-,$(UNITS)): unit-build-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(JOB_START); rm -f $(BUILD)/unit/$*/vl/Vtb_$*; \
	nice -n $(UNIT_NICE) verilator $(VERILATOR_FLAGS) $(SPLIT_FLAGS) -j $(UNIT_JOBS) \
	  -MAKEFLAGS "OPT_FAST=$(UNIT_OPT)" \
	  -F dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/unit/$*/vl \
	  > $(BUILD)/unit/$*/vl-build.log 2>&1; \
	$(call job_time,unit-build-$*)

$(addprefix test-unit-,$(addsuffix -verilator,$(UNITS))): test-unit-%-verilator: unit-build-%
	@$(JOB_START); rm -f $(BUILD)/unit/$*/coverage.dat; \
	if [ -x $(BUILD)/unit/$*/vl/Vtb_$* ] && \
	    $(BUILD)/unit/$*/vl/Vtb_$* +seed=$(SEED) +verilator+seed+$(SEED) \
	      +verilator+coverage+file+$(BUILD)/unit/$*/coverage.dat \
	      +stream_dir=$(BUILD)/unit/$*/vl-out > $(BUILD)/unit/$*/vl-run.log 2>&1 && \
	    grep -q "TEST PASSED" $(BUILD)/unit/$*/vl-run.log; \
	  then echo "PASS unit-$*-verilator" >> $(BUILD)/results.txt; \
	  else echo "FAIL unit-$*-verilator" >> $(BUILD)/results.txt; fi; \
	$(call job_time,unit-$*-verilator)

$(addprefix test-unit-,$(addsuffix -sim,$(UNITS))): test-unit-%-sim:
	@mkdir -p $(BUILD)/unit/$*
	@$(JOB_START); \
	if $(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),$(BUILD)/unit/$*) \
	      +stream_dir=$(BUILD)/unit/$*/sim-out > $(BUILD)/unit/$*/sim-run.log 2>&1 && \
	    grep -q "TEST PASSED" $(BUILD)/unit/$*/sim-run.log; \
	  then echo "PASS unit-$*-sim" >> $(BUILD)/results.txt; \
	  else echo "FAIL unit-$*-sim" >> $(BUILD)/results.txt; fi; \
	$(call job_time,unit-$*-sim)

# Line and branch coverage of rtl/ over the Verilator runs of every unit and top-level test
# of the suite, merged by verilator_coverage. A figure under its target is a failed result.
COVERAGE_RUNS := $(addprefix test-unit-,$(addsuffix -verilator,$(UNITS_BY_LENGTH))) \
  $(addprefix test-top-,$(TOP_TESTS))
coverage:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt $(BUILD)/times.txt $(COVERAGE_DATA)
	-@$(MAKE) --no-print-directory -k -j $(JOBS) coverage-runs
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt $(BUILD)/times.txt

coverage-runs: top-build $(addprefix unit-build-,$(UNITS_BY_LENGTH)) coverage-report

coverage-report: $(COVERAGE_RUNS)
	@$(JOB_START); \
	python3 dv/coverage.py --out $(BUILD)/coverage --exclude dv/coverage_exclusions.txt \
	  --results $(BUILD)/results.txt $(COVERAGE_DATA); \
	$(call job_time,coverage-report)

# Full-size and long top-level runs (dv/tests/long_*.test), outside CI
test-long:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-top-,$(LONG_TESTS))
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt

# Figures of the pans and the CBR tests, printed after their runs
MOTION_TESTS := pan_whole_128x64 pan_quarter_128x64 pan_quarter_256x128 pan_cells_whole_192x96 \
  pan_cells_quarter_192x96 pan_cells_whole_qp22_192x96 pan_cells_whole_qp30_192x96 \
  pan_cells_quarter_qp22_192x96 pan_cells_quarter_qp30_192x96 pan_hevc_quarter_128x64 \
  pan_hevc_quarter_256x128 $(filter pan_edge_%,$(ALL_TOP_TESTS))
RATE_TESTS := $(filter rc_%,$(TOP_TESTS))
.PHONY: test-motion test-rate
test-motion test-rate: test-%:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix test-top-,$(if $(filter motion,$*),$(MOTION_TESTS),$(RATE_TESTS)))
	@python3 dv/tests/cases/measure.py $* $(foreach test,$(if $(filter motion,$*),$(MOTION_TESTS),$(RATE_TESTS)),$(BUILD)/top/$(test) dv/tests/$(test).test)

# The model alone over 256 cell texture pans at QP 22 to 30, outside CI
.PHONY: motion-sweep
motion-sweep: model
	python3 dv/tests/cases/pan_sweep.py build/model/alr_model $(BUILD)/motion-sweep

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
	@mkdir -p $(BUILD) && rm -f $(BUILD)/results.txt $(BUILD)/times.txt
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix mutant-run-,$(TOP_MUTANTS)) \
	  $(addprefix mutant-run-,$(UNIT_MUTANTS)) mutant-table $(addprefix mutant-,$(MUTANT_IDS))
	@python3 dv/summary.py $(BUILD)/results.txt dv/known_failures.txt $(BUILD)/times.txt

# A mutant builds after the clean build of its testbench, so the compiler cache holds every
# unchanged file, and is judged after the clean run of its test. A row naming a test that does
# not exist gets no prerequisite and fails in the runner.
define mutant_rules
mutant-run-$(1): $(if $(filter unit-%,$(2)),$(addprefix unit-build-,$(filter $(patsubst unit-%,%,$(2)),$(UNITS))),top-build)
mutant-$(1): mutant-run-$(1) $(if $(filter unit-%,$(2)),$(addsuffix -verilator,$(addprefix test-unit-,$(filter $(patsubst unit-%,%,$(2)),$(UNITS)))),$(addprefix test-top-,$(filter $(patsubst top-%,%,$(2)),$(ALL_TOP_TESTS))))
endef
$(foreach id,$(ENABLED_MUTANTS),$(eval $(call mutant_rules,$(id),$(call mutant_test,$(id)))))

$(addprefix mutant-run-,$(MUTANT_IDS)): mutant-run-%:
	@mkdir -p $(BUILD)/mutants
	@$(JOB_START); \
	python3 dv/mutants/run.py run dv/mutants/mutants.tsv $(BUILD)/mutants $*; \
	$(call job_time,mutant-$*)

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@python3 dv/mutants/run.py verdict dv/mutants/mutants.tsv $(BUILD)/mutants \
	  $(BUILD)/results.txt $* $(MUTANT_TESTS)

mutant-table:
	@mkdir -p $(BUILD)
	@python3 dv/mutants/run.py table dv/mutants/mutants.tsv $(BUILD)/results.txt

# The top-level testbench, built once with every core before the top-level tests start.
# A failed build is a result of its own, and each test then fails on it too.
.PHONY: top-build
top-build:
	@mkdir -p $(BUILD)/top
	@$(JOB_START); \
	if ! JOBS=$(JOBS) bash dv/run_top.sh --build $(BUILD)/top; then \
	  echo "FAIL top-build" >> $(BUILD)/results.txt; fi; \
	$(call job_time,top-build)

# A testbench of its own for the long runs, without coverage, at -O3 and on LONG_THREADS
# threads, taken with LONG_BUILD=1. On the shared machine it simulated no faster than the
# suite's build, and its threads spun while waiting for each other, so the long runs take
# the suite's build unless asked.
LONG_BUILD ?= 0
LONG_THREADS ?= 1
.PHONY: top-build-long
top-build-long:
	@mkdir -p $(BUILD)/top
	@$(JOB_START); \
	if ! TB_LONG=1 TB_THREADS=$(LONG_THREADS) JOBS=$(JOBS) bash dv/run_top.sh --build $(BUILD)/top; then \
	  echo "FAIL top-build-long" >> $(BUILD)/results.txt; fi; \
	$(call job_time,top-build-long)

# Top-level test: dv/tests/NAME.test holds the arguments of the top-level runner. The result
# line carries the names of the failed checks and the number of CUs at each cycle guard level
# of the RTL trace.
$(addprefix test-top-,$(filter-out $(LONG_TESTS),$(ALL_TOP_TESTS))): test-top-%: top-build
ifeq ($(LONG_BUILD),1)
$(addprefix test-top-,$(LONG_TESTS)): test-top-%: top-build-long
$(addprefix test-top-,$(LONG_TESTS)): export TB_LONG := 1
$(addprefix test-top-,$(LONG_TESTS)): export TB_THREADS := $(LONG_THREADS)
else
$(addprefix test-top-,$(LONG_TESTS)): test-top-%: top-build
endif
$(addprefix test-top-,$(ALL_TOP_TESTS)): test-top-%:
	@mkdir -p $(BUILD)/top/$*
	@$(JOB_START); \
	if bash dv/run_top.sh $* $(BUILD)/top/$* > $(BUILD)/top/$*/run.log 2>&1; \
	  then verdict=PASS; else verdict=FAIL; fi; \
	echo "$$verdict top-$* $$(python3 dv/tests/cases/measure.py failed $(BUILD)/top/$* || \
	  echo failed log_unread) $$(python3 dv/tests/cases/measure.py guard $(BUILD)/top/$* || \
	  echo guard missing)" \
	  >> $(BUILD)/results.txt; \
	$(call job_time,top-$*)

clean:
	rm -rf $(BUILD)

# C reference model, built once however many top-level tests ask for it
MODEL_SOURCES := $(wildcard dv/model/*.c dv/model/*.h)
.PHONY: model model-check
model: build/model/alr_model

build/model/alr_model: $(MODEL_SOURCES)
	@mkdir -p build/model
	gcc -O2 -std=c11 -Wall -Werror -o $@.new $(filter %.c,$^) -lm
	@mv $@.new $@

# Model alone against ffmpeg on generated sources
model-check: model
	bash dv/model/selfcheck.sh build/model/check

# The same self-check as test results. The top-level runner builds the model under the same
# lock. A self-check that stops without a verdict line fails as a whole.
test-model:
	@mkdir -p $(BUILD) build
	@$(JOB_START); \
	if flock build/.model.lock $(MAKE) --no-print-directory model > $(BUILD)/model-build.log 2>&1; then \
	  bash dv/model/selfcheck.sh $(BUILD)/model-check > $(BUILD)/model-check.log 2>&1; \
	  status=$$?; \
	  awk '/^(PASS|FAIL) /{print $$1 " model-" $$2}' $(BUILD)/model-check.log >> $(BUILD)/results.txt; \
	  if [ $$status != 0 ] && ! grep -q '^FAIL ' $(BUILD)/model-check.log; then \
	    echo "FAIL model-selfcheck" >> $(BUILD)/results.txt; fi; \
	else echo "FAIL model-build" >> $(BUILD)/results.txt; fi; \
	$(call job_time,model-selfcheck)

# Synthesis of one block at the slow corner, outside CI: make synth SYN_TOP=alr_tq
SYN_TOP ?= alr_venc
# In the whole design the units stay modules, so each gets its own cells and area
SYN_UNITS := alr_ctl alr_fetch alr_ime alr_intra alr_rc alr_fme alr_mrg alr_tq alr_md alr_lf alr_cabac
SYN_KEEP ?= $(if $(filter alr_venc,$(SYN_TOP)),$(SYN_UNITS))
.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	$(call syn_run,$(SYN_TOP),$(BUILD)/synth)

# Commands of the tool include that make ci runs, which .ci/run checks before it starts
.PHONY: ci-tools
ci-tools:
	@echo $(SIM_BIN) $(SYN_BIN)

# Formal proofs at small sizes, one PASS or FAIL line each. In CI every proof is a job of
# its own, and a proof list that cannot be read fails the run.
.PHONY: formal formal-list $(addprefix formal-,$(FORMAL_PROOFS))
formal:
	@JOBS=$(JOBS) bash formal/run.sh $(BUILD)/formal

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@$(JOB_START); \
	JOBS=1 bash formal/run.sh $(BUILD)/formal $* | grep -E '^(PASS|FAIL) ' >> $(BUILD)/results.txt \
	  || echo "FAIL formal-$*" >> $(BUILD)/results.txt; \
	$(call job_time,formal-$*)

formal-list:
	@mkdir -p $(BUILD)
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "FAIL formal-list" >> $(BUILD)/results.txt; fi

# Layout of each unit on ASAP7 with the OpenROAD flow, outside CI: make pnr, or make
# pnr-alr_ctl for one unit. Each unit is synthesized with its stages kept, laid out from
# flow/config.mk on PNR_CORES cores, its routed netlist checked against its RTL, and its
# reports read by flow/check_layout.py. make pnr lays out every unit, one after another, before
# the first equivalence check, which can take up to an hour for a large unit, and ends with the
# gate-level runs of the whole design's netlist from make synth.
PNR_UNITS ?= alr_ctl alr_mrg alr_rc alr_ime alr_intra alr_cabac alr_fetch alr_lf alr_fme alr_tq alr_md
PNR_CORES ?= 3
PNR_DIR := $(abspath $(BUILD))/pnr
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/flow/config.mk WORK_HOME=$(PNR_DIR)/$(1)/flow PNR_ROOT=$(CURDIR) \
  PNR_UNIT=$(1) PNR_NETLIST=$(PNR_DIR)/$(1)/synth/$(1).v OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(PNR_CORES)
.PHONY: pnr $(addprefix pnr-,$(SYN_UNITS)) $(addprefix pnr-layout-,$(SYN_UNITS))
.PHONY: $(addprefix pnr-equiv-,$(SYN_UNITS))

pnr:
	-@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-layout-$$unit; done
	-@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-equiv-$$unit; done
	@status=0; python3 flow/check_layout.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	$(MAKE) --no-print-directory gate-top || status=1; \
	exit $$status

$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	-@$(MAKE) --no-print-directory pnr-layout-$*
	-@$(MAKE) --no-print-directory pnr-equiv-$*
	@python3 flow/check_layout.py $(PNR_DIR) $*

# A layout starts from empty folders, so no report of an older run is read
$(addprefix pnr-layout-,$(SYN_UNITS)): SYN_KEEP :=
$(addprefix pnr-layout-,$(SYN_UNITS)): JOBS = $(PNR_CORES)
$(addprefix pnr-layout-,$(SYN_UNITS)): pnr-layout-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth
	$(call syn_run,$*,$(PNR_DIR)/$*/synth,$(PNR_DIR)/$*/synth/stages)
	@test -s $(PNR_DIR)/$*/synth/$*.v
	$(call pnr_flow,$*) finish > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$*/flow.log; exit 1; }

# The verdict line goes to equiv.txt for the check
$(addprefix pnr-equiv-,$(SYN_UNITS)): pnr-equiv-%:
	-@$(call equiv_layout,$*,$(PNR_DIR)/$*/flow/results/asap7/alr_venc/$*/6_final.v, \
	  $(PNR_DIR)/$*/synth/stages,$(PNR_DIR)/$*/equiv) | tee $(PNR_DIR)/$*/equiv.txt

# Gate-level runs of the netlist of make synth (SYN_TOP=alr_venc), outside CI. gate-reset
# starts the whole netlist from unknown values and checks its handshake and interrupt outputs
# after reset. gate-top runs GATE_TEST on the whole netlist under the top-level testbench,
# whose trace probe is left out because the netlist keeps none of the nets it reads, and
# checks the model, the stream and ffmpeg's decode.
GATE_NETLIST ?= $(BUILD)/synth/alr_venc.v
GATE_TEST ?= main_nv12_32x32
GATE_DIR := $(abspath $(BUILD))/gate
GATE_SOURCES = $(SIM_GATE_OPTIONS) $(GATE_CELL_MODELS) $(abspath $(wildcard rtl/macros/*.sv)) \
  +incdir+$(CURDIR)/rtl/common $(CURDIR)/rtl/pkg/alr_pkg.sv $(abspath $(GATE_NETLIST))
GATE_TB = $(addprefix $(CURDIR)/dv/tb/,$(filter-out alr_tb_cover.sv,$(filter %.sv,$(shell cat dv/tb/tb.f))))
.PHONY: gate-reset gate-top gate-netlist

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "FAIL: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@grep -q "^module alr_venc(" $(GATE_NETLIST) || { echo "FAIL: no alr_venc in $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(GATE_SOURCES) $(CURDIR)/dv/gate/tb_reset.sv > $(GATE_DIR)/reset.f
	@printf '%s\n' $(GATE_SOURCES) +define+ALR_GATE_LEVEL +incdir+$(CURDIR)/dv/tb $(GATE_TB) \
	  > $(GATE_DIR)/top.f

gate-reset: gate-netlist
	@mkdir -p $(GATE_DIR)/reset
	@if $(call sim_run,$(GATE_DIR)/reset.f,tb_reset,$(SEED),$(GATE_DIR)/reset) \
	    > $(GATE_DIR)/reset/run.log 2>&1 && grep -q "TEST PASSED" $(GATE_DIR)/reset/run.log; \
	  then echo "PASS gate-reset"; \
	  else tail -20 $(GATE_DIR)/reset/run.log; echo "FAIL gate-reset"; exit 1; fi

# The wall-clock time and the last cycle the testbench logged give the run's speed
gate-top: gate-netlist
	@mkdir -p $(GATE_DIR)/top
	@start=$$SECONDS; \
	if TB_FILELIST=$(GATE_DIR)/top.f TOP_SIM=simulator TOP_CHECK=$(CURDIR)/dv/gate/check_gate.py \
	    bash dv/run_top.sh $(GATE_TEST) $(GATE_DIR)/top/$(GATE_TEST) > $(GATE_DIR)/top/run.log 2>&1; \
	  then verdict=PASS; else verdict=FAIL; tail -20 $(GATE_DIR)/top/run.log; fi; \
	cycles=$$(grep -o '^\[[0-9]*\]' $(GATE_DIR)/top/$(GATE_TEST)/rtl.log | tail -1 | tr -d '[]'); \
	echo "$$verdict gate-top $(GATE_TEST) $${cycles:-no} cycles in $$((SECONDS - start)) s"; \
	[ $$verdict = PASS ]
