# Aude-MVS build and test

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
PYTHON ?= python3

include tools/tools.mk

BUILDS := $(basename $(notdir $(wildcard rtl/amv_*_top.f)))
UNIT_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))

# Design modules of each testbench, which start from a random state drawn from the seed
M2M_DUT := amv_m2m_top
INLINE_DUT := amv_inline_top
UNIT_DUT = $(shell grep -v '^#' dv/unit/$(1)/dut.txt 2>/dev/null)

# Check that a unit test names its design modules and that each is a module of rtl/, because the
# simulator takes an unknown name without a word and would then start the design from X
define DUT_CHECK
test -f dv/unit/$(1)/dut.txt || { echo "unit-$(1): dv/unit/$(1)/dut.txt is missing"; exit 1; }; \
for module in $(call UNIT_DUT,$(1)); do \
  grep -rqE "^module $$module\b" rtl || { echo "unit-$(1): $$module is no module of rtl/"; exit 1; }; \
done
endef

.PHONY: all ci microcode mutants synth synth-module macro-count gate-reset gate-reset-probe pnr formal coverage lint lint-verilator lint-slang elab test test-long model-test tools-check list-tests

all: lint elab test

# Continuous integration: the test command of the README. Every part starts at once, and the parts
# take their processes from one budget of CI_JOBS (the number of cores) through make's job server, so
# that the long tests, coverage runs and proofs start first and the short ones fill the gaps. Every
# line of a part is marked with its name, and a part that fails fails make ci once the others end.
CI_JOBS ?= $(shell nproc)
CI_PARTS := lint elab test coverage formal mutants

