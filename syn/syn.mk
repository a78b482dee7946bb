# Synthesis and layout targets, included by the Makefile. The tool command
# lines come from tools/tools.mk.

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7

CLOCK_PERIOD_PS := 1667
SYN_SDC := syn/eb_top.sdc
PNR_CONFIG := syn/config.mk
PNR_SIGNOFF := syn/signoff.tcl
PNR_CHECK := syn/check_layout.py
SYNTH_TIMEOUT ?= 3600
PNR_TIMEOUT ?= 5400
EQUIVALENCE_TIMEOUT ?= 3600
GATE_SIM_TIMEOUT ?= 1800

# Slow corner, RVT cells, and the macros that the RAM wrappers use
SLOW_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/,$(addsuffix .lib,$(basename $(notdir $(MACRO_MODELS)))))
SYNTH_LIBS := $(SLOW_LIBS) $(MACRO_LIBS)

# cell models for gate-level simulation
CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v

# A run is a build of the block (large, small) or one module of the file list
# at its default parameters, unless unit_params names others.
run_top = $(or $(run_module.$(1)),$(if $(build_params.$(1)),$(TOP),$(1)))
run_params = $(or $(build_params.$(1)),$(unit_params.$(1)))

SYNTH_RUNS := $(if $(TOP_PRESENT),$(BUILDS),$(RTL_MODULES))
SYNTH_UNIT_RUNS := $(filter-out $(TOP),$(RTL_MODULES))

# The small build is over 40,000 cells, so the layout takes the units of
# the block one by one, the chip-level ones at the size of the small build.
CHIP_UNITS := eb_sum eb_frame eb_readout eb_regs eb_bunch_learn
$(foreach unit,$(CHIP_UNITS),$(eval unit_params.$(unit) := $(build_params.small)))
# One pair of slices is enough for the slice array on its own, because the
# builds hold it whole.
unit_params.eb_slice_array := NUM_SLICES=2
# An odd slice holds eb_subtime and the partner paths, which the default
# parameters (an even slice) leave out, so it is laid out as a run of its own.
run_module.eb_slice_odd := eb_slice
unit_params.eb_slice_odd := SLICE=1
# eb_cluster keeps its default of 16 slices, the four columns of the large
# build. With one column, as in the small build, the east compares fold away
# and the threshold drives 15 compares instead of 60, so the large grid is the
# one that limits timing.
PNR_RUNS ?= eb_timing eb_tag_chain eb_align eb_ped eb_fir eb_bunch_ped eb_peak eb_sat eb_decide \
  eb_cal eb_subtime eb_slice eb_slice_odd eb_sum eb_cluster eb_frame eb_readout eb_regs \
  eb_bunch_learn eb_reset_tree

# A run that is no module of the file list (eb_slice_odd) is named by no goal
# but the layout's, so make would delete its synthesis result as an
# intermediate file and the summary would miss it.
.SECONDARY: $(foreach run,$(PNR_RUNS),$(BUILD)/synth/$(run)/result)

# The reset run of the gates also takes the small build whole.
GATE_RUNS := $(PNR_RUNS) $(if $(TOP_PRESENT),small)

# The small build's netlist also runs the smoke test in place of the RTL top.
# The bound checkers name RTL internals, so they stay out.
GATE_TEST_RUNS := $(if $(TOP_PRESENT),small)
GATE_TEST_BENCH := eb_top_smoke_tb
GATE_TEST_WRAPPER := eb_gate_top
GATE_TEST_FILES := +incdir+rtl +define+EB_TOP_MODULE=$(GATE_TEST_WRAPPER) \
  dv/unit/top_smoke/eb_top_smoke_tb.sv

PNR_CHECKS := $(foreach run,$(PNR_RUNS),$(run)/layout $(run)/equivalence) \
  $(foreach run,$(GATE_RUNS),$(run)/gate) $(foreach run,$(GATE_TEST_RUNS),$(run)/gate_top)

.PHONY: synth synth-units synth-run synth-units-run pnr pnr-run

# synthesis

$(BUILD)/synth/%/result: FORCE
	@dv/scripts/run_check.sh --name synth.$* --dir $(@D) --timeout $(SYNTH_TIMEOUT) -- \
	  $(call synth_command,$*,$(call run_top,$*),$(call run_params,$*),$(RTL_FILES),$(SYN_SDC),$(@D))

