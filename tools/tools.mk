# Commands of the simulator, synthesis, router and equivalence checker.
# Everything outside tools/ reaches them through these variables.

SIM_BIN ?= poppy
SYN_BIN ?= gatesyn

# $(call sim_run,FILELIST,TOP,SEED,BUILD_DIR)
sim_run = $(SIM_BIN) sim -F $(1) --top $(2) --seed $(3) --cache $(4)/sim-cache +seed=$(3)

# $(call sim_run_random,FILELIST,TOP,SEED,BUILD_DIR,DUT)
sim_run_random = $(call sim_run,$(1),$(2),$(3),$(4)) --two-state=random:$(3) --two-state-module $(5)

# Design read whole: no latch, loop, undriven or multiply driven net
ELAB_CMD = $(SYN_BIN) lint --top alr_venc --rules chip --no-latches \
           $(addprefix --ours ,$(wildcard rtl/macros/*.sv)) -F rtl/alr_venc.f
