# Mutation runs, included by the Makefile

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 180
MUTANT_IDS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' $(MUTANT_TABLE))
MUTANT_TESTS := $(sort $(shell awk -F'\t' '/^m[0-9]/ { print $$7 }' $(MUTANT_TABLE)))
MUTANT_OUTCOMES := $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/outcome)
MUTANT_BASELINES := $(foreach test,$(MUTANT_TESTS),$(MUTANT_DIR)/baseline/$(test)/outcome)

# The copies compile the top-level testbench at -O0 as well, unlike the test
# goal. A row there recompiles nearly the whole small build and its test stops
# within seconds. Rows m115, m116 and m141 took 149 s, 158 s and 48 s against
# 258 s, 229 s and 79 s at -O1, and the longest unchanged copy
# (sets_random_small) ran 24 s instead of 4 s.
MUTANT_QUICK_TOPS = $(SIM_QUICK_TOPS) tb

MUTANT_ENV = MUTANT_DIR=$(MUTANT_DIR) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_QUICK_TOPS='$(MUTANT_QUICK_TOPS)'

$(MUTANT_OUTCOMES): $(MUTANT_DIR)/%/outcome: FORCE
	@$(MUTANT_ENV) dv/scripts/cpu_time.sh $(MUTANT_DIR)/$*/cpu dv/mutants/run.sh mutant $*

$(MUTANT_BASELINES): $(MUTANT_DIR)/baseline/%/outcome: FORCE
	@$(MUTANT_ENV) dv/scripts/cpu_time.sh $(MUTANT_DIR)/baseline/$*/cpu dv/mutants/run.sh baseline $*

# The unchanged copies of the tests run first, because their builds fill the
# compiler cache: most mutants change one or two generated files and reuse
# the rest. Copies of tests that share a build run one after the other for
# the same reason. Then the rows of the chip-level testbenches and those with
# a wider proof start ahead of the others, because they take longest. The
# two steps are two runs of make, because make starts a target that waits
# for another only once it has been through its whole list.
mutant_build_tests = $(foreach test,$(MUTANT_TESTS),$(if $(filter $(1),$(test.$(test).build)),$(test)))
$(foreach build,$(sort $(foreach test,$(MUTANT_TESTS),$(test.$(test).build))), \
  $(foreach test,$(wordlist 2,$(words $(MUTANT_TESTS)),$(call mutant_build_tests,$(build))),$(eval \
    $(MUTANT_DIR)/baseline/$(test)/outcome: $(MUTANT_DIR)/baseline/$(firstword $(call mutant_build_tests,$(build)))/outcome)))

MUTANT_SCOPE_IDS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' dv/mutants/scopes.tsv 2> /dev/null)
MUTANT_CHIP_TESTS := $(foreach test,$(MUTANT_TESTS),$(if $(filter $(build.$(test.$(test).build).top),$(SIM_CHIP_TOPS)),$(test)))
MUTANT_CHIP_IDS := $(shell awk -F'\t' '/^m[0-9]/ && index(" $(MUTANT_CHIP_TESTS) ", " " $$7 " ") { print $$1 }' $(MUTANT_TABLE))
MUTANT_FIRST := $(foreach test,$(MUTANT_CHIP_TESTS),$(MUTANT_DIR)/baseline/$(test)/outcome)
MUTANT_NEXT := $(foreach id,$(filter $(MUTANT_SCOPE_IDS) $(MUTANT_CHIP_IDS),$(MUTANT_IDS)),$(MUTANT_DIR)/$(id)/outcome)

.PHONY: mutants mutants-run
mutants-run:
	@$(MAKE) --no-print-directory -k $(MUTANT_FIRST) $(filter-out $(MUTANT_FIRST),$(MUTANT_BASELINES)) || true
	@$(MAKE) --no-print-directory -k $(MUTANT_NEXT) $(filter-out $(MUTANT_NEXT),$(MUTANT_OUTCOMES)) || true

check.mutants.clean := $(MUTANT_DIR)

mutants: checks-run
	@$(MUTANT_ENV) MUTANT_STARTED=$(CHECK_START) dv/mutants/run.sh summary
