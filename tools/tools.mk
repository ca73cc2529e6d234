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

# Elaborate one build and refuse latches, loops, undriven and multiply driven nets
define ELAB_RUN
$(SYN_EXE) lint --top $(1) --rules chip --no-latches --blackbox amv_clock_gate -f $(2) > $(3)/elab.log 2>&1
endef

# ASAP7 slow-corner libraries of the stock flow, sequential cells first because the first library sets the units
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Synthesize and time one build at the slow corner: $(1) top, $(2) file list, $(3) build folder
define SYN_RUN
$(SYN_EXE) --top $(1) $(foreach lib,$(ASAP7_SS_LIBS),--lib $(lib)) --threads $(SYN_THREADS) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
  --sdc syn/constraints.sdc --same-polarity --stat $(3)/cells.txt -o $(3)/$(1).v -f $(2) > $(3)/synth.log 2>&1 \
  && grep -E 'FLOW-04[0-6]' $(3)/synth.log
endef
