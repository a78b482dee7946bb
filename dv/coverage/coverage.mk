# Line, branch and covergroup coverage, included by the Makefile

COV_DIR := $(BUILD)/cov
COV_MIN ?= 90
COV_TIMEOUT ?= $(SIM_TIMEOUT)

# The instrumented builds are compiled at -O1, which builds a little faster
# than the default -Os and runs as fast. At -O0 the readout runs are slower
# by more than the compile time it saves, but the quick unit testbenches
# (SIM_QUICK_TOPS) take -O0 here as well. The code that runs
# once at start-up keeps Verilator's -O0, because on a busy machine gcc took
# 11 minutes at -O1 on one such file of the tb_small build, and 20 s at -O0,
# and every test of that build waits for it.
COV_OPT ?= -O1
COV_FLAGS := --coverage-line --coverage-user -MAKEFLAGS OPT_GLOBAL=$(COV_OPT)

# The instrumented register testbench runs once, so it takes -O0 as well,
# while its plain build keeps -O1 for the 32 mutant rows that run it. For
# regs_small that took 98 s of CPU to build and 19 s to run, against 147 s
# and 4 s at -O1.
COV_QUICK_TOPS ?= eb_regs_tb
cov_opt = $(if $(filter $(build.$(1).top),$(COV_QUICK_TOPS)),$(SIM_QUICK_OPT),$(call sim_opt,$(1),$(COV_OPT)))

# The large builds take two to three times the compile of the small ones,
# and they hold no statement the small builds lack (the only generate
# branches on size choose a RAM mapping, and the RAM unit tests take both),
# so coverage takes the small builds alone. Every test that must fail (a
# planted fault) or is a known issue stays out as well, because its run stops
# early, and so does every check that is not a simulation.
COV_SKIP_BUILDS ?= $(filter %_large,$(SIM_BUILDS))
COV_TESTS = $(foreach test,$(TESTS),$(if $(test.$(test).build),$(if \
  $(test.$(test).expect)$(KNOWN_FAIL.$(test))$(filter $(test.$(test).build),$(COV_SKIP_BUILDS)),,$(test))))
COV_LEFT_OUT = $(filter-out $(COV_TESTS),$(TESTS))
COV_RESULTS = $(foreach test,$(COV_TESTS),$(COV_DIR)/test/$(test)/result)
COV_RTL := $(wildcard rtl/*.v)

# The chip-level testbenches take the longest builds, so theirs start first.
COV_CHIP_TOPS ?= tb eb_top_smoke_tb
cov_unique = $(if $(1),$(firstword $(1)) $(call cov_unique,$(filter-out $(firstword $(1)),$(1))))
COV_BUILDS = $(call cov_unique,$(foreach test,$(COV_TESTS),$(test.$(test).build)))
COV_FIRST_BUILDS = $(foreach build,$(COV_BUILDS),$(if $(filter $(build.$(build).top),$(COV_CHIP_TOPS)),$(build)))

.PHONY: coverage coverage-run

$(COV_DIR)/sim/%/build.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/cpu
	@if [ -z "$(build.$*.top)" ]; then \
	  echo "no simulation build is named $*" > $(@D)/build.log; \
	elif dv/scripts/cpu_time.sh $(@D)/cpu $(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) -MAKEFLAGS OPT_FAST=$(call cov_opt,$*) \
	    $(build.$*.flags) --Mdir $(@D) -o sim \
	    --top-module $(build.$*.top) $(call file_args,$(build.$*.files)) > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "coverage build $* failed, see $(@D)/build.log"; \
	  grep -E '^%(Error|Warning)' $(@D)/build.log | head -n 10; \
	fi

$(COV_DIR)/test/%/result: $(COV_DIR)/sim/$$(test.$$*.build)/build.ok $$(test.$$*.deps) FORCE
	@rm -f $(@D)/coverage.dat
	@dv/scripts/run_check.sh --name $* --dir $(@D) --pass-line \
	  --timeout $(or $(test.$*.timeout),$(COV_TIMEOUT)) \
	  --needs $(COV_DIR)/sim/$(test.$*.build)/build.ok \
	  -- $(COV_DIR)/sim/$(test.$*.build)/sim $(SIM_PLUSARGS) $(test.$*.args) \
	  +verilator+coverage+file+$(@D)/coverage.dat

# Tests given a longer time limit start ahead of the others of their build.
COV_LONG_RESULTS = $(foreach test,$(COV_TESTS),$(if $(test.$(test).timeout),$(COV_DIR)/test/$(test)/result))

COV_FIRST = $(foreach build,$(COV_FIRST_BUILDS),$(COV_DIR)/sim/$(build)/build.ok)

check.coverage.clean = $(COV_DIR)/test $(COV_DIR)/report

# When the test goal runs beside this one, it runs the counted tests on the
# instrumented builds and leaves their databases, and no plain build is made
# of those. Every such build and run is then made once, and coverage only
# reads the results.
COV_WITH_TEST := $(and $(filter test,$(CHECKS_TOGETHER)),$(filter coverage,$(CHECKS_TOGETHER)))

ifneq ($(COV_WITH_TEST),)
COV_SHARED_BUILDS := $(COV_BUILDS)
COV_RESULT_DIR := $(BUILD)/test
COV_BUILD_CPU :=
sim_dir = $(if $(filter $(1),$(COV_SHARED_BUILDS)),$(COV_DIR)/sim/$(1),$(BUILD)/sim/$(1))
sim_run_args = $(if $(filter $(2),$(COV_SHARED_BUILDS)),+verilator+coverage+file+$(BUILD)/test/$(1)/coverage.dat)

coverage-run:
else
COV_RESULT_DIR := $(COV_DIR)/test
COV_BUILD_CPU = $(foreach build,$(COV_BUILDS),$(COV_DIR)/sim/$(build)/cpu)

coverage-run: $(COV_FIRST) $(COV_LONG_RESULTS) $(COV_RESULTS)

check.coverage.first = $(COV_FIRST)
check.coverage.next = $(COV_LONG_RESULTS)
endif

COV_DATABASES = $(foreach test,$(COV_TESTS),$(COV_RESULT_DIR)/$(test)/coverage.dat)

# A failed test or a missing database fails the target after the report.
coverage: checks-run
	@start=$$(date +%s); \
	status=0; \
	$(if $(COV_WITH_TEST),echo "coverage: counted from the runs of the test goal on the instrumented builds";) \
	dv/scripts/summarize.sh $(if $(COV_WITH_TEST),--no-cpu,--started $(CHECK_START) --cpu-also "$(COV_BUILD_CPU)") \
	  coverage $(COV_RESULT_DIR) $(COV_TESTS) || status=1; \
	$(if $(COV_LEFT_OUT),echo "coverage: not counted: $(COV_LEFT_OUT)";) \
	dv/scripts/cpu_time.sh $(COV_DIR)/report.cpu $(PYTHON) dv/coverage/report.py --out $(COV_DIR)/report --minimum $(COV_MIN) \
	  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.tsv \
	  --cover-exclusions dv/coverage/cover_exclusions.tsv \
	  --rtl $(COV_RTL) --databases $(COV_DATABASES) || status=1; \
	echo "coverage: merge and report $$(( $$(date +%s) - start )) s, CPU $$(cat $(COV_DIR)/report.cpu 2> /dev/null) s"; \
	exit $$status
