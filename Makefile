# Eyebright-PPR

TOP ?= eb_top
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

RTL_FILES := rtl/eb.f
SIM_RTL_FILES := rtl/eb_sim.f

# shipped builds
BUILDS := large small
build_params.large := NUM_SLICES=16
build_params.small := NUM_SLICES=4

# Until the top exists, lint and elaboration take every module of the file
# list on its own, with its default parameters.
TOP_PRESENT := $(wildcard rtl/$(TOP).v)
RTL_MODULES := $(basename $(notdir $(filter %.v,$(shell cat $(RTL_FILES)))))
CHECK_UNITS := $(if $(TOP_PRESENT),$(BUILDS),$(RTL_MODULES))
check_top = $(if $(build_params.$(1)),$(TOP),$(1))
check_params = $(build_params.$(1))

# The check goals given together run their checks side by side in one pool
# of $(JOBS) job slots, and then print their summaries in the order given.
ifeq ($(MAKELEVEL),0)
.NOTPARALLEL:
endif
CHECK_GOALS := lint test test-second elab coverage formal mutants
DEFAULT_GOALS := lint test elab
CHECK_RUN_GOALS := $(filter $(CHECK_GOALS),$(patsubst all,$(DEFAULT_GOALS),$(or $(MAKECMDGOALS),all)))

# The sub-makes are told which goals run together, because a goal may then
# leave work to another (coverage to test).
CHECKS_TOGETHER ?= $(CHECK_RUN_GOALS)
SUB_MAKE = $(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) \
  CHECKS_TOGETHER='$(CHECKS_TOGETHER)'

CHECK_PRIORITY := formal test coverage mutants test-second lint elab
CHECK_START := $(BUILD)/checks.start

.PHONY: all lint test elab format format-check clean FORCE
FORCE:

all: $(DEFAULT_GOALS)

include dv/sim.mk
include tools/tools.mk
include syn/syn.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include formal/formal.mk

# checks

# Each goal names the results it leaves (check.GOAL.clean), which are removed
# first. It may name the longest of its checks (check.GOAL.first) and the
# next longest (check.GOAL.next), which start ahead of its others.
#
# Every goal gets a sub-make of its own in the shared pool. In one sub-make
# for all, a test whose build had finished waited until make had gone once
# through every other check of the list, the mutant rows included.
#
# Inputs that the tests of several goals read are made once, before the
# goals start, so that no two sub-makes write one file at the same time.
CHECK_INPUTS = $(sort $(foreach test,$(TESTS),$(test.$(test).deps)))

.PHONY: checks-run
checks-run:
	@rm -rf $(foreach goal,$(CHECK_RUN_GOALS),$(check.$(goal).clean))
	@mkdir -p $(BUILD) && touch $(CHECK_START)
	@$(if $(filter test test-second coverage,$(CHECK_RUN_GOALS)),$(SUB_MAKE) $(CHECK_INPUTS) || true)
	@$(SUB_MAKE) $(foreach goal,$(CHECK_PRIORITY),$(if $(filter $(goal),$(CHECK_RUN_GOALS)),checks-run.$(goal))) || true

checks-run.%: FORCE
	@$(MAKE) --no-print-directory -k $(addprefix -o ,$(CHECK_INPUTS)) \
	  $(check.$*.first) $(check.$*.next) $*-run || true

# lint

VERILATOR_LINT_FLAGS := --lint-only -Wall --default-language 1364-2005 rtl/lint_waivers.vlt
SLANG_LINT_FLAGS := --std 1364-2005 -Wextra -Werror -f rtl/lint_waivers.slang

LINT_CHECKS := $(foreach unit,$(CHECK_UNITS),verilator.$(unit) slang.$(unit))

$(BUILD)/lint/verilator.%/result: FORCE
	@dv/scripts/run_check.sh --name verilator.$* --dir $(@D) -- \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(call check_top,$*) \
	  $(addprefix -G,$(call check_params,$*)) -f $(SIM_RTL_FILES)

$(BUILD)/lint/slang.%/result: FORCE
	@dv/scripts/run_check.sh --name slang.$* --dir $(@D) -- \
	  $(SLANG) $(SLANG_LINT_FLAGS) --top $(call check_top,$*) \
	  $(addprefix -G ,$(call check_params,$*)) -f $(SIM_RTL_FILES)

.PHONY: lint-run
lint-run: $(foreach check,$(LINT_CHECKS),$(BUILD)/lint/$(check)/result)

check.lint.clean := $(BUILD)/lint

lint: checks-run
ifeq ($(TOP_PRESENT),)
	@echo "lint: rtl/$(TOP).v is absent, so each module of $(RTL_FILES) is linted on its own"
endif
	@dv/scripts/summarize.sh --started $(CHECK_START) lint $(BUILD)/lint $(LINT_CHECKS)

# test

ifneq ($(filter test,$(CHECK_RUN_GOALS)),)
ifneq ($(UNLISTED_KNOWN_FAIL),)
$(error KNOWN_FAIL names tests that are not listed: $(UNLISTED_KNOWN_FAIL))
endif
endif

check.test.clean := $(TEST_RESULTS)
check.test.first = $(SIM_FIRST)
check.test.next = $(SIM_NEXT)

test: checks-run
	@dv/scripts/summarize.sh --started $(CHECK_START) --goal test --cpu-also "$(TEST_BUILD_CPU)" \
	  "" $(BUILD)/test $(TESTS)

# elaboration by synthesis

ELAB_CHECKS := $(foreach unit,$(CHECK_UNITS),elab.$(unit))

$(BUILD)/elab/elab.%/result: FORCE
	@dv/scripts/run_check.sh --name elab.$* --dir $(@D) -- \
	  $(call elab_command,$(call check_top,$*),$(call check_params,$*),$(RTL_FILES))

.PHONY: elab-run
elab-run: $(foreach check,$(ELAB_CHECKS),$(BUILD)/elab/$(check)/result)

check.elab.clean := $(BUILD)/elab

elab: checks-run
ifeq ($(TOP_PRESENT),)
	@echo "elab: rtl/$(TOP).v is absent, so each module of $(RTL_FILES) is elaborated on its own"
endif
	@dv/scripts/summarize.sh --started $(CHECK_START) elab $(BUILD)/elab $(ELAB_CHECKS)

# formatting

FORMAT_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/models/*.v dv/*/*.sv dv/*/*/*.sv)

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace $(FORMAT_SOURCES)

format-check:
	@status=0; \
	for file in $(FORMAT_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format --verify $$file > /dev/null 2>&1 || \
	    { echo "$$file is not formatted"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
