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

.PHONY: mutants mutants-run
mutants-run: $(MUTANT_BASELINES) $(MUTANT_OUTCOMES)

# Rows with a wider proof take longest, so they start ahead of the others.
MUTANT_SCOPE_IDS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' dv/mutants/scopes.tsv 2> /dev/null)
check.mutants.clean := $(MUTANT_DIR)
check.mutants.next := $(foreach id,$(filter $(MUTANT_SCOPE_IDS),$(MUTANT_IDS)),$(MUTANT_DIR)/$(id)/outcome)

mutants: checks-run
	@$(MUTANT_ENV) MUTANT_STARTED=$(CHECK_START) dv/mutants/run.sh summary
