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

# Simulate one testbench: $(1) file list, $(2) top, $(3) build folder, $(4) seed, $(5) plusargs,
# $(6) design modules. Every register and memory word of the design modules and of everything below
# them starts from a value drawn from the seed; the testbench keeps the four-state start.
SIM_RANDOM_START = $(if $(strip $(2)),--two-state=random:$(1) $(foreach module,$(2),--two-state-module $(module)))

define SIM_RUN
$(SIM_EXE) sim -f $(1) --top $(2) --seed $(4) $(call SIM_RANDOM_START,$(4),$(6)) +build=$(3) $(5) > $(3)/sim.log 2>&1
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
ASAP7_MACRO_LIBS = $(foreach macro,fakeregfile_32x46 fakeregfile_64x64 \
	fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39,$(ASAP7_LIB_DIR)/$(macro).lib)

# Synthesize and time one build at the slow corner: $(1) top, $(2) file list, $(3) build folder
define SYN_RUN
$(SYN_EXE) tools/synth.tcl $(1) $(2) $(3) $(SYN_THREADS) $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS) > $(3)/synth.log 2>&1 \
  && grep -E 'FLOW-04[0-6]' $(3)/synth.log && cat $(3)/summary.txt
endef

# Elaborate one build with its modules kept, for the count of its macros: $(1) top, $(2) file list,
# $(3) build folder
define MACRO_ELAB_RUN
$(SYN_EXE) elab --top $(1) --keep-hier --threads 1 $(foreach lib,$(ASAP7_MACRO_LIBS),--lib $(lib)) \
  -o $(3)/$(1).v -f $(2) > $(3)/elab.log 2>&1
endef

comma := ,
empty :=
space := $(empty) $(empty)

# Check that the layout and equivalence tools are installed
pnr-tools-check:
	@for tool in $(SYN_EXE) $(PNR_EXE) $(EQ_EXE); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Clock tree options of the router's own, with the skew of every tree held to 100 ps
PNR_CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -max_skew 100

# Layout of one unit: $(1) unit, $(2) absolute build folder of the unit
PNR_RESULTS = $(2)/flow/results/asap7/$(1)/base
PNR_FLOW = cd $(2)/flow && MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk DESIGN_NAME=$(1) OPENROAD_EXE=$$(command -v $(PNR_EXE)) \
  CTS_ARGS="$(PNR_CTS_ARGS)"

# Synthesize the unit at the slow corner and keep the stages for the equivalence check.
# $(3) holds the unit's parameter overrides as NAME=VALUE words, empty for the default size, and
# $(4) the submodules kept as black boxes, each named by its parameters.
define PNR_SYN_RUN
mkdir -p $(2)/syn && SYN_STAGES=$(2)/syn/stages SYN_PARAMETERS="$(3)" SYN_BOXES="$(4)" $(SYN_EXE) tools/synth.tcl $(1) \
  $(PNR_FILE_LIST) $(2)/syn $(SYN_THREADS) $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS) > $(2)/syn/synth.log 2>&1 \
  && grep -E 'FLOW-040' $(2)/syn/synth.log
endef

# Write the ports of the unit's black boxes ($(2)/syn/boxes/ref.v.boxes), with the names that
# synthesis gives them
define PNR_BOXES_RUN
rm -rf $(2)/syn/boxes && mkdir -p $(2)/syn/boxes \
  && box_parameters="" && for word in $(3); do box_parameters="$$box_parameters -G $$word"; done \
  && box_options="" && for box in $(4); do box_options="$$box_options --blackbox $$box"; done \
  && $(SYN_EXE) ref --top $(1) $$box_parameters $$box_options --boxes-by-parameters \
     $(foreach lib,$(ASAP7_MACRO_LIBS),--lib $(lib)) -o $(2)/syn/boxes/ref.v -f $(PNR_FILE_LIST) > $(2)/syn/boxes/ref.log 2>&1
endef