ci:
	@rm -rf $(BUILD)/ci && mkdir -p $(BUILD)/ci
	@echo "ci: $(CI_PARTS) on $(CI_JOBS) jobs"
	+@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-,$(CI_PARTS)); status=$$?; \
	  echo "ci: part      result     wall  processor"; \
	  for part in $(CI_PARTS); do \
	    code=none; seconds=-; cpu=-; \
	    if [ -f $(BUILD)/ci/$$part.txt ]; then read code seconds cpu < $(BUILD)/ci/$$part.txt; fi; \
	    case $$code in 0) result=passed;; none) result="not run";; *) result=failed;; esac; \
	    printf 'ci: %-9s %-8s %6s s %8s s\n' $$part "$$result" $$seconds $$cpu; \
	  done; \
	  cpu=$$(cat $(BUILD)/ci/*.txt 2>/dev/null | awk '{total += $$3} END {printf "%.0f", total}'); \
	  echo "ci: $$(( $$(date +%s) - start )) s wall, $$cpu s ($$(( cpu / 60 )) min) processor time"; \
	  if [ $$status -ne 0 ]; then echo "CI FAILED"; exit 1; fi; echo "CI PASSED"

# One part of make ci
ci-%:
	+@$(PYTHON) dv/ci_part.py $* $(BUILD)/ci/$*.txt -- $(MAKE) --no-print-directory $* $(CI_ARGS_$*)

# Each runner may use every job, and the job server keeps their sum to CI_JOBS
CI_ARGS_test = TEST_JOBS=$(CI_JOBS)
CI_ARGS_coverage = COVERAGE_FLAGS="--jobs $(CI_JOBS) $(COVERAGE_FLAGS)"
CI_ARGS_formal = FORMAL_JOBS=$(CI_JOBS)
CI_ARGS_mutants = MUTANT_JOBS=$(CI_JOBS)

# Lint every shipped build
lint: lint-verilator lint-slang

# One build a target, so that both can run at once under make -j
lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint: Verilator -Wall on $*"
	@verilator --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/$*.f --top-module $* \
	  > $(BUILD)/lint/$*.verilator.log 2>&1 || { cat $(BUILD)/lint/$*.verilator.log; exit 1; }

lint-slang:
	@mkdir -p $(BUILD)/lint
	@for top in $(BUILDS); do \
	  echo "lint: slang on $$top"; \
	  slang -q --top $$top -f rtl/$$top.f > $(BUILD)/lint/$$top.slang.log 2>&1 \
	    || { cat $(BUILD)/lint/$$top.slang.log; exit 1; }; \
	  if grep -q "warning" $(BUILD)/lint/$$top.slang.log; then cat $(BUILD)/lint/$$top.slang.log; exit 1; fi; \
	done

# Elaborate every shipped build in synthesis
elab: tools-check
	@mkdir -p $(BUILD)/elab
	@for top in $(BUILDS); do \
	  echo "elab: $$top"; \
	  mkdir -p $(BUILD)/elab/$$top; \
	  $(call ELAB_RUN,$$top,rtl/$$top.f,$(BUILD)/elab/$$top) || { cat $(BUILD)/elab/$$top/elab.log; exit 1; }; \
	done

# Run every test but those of dv/tests_long.txt; known failures are listed in dv/known_failures.txt
TEST_JOBS ?= $(shell nproc)

test:
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(TEST_JOBS)

# Run the tests of dv/tests_long.txt, outside CI and before every release
test-long:
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(TEST_JOBS) --long

list-tests:
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --list
	@echo "test-long:"
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --list --long

# Reference model tests
model-test:
	@cd dv/model && $(PYTHON) -m pytest -q tests

# One unit test, whose file list is copied into its build folder with the include folders that
# name the default build folder moved to BUILD
unit-%: tools-check
	@rm -rf $(BUILD)/unit/$* && mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$* > $(BUILD)/unit/$*/gen.log 2>&1 \
	  || { cat $(BUILD)/unit/$*/gen.log; exit 1; }; fi
	@$(call DUT_CHECK,$*)
	@sed 's|^+incdir+build/|+incdir+$(BUILD)/|' dv/unit/$*/files.f > $(BUILD)/unit/$*/files.f
	@$(call SIM_RUN,$(BUILD)/unit/$*/files.f,tb_$*,$(BUILD)/unit/$*,$(SEED),,$(call UNIT_DUT,$*)) \
	  && grep -q "TEST PASSED" $(BUILD)/unit/$*/sim.log \
	  || { tail -n 40 $(BUILD)/unit/$*/sim.log; exit 1; }

# One top-level test of the memory-to-memory build
top-%: tools-check
	@rm -rf $(BUILD)/top/$* && mkdir -p $(BUILD)/top/$*
	@$(call SIM_RUN,dv/tb/tb_m2m.f,tb_m2m,$(BUILD)/top/$*,$(SEED),+test=$*,$(M2M_DUT)) \
	  && grep -q "TEST PASSED" $(BUILD)/top/$*/sim.log \
	  || { tail -n 40 $(BUILD)/top/$*/sim.log; exit 1; }

# Top-level tests of the memory-to-memory build with expected files from the model: the e2e_ tests and illegal_axi
TOP_MODEL_TESTS := $(filter e2e_%,$(shell awk '!/^#/ {print $$1}' dv/tb/tests.txt)) illegal_axi

$(addprefix top-,$(TOP_MODEL_TESTS)): top-%: tools-check
	@rm -rf $(BUILD)/top/$* && mkdir -p $(BUILD)/top/$*
	@$(PYTHON) dv/tb/gen_e2e.py $(BUILD)/top/$* $* --cache $(BUILD)/top/model_cache > $(BUILD)/top/$*/gen.log 2>&1 \
	  || { cat $(BUILD)/top/$*/gen.log; exit 1; }
	@$(call SIM_RUN,dv/tb/tb_m2m.f,tb_m2m,$(BUILD)/top/$*,$(SEED),+test=$*,$(M2M_DUT)) \
	  && grep -q "TEST PASSED" $(BUILD)/top/$*/sim.log \
	  || { tail -n 40 $(BUILD)/top/$*/sim.log; exit 1; }

# Synthesized netlist of the memory-to-memory build (make synth), simulated with the platform's
# cell models and the macro models of dv/macros
NETLIST ?= $(BUILD)/synth/amv_m2m_top/amv_m2m_top.v
ASAP7_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(ASAP7_CELL_DIR)/empty.v
GATE_PORT ?= axi_arvalid

# Check that the netlist and the cell models are there
define NETLIST_CHECK
test -n "$(FLOW_HOME)" || { echo "$(1): set FLOW_HOME to the OpenROAD flow scripts"; exit 1; }; \
test -f "$(NETLIST)" || { echo "$(1): no netlist $(NETLIST), run make synth first"; exit 1; }; \
test -n "$(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_*.v)" \
  || { echo "$(1): no cell models in $(ASAP7_CELL_DIR)"; exit 1; }
endef

# One top-level test of tb_m2m on the netlist, with every check at the ports, for example
# make gate-e2e_short_band
gate-%: tools-check
	@$(call NETLIST_CHECK,gate-$*)
	@rm -rf $(BUILD)/gate/$* && mkdir -p $(BUILD)/gate/$*
	@if echo " $(TOP_MODEL_TESTS) " | grep -q " $* "; then \
	  $(PYTHON) dv/tb/gen_e2e.py $(BUILD)/gate/$* $* --cache $(BUILD)/top/model_cache > $(BUILD)/gate/$*/gen.log 2>&1 \
	    || { cat $(BUILD)/gate/$*/gen.log; exit 1; }; \
	fi
	@echo "gate-$*: simulating $(NETLIST), log in $(BUILD)/gate/$*/sim.log"
	@$(call GATE_SIM_RUN,$(ASAP7_CELL_MODELS) $(NETLIST),dv/tb/tb_m2m_netlist.f,tb_m2m,$(BUILD)/gate/$*,$(SEED),+test=$* $(GATE_PLUSARGS)) \
	  && grep -q "TEST PASSED" $(BUILD)/gate/$*/sim.log \
	  || { tail -n 40 $(BUILD)/gate/$*/sim.log; exit 1; }
	@grep "ran .* APB accesses" $(BUILD)/gate/$*/sim.log

# Reset of the netlist from X: every control output known in and after reset
gate-reset: tools-check
	@$(call NETLIST_CHECK,gate-reset)
	@rm -rf $(BUILD)/gate/reset && mkdir -p $(BUILD)/gate/reset
	@echo "gate-reset: simulating $(NETLIST) from X, log in $(BUILD)/gate/reset/sim.log"
	@$(call GATE_SIM_RUN,$(ASAP7_CELL_MODELS) $(NETLIST),dv/tb/tb_m2m_reset.f,tb_m2m_reset,$(BUILD)/gate/reset,$(SEED),) \
	  && grep -q "TEST PASSED" $(BUILD)/gate/reset/sim.log \
	  || { grep -E "^(ERROR|FATAL)" $(BUILD)/gate/reset/sim.log | sort | uniq -c | sort -rn | head -n 20; \
	       tail -n 3 $(BUILD)/gate/reset/sim.log; exit 1; }
	@grep "cycles checked" $(BUILD)/gate/reset/sim.log

# Deliberate test bug on a copy of the netlist: the flop that drives GATE_PORT loses its
# asynchronous reset, and the reset test must then fail on an unknown GATE_PORT
gate-reset-probe: tools-check
	@$(call NETLIST_CHECK,gate-reset-probe)
	@rm -rf $(BUILD)/gate/reset_probe && mkdir -p $(BUILD)/gate/reset_probe
	@$(PYTHON) dv/tb/netlist_unreset.py $(NETLIST) $(BUILD)/gate/reset_probe/netlist.v $(GATE_PORT)
	@echo "gate-reset-probe: simulating the copy from X, log in $(BUILD)/gate/reset_probe/sim.log"
	@$(call GATE_SIM_RUN,$(ASAP7_CELL_MODELS) $(BUILD)/gate/reset_probe/netlist.v,dv/tb/tb_m2m_reset.f,tb_m2m_reset,$(BUILD)/gate/reset_probe,$(SEED),); \
	  if grep -q "TEST PASSED" $(BUILD)/gate/reset_probe/sim.log; then \
	    echo "gate-reset-probe: the reset test passed with the flop behind $(GATE_PORT) unreset"; exit 1; \
	  fi; \
	  grep -q "tb: $(GATE_PORT) is [xz]" $(BUILD)/gate/reset_probe/sim.log \
	    || { echo "gate-reset-probe: the reset test did not report $(GATE_PORT) unknown"; \
	         tail -n 20 $(BUILD)/gate/reset_probe/sim.log; exit 1; }; \
	  grep -m 3 "tb: $(GATE_PORT) is [xz]" $(BUILD)/gate/reset_probe/sim.log; \
	  echo "gate-reset-probe: the reset test failed on an unknown $(GATE_PORT)"

# Deliberate test bugs of dv/mutants/mutants.tsv, each run on a copy
MUTANT_JOBS ?= $(shell nproc)

mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

# Assemble the microcode image from its source
microcode:
	@$(PYTHON) sw/microcode/amv_asm.py sw/microcode/assembly.asm -o sw/microcode/assembly.hex

# Full-size LDLT engine test at 192x108 (band 110), outside the regular suite because the model takes minutes
unit-ldlt_engine-full: tools-check
	@rm -rf $(BUILD)/unit/ldlt_engine_full && mkdir -p $(BUILD)/unit/ldlt_engine_full
	@$(PYTHON) dv/unit/ldlt_engine/gen.py $(BUILD)/unit/ldlt_engine_full --full > $(BUILD)/unit/ldlt_engine_full/gen.log 2>&1 \
	  || { cat $(BUILD)/unit/ldlt_engine_full/gen.log; exit 1; }
	@$(call SIM_RUN,dv/unit/ldlt_engine/files.f,tb_ldlt_engine,$(BUILD)/unit/ldlt_engine_full,$(SEED),,$(call UNIT_DUT,ldlt_engine)) \
	  && grep -q "TEST PASSED" $(BUILD)/unit/ldlt_engine_full/sim.log \
	  || { tail -n 40 $(BUILD)/unit/ldlt_engine_full/sim.log; exit 1; }
	@grep -i "cycles" $(BUILD)/unit/ldlt_engine_full/sim.log | tail -n 3

# Synthesize and time every shipped build at full size, slow corner; FLOW_HOME names the OpenROAD flow scripts
SYN_THREADS ?= 2
synth: tools-check
	@test -n "$(FLOW_HOME)" || { echo "synth: set FLOW_HOME to the OpenROAD flow scripts"; exit 1; }
	@for top in $(BUILDS); do \
	  echo "synth: $$top"; \
	  mkdir -p $(BUILD)/synth/$$top; \
	  $(call SYN_RUN,$$top,rtl/$$top.f,$(BUILD)/synth/$$top) || { tail -n 30 $(BUILD)/synth/$$top/synth.log; exit 1; }; \
	  $(PYTHON) syn/area_by_unit.py $(BUILD)/synth/$$top/$$top.v $(BUILD)/synth/$$top/cells.txt $$top \
	    --liberty $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS) > $(BUILD)/synth/$$top/units.txt || exit 1; \
	  cat $(BUILD)/synth/$$top/units.txt; \
	done

