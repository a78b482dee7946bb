# Formal proofs with SymbiYosys, included by the Makefile

SBY ?= sby
FORMAL_TIMEOUT ?= 600

# One check per task of formal/UNIT.sby, named UNIT.TASK. A bounded task
# gives its depth here as well as in its .sby file.
FORMAL_CHECKS := \
  eb_decide.prove \
  eb_decide.cover \
  eb_decide_pair.prove \
  eb_decide_pair.cover \
  eb_accept_queue.bounds \
  eb_accept_queue.order_no_reuse \
  eb_accept_queue.ecr_wrap \
  eb_accept_queue.cover \
  eb_readout_front.prove \
  eb_readout_front.cover \
  eb_event_out.prove \
  eb_event_out.cover \
  eb_readout.stream \
  eb_readout.bmc \
  eb_readout.cover \
  eb_frame.prove \
  eb_frame.objects \
  eb_frame.cover \
  eb_cluster.prove \
  eb_cluster.slots \
  eb_cluster.cover \
  eb_comp.pack \
  eb_comp.handoff \
  eb_comp.codes \
  eb_comp.cover

formal.eb_accept_queue.ecr_wrap.depth := 280
formal.eb_decide.cover.depth := 24
formal.eb_decide_pair.cover.depth := 24
formal.eb_accept_queue.cover.depth := 24
formal.eb_frame.cover.depth := 80
formal.eb_readout_front.cover.depth := 30
formal.eb_event_out.cover.depth := 20
formal.eb_readout.bmc.depth := 18
formal.eb_readout.cover.depth := 18
formal.eb_cluster.slots.depth := 10
formal.eb_cluster.cover.depth := 12
formal.eb_comp.codes.depth := 11
formal.eb_comp.cover.depth := 14

# The order proof takes about 5 minutes of CPU, longer on a loaded machine.
formal.eb_accept_queue.order_no_reuse.timeout := 900
# The output-stage cover spends most of its time writing the traces of its
# deepest covers. It took 561 s alone on a slower machine and ran past 600 s
# beside the other goals there.
formal.eb_event_out.cover.timeout := 1800

# These took longest when measured, so they start ahead of the others.
FORMAL_FIRST := eb_accept_queue.order_no_reuse
FORMAL_NEXT := \
  eb_event_out.cover \
  eb_readout_front.cover \
  eb_frame.prove \
  eb_readout.bmc

# A check that is a known issue still runs, and gets one line with its reason:
#   FORMAL_KNOWN_FAIL.UNIT.TASK := reason

formal_unit = $(basename $(1))
formal_task = $(patsubst .%,%,$(suffix $(1)))
formal_label = formal.$(1)$(if $(formal.$(1).depth), (bounded$(comma) depth $(formal.$(1).depth)))

$(BUILD)/formal/%/result: FORCE
	@dv/scripts/run_check.sh --name '$(call formal_label,$*)' --dir $(@D) \
	  --timeout $(or $(formal.$*.timeout),$(FORMAL_TIMEOUT)) \
	  $(if $(FORMAL_KNOWN_FAIL.$*),--known-issue $(call shell_quote,$(FORMAL_KNOWN_FAIL.$*))) -- \
	  $(SBY) -f formal/$(call formal_unit,$*).sby -d $(@D)/sby $(call formal_task,$*)

.PHONY: formal formal-run
formal-run: $(foreach check,$(FORMAL_CHECKS),$(BUILD)/formal/$(check)/result)

check.formal.clean := $(BUILD)/formal
formal_results = $(foreach check,$(filter $(1),$(FORMAL_CHECKS)),$(BUILD)/formal/$(check)/result)
check.formal.first := $(call formal_results,$(FORMAL_FIRST))
check.formal.next := $(call formal_results,$(FORMAL_NEXT))

formal: checks-run
	@dv/scripts/summarize.sh --started $(CHECK_START) formal $(BUILD)/formal $(FORMAL_CHECKS)