synth-run: $(foreach run,$(SYNTH_RUNS),$(BUILD)/synth/$(run)/result)
synth-units-run: $(foreach run,$(SYNTH_UNIT_RUNS),$(BUILD)/synth/$(run)/result)

define synth_target
	@rm -f $(foreach run,$(2),$(BUILD)/synth/$(run)/result $(BUILD)/synth/$(run)/summary.txt)
	@$(SUB_MAKE) -j1 $(1) || true
	@mkdir -p $(BUILD)/synth
	@for file in $(foreach run,$(2),$(BUILD)/synth/$(run)/summary.txt); do \
	  if [ -f $$file ]; then cat $$file; echo; fi; \
	done > $(BUILD)/synth/summary$(3).txt
	@dv/scripts/summarize.sh synth $(BUILD)/synth $(2)
endef

synth:
ifeq ($(TOP_PRESENT),)
	@echo "synth: rtl/$(TOP).v is absent, so each module of $(RTL_FILES) is synthesized on its own"
endif
	$(call synth_target,synth-run,$(SYNTH_RUNS),)

synth-units:
	$(call synth_target,synth-units-run,$(SYNTH_UNIT_RUNS),_units)

# layout, equivalence of the routed netlist, and the runs of the gates

routed_netlist = $(BUILD)/pnr/$(1)/layout/flow/results/asap7/$(call run_top,$(1))/$(1)/6_final.v

$(BUILD)/pnr/%/layout/result: $(BUILD)/synth/%/result FORCE
	@dv/scripts/run_check.sh --name pnr.$* --dir $(@D) --timeout $(PNR_TIMEOUT) \
	  --needs $(BUILD)/synth/$*/netlist.v -- \
	  $(call pnr_command,$*,$(call run_top,$*),$(BUILD)/synth/$*/netlist.v,$(@D))

$(BUILD)/pnr/%/equivalence/result: $(BUILD)/pnr/%/layout/result FORCE
	@dv/scripts/run_check.sh --name equivalence.$* --dir $(@D) --timeout $(EQUIVALENCE_TIMEOUT) \
	  --needs $(call routed_netlist,$*) -- \
	  $(call equivalence_command,$(call run_top,$*),$(call run_params,$*),$(RTL_FILES),$(call routed_netlist,$*),$(BUILD)/synth/$*/stages,$(@D))

$(BUILD)/pnr/%/gate/result: $(BUILD)/synth/%/result FORCE
	@dv/scripts/run_check.sh --name gate.$* --dir $(@D) --timeout $(GATE_SIM_TIMEOUT) --pass-line \
	  --needs $(BUILD)/synth/$*/netlist.v -- \
	  $(call gate_sim_command,$(call run_top,$*),$(BUILD)/synth/$*/netlist.v,$(@D))

$(BUILD)/pnr/%/gate_top/result: $(BUILD)/synth/%/result FORCE
	@dv/scripts/run_check.sh --name gate_top.$* --dir $(@D) --timeout $(GATE_SIM_TIMEOUT) --pass-line \
	  --needs $(BUILD)/synth/$*/netlist.v -- \
	  $(call gate_test_command,$(call run_top,$*),$(call run_params,$*),$(BUILD)/synth/$*/netlist.v,$(GATE_TEST_BENCH),$(GATE_TEST_FILES),$(GATE_TEST_WRAPPER),$(@D))

pnr-run: $(foreach check,$(PNR_CHECKS),$(BUILD)/pnr/$(check)/result)

pnr:
	@rm -f $(foreach check,$(PNR_CHECKS),$(BUILD)/pnr/$(check)/result) \
	  $(foreach run,$(GATE_RUNS),$(BUILD)/synth/$(run)/result)
	@$(SUB_MAKE) -j1 pnr-run || true
	@mkdir -p $(BUILD)/pnr
	@for file in $(foreach run,$(GATE_RUNS),$(BUILD)/synth/$(run)/summary.txt \
	    $(BUILD)/pnr/$(run)/layout/summary.txt) \
	    $(foreach check,$(PNR_CHECKS),$(BUILD)/pnr/$(check)/result); do \
	  if [ -f $$file ]; then cat $$file; fi; \
	done > $(BUILD)/pnr/summary.txt
	@status=0; \
	dv/scripts/summarize.sh synth $(BUILD)/synth $(GATE_RUNS) || status=1; \
	dv/scripts/summarize.sh pnr $(BUILD)/pnr $(PNR_CHECKS) || status=1; \
	exit $$status