# Synthesize and time one module alone at the slow corner, for example make synth-module TOP=amv_qft_stripe
synth-module: tools-check
	@test -n "$(TOP)" || { echo "synth-module: set TOP to a module of the memory-to-memory build"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth-module: set FLOW_HOME to the OpenROAD flow scripts"; exit 1; }
	@echo "synth-module: $(TOP)"
	@mkdir -p $(BUILD)/synth/$(TOP)
	@$(call SYN_RUN,$(TOP),rtl/amv_m2m_top.f,$(BUILD)/synth/$(TOP)) \
	  || { tail -n 30 $(BUILD)/synth/$(TOP)/synth.log; exit 1; }

# Count the memory macros of every shipped build through its module hierarchy, without synthesis
macro-count: tools-check
	@test -n "$(FLOW_HOME)" || { echo "macro-count: set FLOW_HOME to the OpenROAD flow scripts"; exit 1; }
	@for top in $(BUILDS); do \
	  echo "macro-count: $$top"; \
	  mkdir -p $(BUILD)/macros/$$top; \
	  $(call MACRO_ELAB_RUN,$$top,rtl/$$top.f,$(BUILD)/macros/$$top) || { cat $(BUILD)/macros/$$top/elab.log; exit 1; }; \
	  $(PYTHON) syn/macro_count.py $(BUILD)/macros/$$top/$$top.v $$top --liberty $(ASAP7_MACRO_LIBS) \
	    > $(BUILD)/macros/$$top/macros.txt || exit 1; \
	  cat $(BUILD)/macros/$$top/macros.txt; \
	done

# Place and route unit by unit at the slow and fast corners, for example make pnr UNITS=amv_regs.
# FLOW_HOME names the OpenROAD flow scripts. The units laid out whole are listed from the smallest
# up, then those laid out as their own logic, and PNR_JOBS of them run at once from the end of the
# list. Each unit of PNR_GLUE is laid out as its own logic, with the submodules named there kept
# as black boxes and laid out as units of their own.
# Units without a submodule of their size are laid out at the sizes of PNR_PARAMETERS, which
# synthesis and the equivalence reference both take whatever the cell count. A unit named
# MODULE@VARIANT lays out MODULE with the parameters that PNR_PARAMETERS gives the variant. Any unit
# of more than PNR_CELLS_MAX cells after synthesis that is not at a reduced size fails.
PNR_UNITS := amv_watchdog amv_unpack amv_sobel amv_stream_in amv_fp_mul amv_axi_rd_arb amv_line_buffer \
	amv_scene_cut amv_box_filter amv_panel_out amv_axi_guard amv_axi_wr_arb amv_solver_ly_write \
	amv_frame_fetch amv_frame_writer amv_fp_recip amv_ldlt_record amv_solver_ly_read amv_frame_sched \
	amv_solver_warp_write amv_normalize amv_regs amv_scaler amv_grid_sample amv_features amv_binner \
	amv_ram_tree amv_asm_feed_words amv_asm_core amv_asm_feeder amv_matcher amv_ewa_lattice amv_ewa_mul amv_ewa_lane \
	amv_warp_fetch amv_warp_axis amv_warp_view amv_map_store amv_window_queue amv_window_sums \
	amv_window_port amv_window_bank amv_phase_norm amv_sal_mul amv_fft_stage amv_pcs_lane amv_pcs_dot \
	amv_fp_pack amv_fp_to_fixed amv_ldlt_lanes amv_l1_cache \
	amv_core amv_solver_mem amv_fft amv_inline_top amv_analysis_stage amv_solve_stage \
	amv_render_stage amv_ldlt_engine amv_ewa_unit amv_ewa_raster amv_saliency amv_warp_interp \
	amv_back_sub amv_ewa_setup amv_qft_stripe amv_window \
	amv_regs@inline amv_frame_sched@inline amv_core@inline amv_analysis_stage@inline amv_render_stage@inline
UNITS ?= $(PNR_UNITS)
PNR_FILE_LIST ?= rtl/amv_inline_top.f
# Units whose own reset synchronizer, or that of a submodule, drives the resets of their registers
PNR_RESET_SYNC_UNITS := amv_axi_guard amv_panel_out amv_inline_top amv_core amv_core@inline amv_solve_stage \
	amv_analysis_stage@inline
PNR_EQ_SECONDS ?= 3600
PNR_CELLS_MAX := 40000
# Units laid out at other sizes than their defaults, with their parameter overrides
PNR_PARAMETERS := pnr/parameters.txt
# Units laid out as their own logic, with the submodules kept as black boxes. Their box pins reach
# registers with little logic between, so they take a lower utilization for the hold buffers.
PNR_GLUE := pnr/glue.txt
PNR_GLUE_UTILIZATION := 20
# Layout settings of single units, with their reasons
PNR_SETTINGS := pnr/settings.txt
PNR_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
PNR_BUILD = $(abspath $(BUILD))/pnr
reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))
# The words that a file of units gives the unit $$unit of a recipe
pnr_words = $$(awk -v unit=$$unit '$$1 == unit {$$1 = ""; print}' $(1))

