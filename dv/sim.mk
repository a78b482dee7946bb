# Simulation builds and test runs, included by the Makefile

comma := ,

VERILATOR ?= verilator
SIM_SEED ?= 1
SIM_TIMEOUT ?= 600

# A build compiles its C++ in the job slots of the make that runs it, so a
# large build spreads over the cores that the other checks leave free.
# SIM_BUILD_JOBS=N gives every build N jobs of its own instead.
SIM_BUILD_JOBS ?=

# Every test starts from a random register and memory state. Warnings are
# printed but do not stop a build: the RTL is held to them by make lint, and
# testbench code uses blocking assignments in clocked processes on purpose.
SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique $(if $(SIM_BUILD_JOBS),-j $(SIM_BUILD_JOBS))
SIM_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

# Builds are compiled at -O1, in eight groups of files. At -Os the large
# build of eb_top_smoke_tb took four times the CPU (gcc spent four minutes on
# one sequential block) and the tests ran no faster. Each group loads the
# headers of the whole design once, so ungrouped files doubled the compile
# of tb_large, and far fewer groups leave a large build little to run in
# parallel.
SIM_OPT ?= -O1
SIM_OUTPUT_GROUPS ?= 8
SIM_FLAGS += --output-groups $(SIM_OUTPUT_GROUPS)

# Unit testbenches whose runs take a few seconds are compiled at -O0. That
# took 59 s against 156 s at -O1 for eb_bunch_ped_tb, and the mutant rows
# rebuild these testbenches about fifty times. The register, timing and
# readout runs took six times as long at -O0, so they keep -O1 with the
# top-level tests.
SIM_QUICK_OPT ?= -O0
SIM_QUICK_TOPS ?= eb_ram_1r1w_tb eb_ram_1p_tb eb_crc16_step_tb eb_ped_tb eb_satdecide_tb eb_fir_tb \
  eb_align_tb eb_bunch_ped_tb eb_frame_tb eb_bunch_learn_tb eb_spy_tb eb_top_smoke_tb eb_subtime_tb \
  eb_cluster_tb eb_comp_tb
sim_opt = $(if $(filter $(build.$(1).top),$(SIM_QUICK_TOPS)),$(SIM_QUICK_OPT),$(2))

# C++ compiles go through ccache where it is installed. Most of a build is
# the same text from one build to the next (the Verilator runtime, and every
# unit but the changed one in a mutant copy), so this saves most of the
# compile time. The cache sits in the build folder unless CCACHE_DIR is set.
SIM_CCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
SIM_FLAGS += $(if $(SIM_CCACHE),-MAKEFLAGS OBJCACHE=$(SIM_CCACHE))

# .f files go in with -f, sources as they are
file_args = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))

define sim_build_template
SIM_BUILDS += $(1)
build.$(1).top := $(2)
build.$(1).files := $(3)
build.$(1).flags := $(4)
endef

define sim_test_template
TESTS += $(1)
test.$(1).build := $(2)
test.$(1).args := $(3)
test.$(1).deps := $(4)
test.$(1).expect := $(5)
endef

# $(call sim_build,BUILD,TOP,FILES[,FLAGS])
sim_build = $(eval $(call sim_build_template,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4))))

# $(call sim_test,TEST,BUILD[,PLUSARGS[,PREREQUISITES]])
sim_test = $(eval $(call sim_test_template,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),))

# $(call sim_test_fails,TEST,BUILD,PLUSARGS,REGEX)
sim_test_fails = $(eval $(call sim_test_template,$(strip $(1)),$(strip $(2)),$(strip $(3)),,$(strip $(4))))

# $(call unit_test,TEST,TOP,FILES[,PLUSARGS[,PREREQUISITES]])
unit_test = $(call sim_build,$(1),$(2),$(3))$(call sim_test,$(1),$(1),$(4),$(5))

# Prerequisites may name a build through sim_dir, which coverage may redefine
# after the test list is read.
.SECONDEXPANSION:

