# Mutation runs, included by the Makefile

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 180
MUTANT_ROWS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 ":" $$7 }' $(MUTANT_TABLE))
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))
mutant_test = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_ROWS)))
mutant_build = $(test.$(call mutant_test,$(1)).build)
MUTANT_TESTS := $(sort $(foreach id,$(MUTANT_IDS),$(call mutant_test,$(id))))
MUTANT_BUILDS := $(sort $(foreach test,$(MUTANT_TESTS),$(test.$(test).build)))
MUTANT_OUTCOMES := $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/outcome)
MUTANT_BASELINES := $(foreach test,$(MUTANT_TESTS),$(MUTANT_DIR)/baseline/$(test)/outcome)

# Every row of a simulation build sits behind a select in one planted copy
# of rtl/ for that build (dv/mutants/plant.py), so the testbench is built
# once and each row and the unchanged run (no select) cost one test run.
# The rows that cannot sit behind a select, those of own_copy.tsv among them,
# build a copy of their own as before.
#
# The copies compile the top-level testbench at -O0 as well, unlike the test
# goal. From an empty compiler cache the small build took 117 s against 165 s
# at -O1, and its 13 runs lose about as much as that saves (sets_random_small
# runs 19 s instead of 3 s). The cluster testbench is the exception: at -O1 it
# built in 41 s against 36 s and ran in 0.4 s against 3.7 s, and it has 25 rows.
MUTANT_QUICK_TOPS = $(filter-out eb_cluster_tb,$(SIM_QUICK_TOPS)) tb

MUTANT_ENV = MUTANT_DIR=$(MUTANT_DIR) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_QUICK_TOPS='$(MUTANT_QUICK_TOPS)'

mutant_build_ids = $(strip $(foreach id,$(MUTANT_IDS),$(if $(filter $(1),$(call mutant_build,$(id))),$(id))))
mutant_build_tests = $(foreach test,$(MUTANT_TESTS),$(if $(filter $(1),$(test.$(test).build)),$(test)))

$(MUTANT_DIR)/shared/%/status: FORCE
	@$(MUTANT_ENV) dv/scripts/cpu_time.sh $(MUTANT_DIR)/shared/$*/cpu dv/mutants/run.sh build $* $(call mutant_build_ids,$*)

$(MUTANT_OUTCOMES): $(MUTANT_DIR)/%/outcome: FORCE
	@$(MUTANT_ENV) dv/scripts/cpu_time.sh $(MUTANT_DIR)/$*/cpu dv/mutants/run.sh row $* $(call mutant_build,$*)

$(MUTANT_BASELINES): $(MUTANT_DIR)/baseline/%/outcome: FORCE
	@$(MUTANT_ENV) dv/scripts/cpu_time.sh $(MUTANT_DIR)/baseline/$*/cpu dv/mutants/run.sh baseline $* $(test.$*.build)

$(MUTANT_DIR)/shared/%/cleaned: FORCE
	@$(MUTANT_ENV) dv/mutants/run.sh clean $*

# The rows with a wider proof take longest, so they start first within their
# build, and the unchanged run before the rows.
MUTANT_SCOPE_IDS := $(shell awk -F'\t' '/^m[0-9]/ { print $$1 }' dv/mutants/scopes.tsv 2> /dev/null)
$(foreach build,$(MUTANT_BUILDS),$(eval \
  $(MUTANT_DIR)/shared/$(build)/cleaned: \
    $(foreach test,$(call mutant_build_tests,$(build)),$(MUTANT_DIR)/baseline/$(test)/outcome) \
    $(foreach id,$(filter $(MUTANT_SCOPE_IDS),$(call mutant_build_ids,$(build))) $(filter-out $(MUTANT_SCOPE_IDS),$(call mutant_build_ids,$(build))),$(MUTANT_DIR)/$(id)/outcome)))
$(foreach id,$(MUTANT_IDS),$(eval $(MUTANT_DIR)/$(id)/outcome: $(MUTANT_DIR)/shared/$(call mutant_build,$(id))/status))
$(foreach test,$(MUTANT_TESTS),$(eval $(MUTANT_DIR)/baseline/$(test)/outcome: $(MUTANT_DIR)/shared/$(test.$(test).build)/status))

# The chip-level builds start first because they take longest, and then the
# builds with the most rows.
MUTANT_CHIP_BUILDS := $(foreach build,$(MUTANT_BUILDS),$(if $(filter $(build.$(build).top),$(SIM_CHIP_TOPS)),$(build)))
MUTANT_ORDER := $(MUTANT_CHIP_BUILDS) $(shell printf '%s\n' $(foreach build,$(filter-out $(MUTANT_CHIP_BUILDS),$(MUTANT_BUILDS)),$(words $(call mutant_build_ids,$(build))):$(build)) | sort -t: -k1,1nr -k2 | cut -d: -f2)

.PHONY: mutants mutants-run
mutants-run:
	@$(MAKE) --no-print-directory -k $(foreach build,$(MUTANT_ORDER),$(MUTANT_DIR)/shared/$(build)/cleaned) || true

check.mutants.clean := $(MUTANT_DIR)

mutants: checks-run
	@$(MUTANT_ENV) MUTANT_STARTED=$(CHECK_START) dv/mutants/run.sh summary
