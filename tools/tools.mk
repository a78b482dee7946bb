# Command lines of the team tools, included by the Makefile

GATESYN ?= gatesyn
POPPY ?= poppy

# The macro models are read as trusted sources and kept as black boxes.
MACRO_MODELS := $(sort $(wildcard rtl/models/*.v))
GATESYN_BLACKBOXES := $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

# $(call elab_command,TOP,PARAMETERS,FILE_LIST)
elab_command = $(GATESYN) lint --top $(1) $(addprefix -G ,$(2)) --rules chip --no-latches \
  $(GATESYN_BLACKBOXES) -f $(3)

# One unit test in Poppy, from the same build description as in Verilator
POPPY_TEST ?= ram_1r1w
POPPY_SEED ?= 1

.PHONY: test-poppy
test-poppy: $$(test.$(POPPY_TEST).deps)
	@rm -f $(BUILD)/poppy/$(POPPY_TEST)/result
	@dv/scripts/run_check.sh --name poppy.$(POPPY_TEST) --dir $(BUILD)/poppy/$(POPPY_TEST) --pass-line \
	  --timeout $(SIM_TIMEOUT) \
	  $(if $(test.$(POPPY_TEST).expect),--expect-failure $(call shell_quote,$(test.$(POPPY_TEST).expect))) -- \
	  $(POPPY) sim --timescale 1ns/1ps $(build.$(test.$(POPPY_TEST).build).flags) \
	  $(call file_args,$(build.$(test.$(POPPY_TEST).build).files)) \
	  --top $(build.$(test.$(POPPY_TEST).build).top) --seed $(POPPY_SEED) $(test.$(POPPY_TEST).args)
	@dv/scripts/summarize.sh poppy $(BUILD)/poppy $(POPPY_TEST)