pnr: pnr-tools-check
	@test -n "$(FLOW_HOME)" || { echo "pnr: set FLOW_HOME to the OpenROAD flow scripts"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(call reverse,$(UNITS))); \
	  status=$$?; \
	  $(PYTHON) pnr/check.py $(addprefix $(PNR_BUILD)/,$(UNITS)) && exit $$status

# Synthesis, layout, report and equivalence check of one unit
pnr-unit-%:
	@unit=$*; module=$${unit%@*}; folder=$(PNR_BUILD)/$$unit; \
	  rm -rf $$folder && mkdir -p $$folder; \
	  start=$$(date +%s); \
	  parameters=$(call pnr_words,$(PNR_PARAMETERS)); \
	  boxes=$(call pnr_words,$(PNR_GLUE)); \
	  echo "parameters $$(echo $${parameters:-none} | tr ' ' ',')" > $$folder/parameters.txt; \
	  echo "boxes $$(echo $$boxes | wc -w)" >> $$folder/parameters.txt; \
	  echo "module $$module" >> $$folder/parameters.txt; \
	  echo "pnr: $$unit synthesis$${parameters:+, at$$parameters}$${boxes:+, without$$boxes}"; \
	  ( $(call PNR_SYN_RUN,$$module,$$folder,$$parameters,$$boxes) ) || { tail -n 20 $$folder/syn/synth.log; exit 1; }; \
	  if [ -n "$$boxes" ]; then \
	    ( $(call PNR_BOXES_RUN,$$module,$$folder,$$parameters,$$boxes) ) || { tail -n 20 $$folder/syn/boxes/ref.log; exit 1; }; \
	    mv $$folder/syn/$$module.v $$folder/syn/$$module.boxes.v; \
	    $(PYTHON) pnr/glue.py cut $$folder/syn/$$module.boxes.v $$folder/syn/boxes/ref.v.boxes $$module \
	      $$folder/syn/$$module.v $$folder/syn/glue.json $$boxes || exit 1; \
	  fi; \
	  echo "synthesis_s $$(( $$(date +%s) - start ))" >> $$folder/times.txt; \
	  cells=$$(awk '$$1 == "cells" {print $$2}' $$folder/syn/summary.txt); \
	  if { [ -z "$$parameters" ] || [ "$$unit" != "$$module" ]; } && [ "$${cells:-0}" -gt $(PNR_CELLS_MAX) ]; then \
	    echo "pnr: $$unit has $$cells cells after synthesis, more than $(PNR_CELLS_MAX)"; \
	    exit 1; \
	  fi; \
	  start=$$(date +%s); \
	  echo "pnr: $$unit layout"; \
	  settings="$${boxes:+CORE_UTILIZATION=$(PNR_GLUE_UTILIZATION)} $(call pnr_words,$(PNR_SETTINGS))"; \
	  ( $(call PNR_LAYOUT_RUN,$$module,$$folder,$$settings) ) || { tail -n 20 $$folder/layout.log $$folder/report.log; exit 1; }; \
	  echo "layout_s $$(( $$(date +%s) - start ))" >> $$folder/times.txt; \
	  start=$$(date +%s); \
	  echo "pnr: $$unit equivalence"; \
	  ( $(call PNR_EQ_RUN,$$module,$$folder,$$parameters,$$boxes,$$unit) ); \
	  echo "equivalence_s $$(( $$(date +%s) - start ))" >> $$folder/times.txt; \
	  $(PYTHON) pnr/check.py $$folder | tail -n 1; \
	  $(PYTHON) pnr/check.py $$folder > /dev/null

