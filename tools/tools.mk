# Command lines of the team tools, included by the Makefile

GATESYN ?= gatesyn
POPPY ?= poppy

# The macro models are read as trusted sources and kept as black boxes.
MACRO_MODELS := $(sort $(wildcard rtl/models/*.v))
GATESYN_BLACKBOXES := $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

# $(call elab_command,TOP,PARAMETERS,FILE_LIST)
elab_command = $(GATESYN) lint --top $(1) $(addprefix -G ,$(2)) --rules chip --no-latches \
  $(GATESYN_BLACKBOXES) -f $(3)

# One test in Poppy, from the same build description as in Verilator. For a
# random two-state start of the design give, for example,
# POPPY_FLAGS='--two-state=random:7 --two-state-module eb_top'.
POPPY_TEST ?= ram_1r1w
POPPY_SEED ?= 1
POPPY_FLAGS ?=

.PHONY: test-poppy
test-poppy: $$(test.$(POPPY_TEST).deps)
	@rm -f $(BUILD)/poppy/$(POPPY_TEST)/result
	@dv/scripts/run_check.sh --name poppy.$(POPPY_TEST) --dir $(BUILD)/poppy/$(POPPY_TEST) --pass-line \
	  --timeout $(SIM_TIMEOUT) \
	  $(if $(test.$(POPPY_TEST).expect),--expect-failure $(call shell_quote,$(test.$(POPPY_TEST).expect))) -- \
	  $(POPPY) sim --timescale 1ns/1ps $(build.$(test.$(POPPY_TEST).build).flags) \
	  $(call file_args,$(build.$(test.$(POPPY_TEST).build).files)) \
	  --top $(build.$(test.$(POPPY_TEST).build).top) --seed $(POPPY_SEED) $(POPPY_FLAGS) $(test.$(POPPY_TEST).args)
	@dv/scripts/summarize.sh poppy $(BUILD)/poppy $(POPPY_TEST)

# Synthesis, layout, equivalence and gate-level runs for syn/syn.mk

LAYPNR ?= /usr/local/bin/laypnr
SYNTH_THREADS ?= 4
PNR_CORES ?= 4

# $(call synth_command,NAME,TOP,PARAMETERS,FILE_LIST,SDC,OUT_DIR)
synth_command = tools/run_synth.sh --name $(1) --top $(2) --params '$(3)' --files $(4) \
  --sdc $(5) --out $(6) --period $(CLOCK_PERIOD_PS) --libs '$(SYNTH_LIBS)' \
  --models '$(MACRO_MODELS)' --threads $(SYNTH_THREADS)

# $(call equivalence_command,TOP,PARAMETERS,FILE_LIST,NETLIST,STAGES,DIR)
equivalence_command = tools/run_eqcheck.sh --top $(1) --params '$(2)' --files $(3) \
  --models '$(MACRO_MODELS)' --netlist $(4) --stages $(5) --libs '$(SLOW_LIBS)' --dir $(6)

# $(call gate_sim_command,TOP,NETLIST,DIR)
gate_sim_command = tools/run_gate_sim.sh --top $(1) --netlist $(2) --cells '$(CELL_MODELS)' \
  --models '$(MACRO_MODELS)' --dir $(3)

# $(call gate_test_command,TOP,PARAMETERS,NETLIST,TESTBENCH,FILES,WRAPPER,DIR)
gate_test_command = tools/run_gate_sim.sh --top $(1) --params '$(2)' --netlist $(3) \
  --cells '$(CELL_MODELS)' --models '$(MACRO_MODELS)' --testbench $(4) --files '$(5)' \
  --wrapper $(6) --dir $(7)

# $(call pnr_command,NAME,TOP,NETLIST,DIR)
pnr_command = tools/run_pnr.sh --name $(1) --top $(2) --netlist $(3) --config $(PNR_CONFIG) \
  --signoff $(PNR_SIGNOFF) --check $(PNR_CHECK) --dir $(4) --cores $(PNR_CORES) --laypnr $(LAYPNR)

# Every top-level test of the small build in Poppy, from a random two-state start
POPPY_ALL_TESTS ?= $(filter %_small,$(foreach test,$(TESTS),$(if $(filter tb_small,$(test.$(test).build)),$(test))))
POPPY_ALL_FLAGS ?= --two-state=random:$(POPPY_SEED) --two-state-module eb_top

# Each run builds and simulates on one thread, because the runs already fill
# the job slots. The 88 runs then took 998 s of CPU instead of 1,247 s, run
# side by side on a loaded machine.
POPPY_ALL_THREADS ?= --build-threads 1 --threads 1

# The C sources of a build (the reference model) are compiled once into a
# library that each run loads with -sv_lib, with the flags that Poppy gives a
# C source on its command line (cc -O1 -shared -fPIC). Given the source, every
# run compiled it again, about 0.9 s of the 1.5 s of CPU that a run spends
# before time 0. The 89 runs then took 392 s instead of 499 s, both run side
# by side on a loaded machine. The rest of the compile cannot be shared,
# because --cache keeps nothing and poppy batch compiles every row again for
# a testbench that imports foreign code or starts in two states, and ours
# does both.
poppy_c_files = $(filter %.c,$(build.$(1).files))
poppy_lib_dir = $(BUILD)/poppy/lib.$(1)
poppy_lib = $(if $(call poppy_c_files,$(1)),$(call poppy_lib_dir,$(1))/build.ok)
POPPY_ALL_BUILDS = $(sort $(foreach test,$(POPPY_ALL_TESTS),$(test.$(test).build)))

$(BUILD)/poppy/lib.%/build.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/cpu
	@if dv/scripts/cpu_time.sh $(@D)/cpu $(CC) -O1 -shared -fPIC -o $(@D)/foreign.so \
	    $(call poppy_c_files,$*) > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "C library of $* failed, see $(@D)/build.log"; \
	  head -n 10 $(@D)/build.log; \
	fi

.PHONY: test-second test-second-run
test-second-run: $(foreach test,$(POPPY_ALL_TESTS),$(BUILD)/poppy/$(test)/result)

$(BUILD)/poppy/%/result: $$(test.$$*.deps) $$(call poppy_lib,$$(test.$$*.build)) FORCE
	@dv/scripts/run_check.sh --name poppy.$* --dir $(@D) --pass-line \
	  --timeout $(or $(test.$*.timeout),$(SIM_TIMEOUT)) \
	  $(if $(call poppy_lib,$(test.$*.build)),--needs $(call poppy_lib,$(test.$*.build))) \
	  $(if $(KNOWN_FAIL.$*),--known-issue $(call shell_quote,$(KNOWN_FAIL.$*))) -- \
	  $(POPPY) sim --timescale 1ns/1ps $(build.$(test.$*.build).flags) \
	  $(call file_args,$(filter-out %.c,$(build.$(test.$*.build).files))) \
	  $(if $(call poppy_c_files,$(test.$*.build)),-sv_lib $(call poppy_lib_dir,$(test.$*.build))/foreign) \
	  --top $(build.$(test.$*.build).top) --seed $(POPPY_SEED) $(POPPY_ALL_FLAGS) $(POPPY_ALL_THREADS) $(test.$*.args)

check.test-second.clean := $(BUILD)/poppy

test-second: checks-run
	@dv/scripts/summarize.sh --started $(CHECK_START) --goal test-second \
	  --cpu-also "$(foreach build,$(POPPY_ALL_BUILDS),$(if $(call poppy_lib,$(build)),$(call poppy_lib_dir,$(build))/cpu))" \
	  poppy $(BUILD)/poppy $(POPPY_ALL_TESTS)
