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