# Inline tests with video, with their expected files from the model; renders are kept between tests
INLINE_VIDEO_TESTS := frames sink_random delay_min delay_max input_gaps full_rate early_sof \
	core_reset_video panel_reset_video config_error inline_errors deadline scene_cut shadow trunc_resize por \
	deadline_sof early_end illegal_axi short_band nomatch baseline2 \
	recovery_midline recovery_midframe recovery_double recovery_cut recovery_late_solve cut_resize limits \
	early_end_all_rows early_end_all_rows_twice early_end_few_rows late_below_panel delay_margin_limit \
	panel_step_limit

$(addprefix inline-,$(INLINE_VIDEO_TESTS)): inline-%: tools-check
	@rm -rf $(BUILD)/inline/$* && mkdir -p $(BUILD)/inline/$*
	@$(PYTHON) dv/tb/gen_inline.py $(BUILD)/inline/$* $* --cache $(BUILD)/inline/model_cache \
	  > $(BUILD)/inline/$*/gen.log 2>&1 || { cat $(BUILD)/inline/$*/gen.log; exit 1; }
	@$(call SIM_RUN,dv/tb/tb_inline.f,tb_inline,$(BUILD)/inline/$*,$(SEED),+test=$*,$(INLINE_DUT)) \
	  && grep -q "TEST PASSED" $(BUILD)/inline/$*/sim.log \
	  || { tail -n 40 $(BUILD)/inline/$*/sim.log; exit 1; }

