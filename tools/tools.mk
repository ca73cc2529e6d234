# Team tool commands
# Every command that names the simulator, synthesis, the router or the
# equivalence checker is defined here and only here.

SIM_EXE ?= poppy
SYN_EXE ?= gatesyn
PNR_EXE ?= laypnr
EQ_EXE ?= eqcheck

# Check that the team tools are installed
tools-check:
	@for tool in $(SIM_EXE) $(SYN_EXE); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Simulate one testbench: $(1) file list, $(2) top, $(3) build folder, $(4) seed, $(5) plusargs
define SIM_RUN
$(SIM_EXE) sim -f $(1) --top $(2) --seed $(4) +build=$(3) $(5) > $(3)/sim.log 2>&1
endef

# Simulation models of the memory macros, read as trusted cells by the elaboration check
MACRO_MODELS = $(sort $(wildcard dv/macros/*.v))

# Elaborate one build and refuse latches, loops, undriven and multiply driven nets
define ELAB_RUN
$(SYN_EXE) lint --top $(1) --rules chip --no-latches --blackbox amv_clock_gate \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) -f $(2) > $(3)/elab.log 2>&1
endef

# ASAP7 slow-corner libraries of the stock flow, sequential cells first because the first library sets the units
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Memory macros that the RAM wrappers place, one corner only; they go last because their time unit is ns
ASAP7_MACRO_LIBS = $(foreach macro,fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
	fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39,$(ASAP7_LIB_DIR)/$(macro).lib)

# Synthesize and time one build at the slow corner: $(1) top, $(2) file list, $(3) build folder
define SYN_RUN
$(SYN_EXE) tools/synth.tcl $(1) $(2) $(3) $(SYN_THREADS) $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS) > $(3)/synth.log 2>&1 \
  && grep -E 'FLOW-04[0-6]' $(3)/synth.log && cat $(3)/summary.txt
endef
