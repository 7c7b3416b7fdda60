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

# Synthesis at the slow corner (RVT, SS) with the RAM macros as library cells
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_STD_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS = $(patsubst rtl/macros/%.sv,$(ASAP7_LIB_DIR)/%.lib,$(wildcard rtl/macros/*.sv))
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units built without the rewrites that the equivalence checker finds hardest to prove. The
# check of alr_intra's routed netlist had no answer in its hour with them, on its RTL before
# the registers that synthesis removed were taken out of it; the RTL as it stands was checked
# without them only.
SYN_PROVABLE_UNITS = alr_intra

# $(call syn_run,TOP,OUT_DIR[,STAGES_DIR]): netlist, log, cells and area by module and timing
# summary of one block. The modules of SYN_KEEP that lie inside the block stay modules, so the
# cell report gives each its own figures. With a third argument the inner stages are kept there
# as hints for the equivalence checker.
syn_run = $(SYN_BIN) --top $(1) $(addprefix --lib ,$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)) \
          $(addprefix --dont-use ,$(SYN_DONT_USE)) --sdc syn/alr_venc.sdc --same-polarity \
          $(if $(filter $(1),$(SYN_PROVABLE_UNITS)),--provable) $(addprefix --keep ,$(SYN_KEEP)) $(if $(3),--stages $(3)) --stat $(2)/$(1).stat \
          --threads $(JOBS) -F rtl/alr_venc.f -o $(2)/$(1).v > $(2)/$(1).log 2>&1; \
          grep -E "FLOW-040|FLOW-046|ERROR" $(2)/$(1).log

# Layout: the OpenROAD flow scripts run with the router as OPENROAD_EXE
PNR_BIN ?= laypnr
PNR_EXE = $(shell command -v $(PNR_BIN))

# $(call equiv_layout,UNIT,ROUTED_NETLIST,STAGES_DIR,WORK_DIR): routed netlist against the RTL.
# EQUIV_SETTINGS takes further job keys as KEY=VALUE, such as registers=paired.
equiv_layout = python3 tools/equiv_layout.py $(1) $(2) $(3) $(4) $(EQUIV_SETTINGS)

# Gate-level runs: the kit's cell models with their timing paths and checks off, since the
# netlist is simulated without delays
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
SIM_GATE_OPTIONS = -nospecify --threads $(JOBS)