# Inline target at 1080p geometry and the 1080p60 line period over a band of 96 input lines at the
# anti-aliasing limit of the lattice, at the smallest and then the largest delay
# (TARGET_PLUSARGS=+target_largest_first swaps them), outside the regular suite because it
# simulates a full 1080p frame and its solve first; reports delay, late, early and output-wait
# counts, the weight sums and the splats of the band that take more than one EWA pass
inline-target: tools-check
	@rm -rf $(BUILD)/inline/target && mkdir -p $(BUILD)/inline/target
	@$(PYTHON) dv/tb/gen_inline.py $(BUILD)/inline/target target > $(BUILD)/inline/target/gen.log 2>&1 \
	  || { cat $(BUILD)/inline/target/gen.log; exit 1; }
	@$(call SIM_RUN,dv/tb/tb_inline.f,tb_inline,$(BUILD)/inline/target,$(SEED),+test=target $(TARGET_PLUSARGS),$(INLINE_DUT)) \
	  ; grep "target:" $(BUILD)/inline/target/sim.log; grep -q "TEST PASSED" $(BUILD)/inline/target/sim.log \
	  || { tail -n 40 $(BUILD)/inline/target/sim.log; exit 1; }

# Inline stream at full size and the 1080p60 line timing: two whole half-resolution side-by-side
# frames and the first lines of two more under the warp that the known shift implies, at the smallest
# and largest delay and the anti-aliasing limit, outside the regular suite; reports delay, late,
# early and output-wait counts and vin_tready low per frame, then compares output frame 1 with the
# model
inline-stream-full: tools-check
	@rm -rf $(BUILD)/inline/stream_full && mkdir -p $(BUILD)/inline/stream_full
	@$(PYTHON) dv/tb/gen_inline.py $(BUILD)/inline/stream_full stream_full > $(BUILD)/inline/stream_full/gen.log 2>&1 \
	  || { cat $(BUILD)/inline/stream_full/gen.log; exit 1; }
	@$(call SIM_RUN,dv/tb/tb_inline.f,tb_inline,$(BUILD)/inline/stream_full,$(SEED),+test=stream_full,$(INLINE_DUT)) \
	  ; grep -E "^(stream|vin):|video: output frame" $(BUILD)/inline/stream_full/sim.log; \
	  grep -q "TEST PASSED" $(BUILD)/inline/stream_full/sim.log \
	  || { tail -n 40 $(BUILD)/inline/stream_full/sim.log; exit 1; }
	@$(PYTHON) dv/tb/compare_stream.py $(BUILD)/inline/stream_full > $(BUILD)/inline/stream_full/compare.log 2>&1 \
	  ; grep "compare:" $(BUILD)/inline/stream_full/compare.log; grep -q "COMPARE PASSED" $(BUILD)/inline/stream_full/compare.log \
	  || { tail -n 20 $(BUILD)/inline/stream_full/compare.log; exit 1; }