# Take the netlist through floorplan, placement, clock tree and routing, then report the routed unit.
# $(3) holds layout settings of the unit as NAME=VALUE words.
define PNR_LAYOUT_RUN
mkdir -p $(call PNR_RESULTS,$(1),$(2)) \
  && cp $(2)/syn/$(1).v $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.v \
  && cp syn/constraints.sdc $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.sdc \
  && $(call PNR_FLOW,$(1),$(2)) $(3) -o ./results/asap7/$(1)/base/1_2_yosys.v -o ./results/asap7/$(1)/base/1_2_yosys.sdc \
     route > $(2)/layout.log 2>&1 \
  && $(call PNR_FLOW,$(1),$(2)) $(3) run RUN_SCRIPT=$(CURDIR)/pnr/report.tcl RUN_LOG_NAME_STEM=6_report > $(2)/report.log 2>&1
endef

# Prove the routed netlist equal to the RTL, with the macros compared at their pins.
# The reference takes the same parameter overrides $(3) and black boxes $(4) as the synthesis,
# and the boxes are put back into the routed netlist of a unit laid out as its own logic. $(5)
# names the unit as PNR_RESET_SYNC_UNITS does.
define PNR_EQ_RUN
rm -rf $(2)/eq && mkdir -p $(2)/eq/in \
  && ref_parameters="" && for word in $(3); do ref_parameters="$$ref_parameters -G $$word"; done \
  && box_options="" && for box in $(4); do box_options="$$box_options --blackbox $$box"; done \
  && $(SYN_EXE) ref --top $(1) $$ref_parameters $(foreach lib,$(ASAP7_MACRO_LIBS),--lib $(lib)) -o $(2)/eq/in/ref.v \
     $${box_options:+$$box_options --boxes-by-parameters} \
     --findings $(2)/eq/in/ref.found -f $(PNR_FILE_LIST) > $(2)/eq/ref.log 2>&1 \
  && if [ -n "$$box_options" ]; then \
       $(PYTHON) pnr/glue.py join $(call PNR_RESULTS,$(1),$(2))/5_route.v $(2)/syn/glue.json $(2)/eq/in/net.v; \
     else cp $(call PNR_RESULTS,$(1),$(2))/5_route.v $(2)/eq/in/net.v; fi \
  && cp -r $(2)/syn/stages $(2)/eq/in/stages \
  && clocks="" && control_rule="" \
  && if grep -qE '^\s*input\s+clk\s*;' $(2)/eq/in/net.v; then clocks="'clk'"; fi \
  && if grep -qE '^\s*input\s+panel_clk\s*;' $(2)/eq/in/net.v; then \
       clocks="$${clocks:+$$clocks, }'panel_clk'"; control_rule="control_rule: off"; fi \
  && case " $(PNR_RESET_SYNC_UNITS) " in *" $(5) "*) control_rule="control_rule: off";; esac \
  && { echo "input_paths:"; \
       echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
       echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
       echo "verilog_design1_top: '$(1)'"; \
       echo "verilog_design2_top: '$(1)'"; \
       echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)'))]"; \
       echo "mode: replace"; \
       echo "golden_x: free"; \
       echo "coarse_cells: true"; \
       echo "clock: [$$clocks]"; \
       test -z "$$control_rule" || echo "$$control_rule"; \
       echo "hints: ['in/stages']"; \
       echo "threads: $(SYN_THREADS)"; \
       echo "budget_wall_s: $(PNR_EQ_SECONDS)"; } > $(2)/eq/job.yaml \
  && cd $(2)/eq && { $(EQ_EXE) --config job.yaml > eq.log 2>&1; echo "equivalence_exit $$?" > ../equivalence.txt; }
endef

# Simulate a synthesized netlist: $(1) cell models and netlist, $(2) file list, $(3) top, $(4) build
# folder, $(5) seed, $(6) plusargs. The cells' specify blocks are left out, and every register,
# memory word and cell output starts at X, with no random start.
define GATE_SIM_RUN
$(SIM_EXE) sim -nospecify --timescale 1ns/1ps $(1) -f $(2) --top $(3) --seed $(5) +build=$(4) $(6) > $(4)/sim.log 2>&1
endef