include dv/tests.mk

# The chip-level builds take the longest, the large ones most, so they start
# ahead of the others, the testbench of the top-level tests first because
# the longest test waits for it. The tests given a longer time limit come
# next, the longest limit first.
SIM_CHIP_TOPS ?= tb eb_top_smoke_tb
SIM_CHIP_BUILDS = $(foreach top,$(SIM_CHIP_TOPS),$(foreach build,$(SIM_BUILDS),$(if $(filter $(top),$(build.$(build).top)),$(build))))
SIM_FIRST = $(foreach build,$(filter %_large,$(SIM_CHIP_BUILDS)) $(filter-out %_large,$(SIM_CHIP_BUILDS)),$(call sim_dir,$(build))/build.ok)
SIM_LIMITS = $(shell printf '%s\n' $(foreach test,$(TESTS),$(test.$(test).timeout)) | sort -n -r -u)
SIM_NEXT = $(foreach limit,$(SIM_LIMITS),$(foreach test,$(TESTS),$(if $(filter $(limit),$(test.$(test).timeout)),$(BUILD)/test/$(test)/result)))

KNOWN_FAIL := $(sort $(patsubst KNOWN_FAIL.%,%,$(filter KNOWN_FAIL.%,$(.VARIABLES))))
UNLISTED_KNOWN_FAIL := $(filter-out $(TESTS),$(KNOWN_FAIL))
TEST_RESULTS := $(foreach test,$(TESTS),$(BUILD)/test/$(test)/result)
TEST_BUILD_CPU = $(foreach build,$(sort $(foreach test,$(TESTS),$(test.$(test).build))),$(call sim_dir,$(build))/cpu)

# $(call sim_dir,BUILD) is the folder of a build, and $(call sim_run_args,TEST,BUILD)
# the options that a run of it needs. Coverage redefines both when the test
# goal runs on its instrumented builds.
sim_dir = $(BUILD)/sim/$(1)
sim_run_args =

shell_quote = '$(subst ','\'',$(1))'

# A mutant row runs a shared build with its select as an extra plusarg, and
# writes its result in a folder of its own so that rows can run side by side.
SIM_RESULT_DIR ?= $(BUILD)/test
SIM_EXTRA_PLUSARGS ?=

# A failed build leaves no build.ok, and every test of it then fails on its own.
$(BUILD)/sim/%/build.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/cpu
	@if [ -z "$(build.$*.top)" ]; then \
	  echo "no simulation build is named $*" > $(@D)/build.log; \
	elif dv/scripts/cpu_time.sh $(@D)/cpu $(VERILATOR) $(SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(call sim_opt,$*,$(SIM_OPT)) $(build.$*.flags) --Mdir $(@D) -o sim \
	    --top-module $(build.$*.top) $(call file_args,$(build.$*.files)) > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "build $* failed, see $(@D)/build.log"; \
	  grep -E '^%(Error|Warning)' $(@D)/build.log | head -n 10; \
	fi

$(SIM_RESULT_DIR)/%/result: $$(call sim_dir,$$(test.$$*.build))/build.ok $$(test.$$*.deps) FORCE
	@rm -f $(@D)/coverage.dat
	@dv/scripts/run_check.sh --name $* --dir $(@D) --pass-line \
	  --timeout $(or $(test.$*.timeout),$(SIM_TIMEOUT)) \
	  --needs $(call sim_dir,$(test.$*.build))/build.ok \
	  $(if $(test.$*.expect),--expect-failure $(call shell_quote,$(test.$*.expect))) \
	  $(if $(KNOWN_FAIL.$*),--known-issue $(call shell_quote,$(KNOWN_FAIL.$*))) \
	  -- $(call sim_dir,$(test.$*.build))/sim $(SIM_PLUSARGS) $(test.$*.args) \
	  $(call sim_run_args,$*,$(test.$*.build)) $(SIM_EXTRA_PLUSARGS)

.PHONY: test-run
test-run: $(TEST_RESULTS)