# One top-level test of the inline build
inline-%: tools-check
	@rm -rf $(BUILD)/inline/$* && mkdir -p $(BUILD)/inline/$*
	@$(call SIM_RUN,dv/tb/tb_inline.f,tb_inline,$(BUILD)/inline/$*,$(SEED),+test=$*,$(INLINE_DUT)) \
	  && grep -q "TEST PASSED" $(BUILD)/inline/$*/sim.log \
	  || { tail -n 40 $(BUILD)/inline/$*/sim.log; exit 1; }

# Full-size solve at 192x108 with every cell at the four-point cap; reports the cycles of the four solves
unit-solve_stage-full: tools-check
	@rm -rf $(BUILD)/unit/solve_stage_full && mkdir -p $(BUILD)/unit/solve_stage_full
	@$(PYTHON) dv/unit/solve_stage/gen.py $(BUILD)/unit/solve_stage_full --full > $(BUILD)/unit/solve_stage_full/gen.log 2>&1 \
	  || { cat $(BUILD)/unit/solve_stage_full/gen.log; exit 1; }
	@$(call SIM_RUN,dv/unit/solve_stage/files.f,tb_solve_stage,$(BUILD)/unit/solve_stage_full,$(SEED),+full,$(call UNIT_DUT,solve_stage)) \
	  && grep -q "TEST PASSED" $(BUILD)/unit/solve_stage_full/sim.log \
	  || { tail -n 40 $(BUILD)/unit/solve_stage_full/sim.log; exit 1; }
	@grep "full:" $(BUILD)/unit/solve_stage_full/sim.log

