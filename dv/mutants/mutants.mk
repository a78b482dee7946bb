# Mutation runs, included by the Makefile

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 180
MUTANT_IDS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' $(MUTANT_TABLE))
MUTANT_TESTS := $(sort $(shell awk -F'\t' '/^m[0-9]/ { print $$7 }' $(MUTANT_TABLE)))
MUTANT_OUTCOMES := $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/outcome)
MUTANT_BASELINES := $(foreach test,$(MUTANT_TESTS),$(MUTANT_DIR)/baseline/$(test)/outcome)
MUTANT_ENV := MUTANT_DIR=$(MUTANT_DIR) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT)

$(MUTANT_OUTCOMES): $(MUTANT_DIR)/%/outcome: FORCE
	@$(MUTANT_ENV) dv/mutants/run.sh mutant $*

$(MUTANT_BASELINES): $(MUTANT_DIR)/baseline/%/outcome: FORCE
	@$(MUTANT_ENV) dv/mutants/run.sh baseline $*

# A row waits for the unchanged copy of its test, whose build fills the
# compiler cache. Most mutants then change one or two generated files and
# reuse the rest, where a row that ran first compiled its whole model. The
# unchanged copies of tests that share a build wait for the first of them,
# for the same reason.
MUTANT_ROW_TESTS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 ":" $$7 }' $(MUTANT_TABLE))
row_id = $(firstword $(subst :, ,$(1)))
row_test = $(lastword $(subst :, ,$(1)))
$(foreach row,$(MUTANT_ROW_TESTS),$(eval \
  $(MUTANT_DIR)/$(call row_id,$(row))/outcome: $(MUTANT_DIR)/baseline/$(call row_test,$(row))/outcome))

mutant_build_tests = $(foreach test,$(MUTANT_TESTS),$(if $(filter $(1),$(test.$(test).build)),$(test)))
$(foreach build,$(sort $(foreach test,$(MUTANT_TESTS),$(test.$(test).build))), \
  $(foreach test,$(wordlist 2,$(words $(MUTANT_TESTS)),$(call mutant_build_tests,$(build))),$(eval \
    $(MUTANT_DIR)/baseline/$(test)/outcome: $(MUTANT_DIR)/baseline/$(firstword $(call mutant_build_tests,$(build)))/outcome)))

.PHONY: mutants mutants-run
mutants-run: $(MUTANT_BASELINES) $(MUTANT_OUTCOMES)

# The chip-level testbenches take the longest builds, and rows with a wider
# proof the longest proofs, so these start ahead of the others, the
# unchanged copies of the chip-level tests first.
MUTANT_SCOPE_IDS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' dv/mutants/scopes.tsv 2> /dev/null)
MUTANT_CHIP_TESTS := $(foreach test,$(MUTANT_TESTS),$(if $(filter $(build.$(test.$(test).build).top),$(SIM_CHIP_TOPS)),$(test)))
MUTANT_CHIP_IDS := $(foreach row,$(MUTANT_ROW_TESTS),$(if $(filter $(call row_test,$(row)),$(MUTANT_CHIP_TESTS)),$(call row_id,$(row))))
check.mutants.clean := $(MUTANT_DIR)
check.mutants.first := $(foreach test,$(MUTANT_CHIP_TESTS),$(MUTANT_DIR)/baseline/$(test)/outcome)
check.mutants.next := $(foreach id,$(filter $(MUTANT_SCOPE_IDS) $(MUTANT_CHIP_IDS),$(MUTANT_IDS)),$(MUTANT_DIR)/$(id)/outcome)

mutants: checks-run
	@$(MUTANT_ENV) MUTANT_STARTED=$(CHECK_START) dv/mutants/run.sh summary