# Full-size analysis of one 1080p side-by-side frame at 512x288 on a 192x108 grid; reports the cycles of the frame
unit-analysis_stage-full: tools-check
	@rm -rf $(BUILD)/unit/analysis_stage_full && mkdir -p $(BUILD)/unit/analysis_stage_full
	@$(PYTHON) dv/unit/analysis_stage/gen.py $(BUILD)/unit/analysis_stage_full --full > $(BUILD)/unit/analysis_stage_full/gen.log 2>&1 \
	  || { cat $(BUILD)/unit/analysis_stage_full/gen.log; exit 1; }
	@$(call SIM_RUN,dv/unit/analysis_stage/files.f,tb_analysis_stage,$(BUILD)/unit/analysis_stage_full,$(SEED),+full,$(call UNIT_DUT,analysis_stage)) \
	  && grep -q "TEST PASSED" $(BUILD)/unit/analysis_stage_full/sim.log \
	  || { tail -n 40 $(BUILD)/unit/analysis_stage_full/sim.log; exit 1; }
	@grep "full:" $(BUILD)/unit/analysis_stage_full/sim.log

# Full-size render rate on a band of 1080p side-by-side rows into a 3840-wide panel; reports the
# cycles per input line of the three-view unit, its stalls, the records per splat and the bank load
unit-render_stage-full: tools-check
	@rm -rf $(BUILD)/unit/render_stage_full && mkdir -p $(BUILD)/unit/render_stage_full
	@$(PYTHON) dv/unit/render_stage/gen.py $(BUILD)/unit/render_stage_full --full > $(BUILD)/unit/render_stage_full/gen.log 2>&1 \
	  || { cat $(BUILD)/unit/render_stage_full/gen.log; exit 1; }
	@{ cat dv/unit/render_stage/files.f; echo dv/unit/render_stage/tb_render_stage_full.sv; } \
	  > $(BUILD)/unit/render_stage_full/files.f
	@$(call SIM_RUN,$(BUILD)/unit/render_stage_full/files.f,tb_render_stage_full,$(BUILD)/unit/render_stage_full,$(SEED),+full $(FULL_PLUSARGS),$(call UNIT_DUT,render_stage)) \
	  && grep -q "TEST PASSED" $(BUILD)/unit/render_stage_full/sim.log \
	  || { tail -n 60 $(BUILD)/unit/render_stage_full/sim.log; exit 1; }
	@grep "full:" $(BUILD)/unit/render_stage_full/sim.log

# Formal proofs at small sizes, every property of dv/formal
FORMAL_JOBS ?= 3

formal:
	@$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# Line, branch and cover point coverage under Verilator; COVERAGE_FLAGS passes options to run.py
coverage:
	@$(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage $(COVERAGE_FLAGS)
