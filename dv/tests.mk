# Test list
#
# Each build or test is one line:
#   $(call unit_test,TEST,TOP,FILES[,PLUSARGS[,PREREQUISITES]])  a testbench with a build of its own
#   $(call sim_build,BUILD,TOP,FILES[,FLAGS])                     a build that several tests share
#   $(call sim_test,TEST,BUILD[,PLUSARGS[,PREREQUISITES]])        one run of a shared build
#   $(call sim_test_fails,TEST,BUILD,PLUSARGS,REGEX)              passes only if the run fails with REGEX in its log
# FILES holds sources and .f lists. Write a comma inside an argument as $(comma).
# A test that is a known issue still runs, and gets one line with its reason:
#   KNOWN_FAIL.TEST := reason
# A run is stopped after $(SIM_TIMEOUT) s unless test.TEST.timeout says otherwise.

CRC16_VECTORS := $(BUILD)/vectors/crc16_step.txt

$(CRC16_VECTORS): dv/scripts/crc16_vectors.py FORCE
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/crc16_vectors.py --out $@ --frames 4000 --seed $(SIM_SEED)

# shared units
$(call unit_test, ram_1r1w, eb_ram_1r1w_tb, dv/unit/ram/eb_ram_1r1w_tb.f)
$(call sim_build, ram_1r1w_collision, eb_ram_1r1w_tb, dv/unit/ram/eb_ram_1r1w_tb.f, -DEB_RAM_PLANT_COLLISION)
$(call sim_test_fails, ram_1r1w_collision, ram_1r1w_collision, , read and write of word [0-9]+ in one cycle)
$(call unit_test, ram_1p, eb_ram_1p_tb, dv/unit/ram/eb_ram_1p_tb.f)
$(call unit_test, crc16_step, eb_crc16_step_tb, dv/unit/crc/eb_crc16_step_tb.f, +vectors=$(CRC16_VECTORS), $(CRC16_VECTORS))

FIR_STIMULUS := dv/tests/cases/fir_lfilter_stimulus.txt
FIR_EXPECTED := $(BUILD)/vectors/fir_lfilter_expected.txt
FIR_CORR_STIMULUS := dv/tests/cases/fir_corr_stimulus.txt
FIR_CORR_EXPECTED := $(BUILD)/vectors/fir_corr_expected.txt

$(FIR_EXPECTED): dv/scripts/fir_vectors.py $(FIR_STIMULUS) FORCE
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/fir_vectors.py $(FIR_STIMULUS) $@

$(FIR_CORR_EXPECTED): dv/scripts/fir_vectors.py $(FIR_CORR_STIMULUS) FORCE
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/fir_vectors.py $(FIR_CORR_STIMULUS) $@

# slice units
$(call unit_test, ped, eb_ped_tb, +incdir+rtl dv/unit/ped/eb_ped_tb.f)
$(call unit_test, satdecide, eb_satdecide_tb, dv/unit/satdecide/eb_satdecide_tb.f)
$(call unit_test, pair_decide, eb_pair_decide_tb, dv/unit/satdecide/eb_pair_decide_tb.f)
$(call unit_test, subtime, eb_subtime_tb, dv/unit/subtime/eb_subtime_tb.f)
$(call unit_test, fir, eb_fir_tb, +incdir+rtl dv/unit/fir/eb_fir_tb.f, +fir_stimulus=$(FIR_STIMULUS) +fir_expected=$(FIR_EXPECTED) +fir_corr_stimulus=$(FIR_CORR_STIMULUS) +fir_corr_expected=$(FIR_CORR_EXPECTED), $(FIR_EXPECTED) $(FIR_CORR_EXPECTED))
$(call unit_test, regs, eb_regs_tb, +incdir+rtl dv/unit/regs/eb_regs_tb.f)
$(call sim_build, regs_small, eb_regs_tb, +incdir+rtl dv/unit/regs/eb_regs_tb.f, -GNUM_SLICES=4)
$(call sim_test, regs_small, regs_small)
$(call unit_test, timing, eb_timing_tb, +incdir+rtl dv/unit/timing/eb_timing_tb.f)
$(call unit_test, align, eb_align_tb, +incdir+rtl dv/unit/align/eb_align_tb.f)
$(call unit_test, bunch_ped, eb_bunch_ped_tb, +incdir+rtl dv/unit/bunch_ped/eb_bunch_ped_tb.f)
$(call sim_build, bunch_ped_odd, eb_bunch_ped_tb, +incdir+rtl dv/unit/bunch_ped/eb_bunch_ped_tb.f, -GSLICE=3)
$(call sim_test, bunch_ped_odd, bunch_ped_odd)

# chip-level units
$(call unit_test, frame_large, eb_frame_tb, dv/unit/frame/eb_frame_tb.f)
$(call sim_build, frame_small, eb_frame_tb, dv/unit/frame/eb_frame_tb.f, -GNUM_SLICES=4)
$(call sim_test, frame_small, frame_small)
$(call unit_test, learn_engine, eb_bunch_learn_tb, +incdir+rtl dv/unit/bunch_learn/eb_bunch_learn_tb.f)
$(call sim_build, learn_engine_small, eb_bunch_learn_tb, +incdir+rtl dv/unit/bunch_learn/eb_bunch_learn_tb.f, -GNUM_SLICES=4)
$(call sim_test, learn_engine_small, learn_engine_small)
$(call unit_test, cluster, eb_cluster_tb, dv/unit/cluster/eb_cluster_tb.f)
$(call sim_build, cluster_small, eb_cluster_tb, dv/unit/cluster/eb_cluster_tb.f, -GNUM_SLICES=4)
$(call sim_test, cluster_small, cluster_small)

# top level
$(call unit_test, top_smoke_large, eb_top_smoke_tb, dv/unit/top_smoke/eb_top_smoke_tb.f)
$(call sim_build, top_smoke_small, eb_top_smoke_tb, dv/unit/top_smoke/eb_top_smoke_tb.f, -GNUM_SLICES=4)
$(call sim_test, top_smoke_small, top_smoke_small)

# Identification settings study (NumPy implementation of the algorithm)
.PHONY: bcid-study
bcid-study:
	$(PYTHON) dv/scripts/bcid_study.py

# Sets 1 to 3 of the efficiency tests with four coefficient sets
.PHONY: sets-study
sets-study:
	$(PYTHON) dv/scripts/sets_study.py

$(call unit_test, readout, eb_readout_tb, dv/unit/readout/eb_readout_tb.f)
$(call sim_build, readout_q4, eb_readout_tb, dv/unit/readout/eb_readout_tb.f, -GQUEUE_DEPTH=4)
$(call sim_test, readout_q4, readout_q4)
$(call sim_build, readout_small, eb_readout_tb, dv/unit/readout/eb_readout_tb.f, -GNUM_SLICES=4)
$(call sim_test, readout_small, readout_small)
$(call unit_test, spy, eb_spy_tb, dv/unit/spy/eb_spy_tb.f)
$(call unit_test, comp, eb_comp_tb, dv/unit/comp/eb_comp_tb.f)
$(call sim_test_fails, spy_lost_write, spy, +plant_lost_write, PLAYBACK_DATA write while an earlier one is held)

# top-level testbench with the reference model
PULSE_TABLES := $(BUILD)/pulses/pulse_shape.hex

$(PULSE_TABLES): dv/scripts/pulses.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/pulses.py --out $(@D)

TB_FILES := rtl/eb_sim.f dv/sva/eb_sva.f dv/tb/tb.f dv/model/eb_model.c
TOP_TESTS := smoke random reset reset_points flat_top sat_edges adjacent parity_fir write_burst \
  commit_pulse bcr switch_all overflow test_pulse registers pedestal playback orbit_length reset_cycles readout_settings pattern_access pattern_read_holdoff axil_stall parity_window overflow_kinds overflow_lost
TOP_TESTS += overflow_fill overflow_alternate overflow_ecr_wrap overflow_commit overflow_limit
TOP_TESTS += rate_meter
TOP_TESTS += reset_pulse
TOP_TESTS += commit_first_bcr
TOP_TESTS += commit_in_clear
TOP_TESTS += bunch_learn bunch_renumber bunch_length bunch_setup bunch_taint bunch_table_meet \
  bunch_reset bunch_table_fill bunch_first_orbit
TOP_TESTS += sets_random sets_limits_commit sets_pattern_commit sets_reset_train sets_realign_train
TOP_TESTS += sets_setup_installed sets_settle_gate sets_ring_overwrite
TOP_TESTS += sets_first_bcr
TOP_TESTS += os_random os_saturated os_clip os_d_nonpositive
TOP_TESTS += os_late_errors os_skew os_set_change os_corr_one os_mode_commit os_reset os_ring_overwrite
TOP_TESTS += os_veto_train os_filter_commit os_first_bcr os_primary_saturated
TOP_TESTS += cluster_maps cluster_shapes cluster_commit cluster_masked cluster_oversampled cluster_reset
TOP_TESTS += lost_first
TOP_TESTS += table_addr_meet spy_addr_meet tp_commit_crossing tp_commit_delay tp_commit_repeat tp_commit_request
TOP_TESTS += busy_reset
TOP_TESTS += learn_reset_one reset_one_traffic
TOP_TESTS += comp_windows comp_masked_saturated comp_extremes comp_empty comp_commit_burst \
  comp_stall_verbatim comp_reset

$(call sim_build, tb_small, tb, $(TB_FILES), -GNUM_SLICES=4)
$(call sim_build, tb_large, tb, $(TB_FILES), -GNUM_SLICES=16)
$(foreach test,$(TOP_TESTS),$(call sim_test, $(test)_small, tb_small, +TEST=$(test) +SEED=1 +PULSES=$(BUILD)/pulses, $(PULSE_TABLES)))
$(foreach test,$(TOP_TESTS),$(call sim_test, $(test)_large, tb_large, +TEST=$(test) +SEED=2 +PULSES=$(BUILD)/pulses, $(PULSE_TABLES)))

# busy against the BUSY_CONFIG level and queue rules, on the stimulus of the random and pedestal tests
BUSY_TESTS := random pedestal
$(foreach test,$(BUSY_TESTS),$(call sim_test, $(test)_busy_small, tb_small, +TEST=$(test) +SEED=1 +STATUS_BUSY=1 +PULSES=$(BUILD)/pulses, $(PULSE_TABLES)))
$(foreach test,$(BUSY_TESTS),$(call sim_test, $(test)_busy_large, tb_large, +TEST=$(test) +SEED=2 +STATUS_BUSY=1 +PULSES=$(BUILD)/pulses, $(PULSE_TABLES)))

# the model's record code: the worked example of the interface, ties, the W = 1 rule and round trips
TESTS += model_selftest
$(BUILD)/test/model_selftest/result: dv/model/eb_model_selftest.c dv/model/eb_model.c FORCE
	@mkdir -p $(@D)
	@dv/scripts/run_check.sh --name model_selftest --dir $(@D) --pass-line -- \
	  sh -c 'gcc -O2 -std=c99 -Wall -Idv/model -o $(@D)/selftest dv/model/eb_model_selftest.c \
	    dv/model/eb_model.c && $(@D)/selftest'

# the compressed events of comp_extremes decoded by dv/scripts/comp_decode.py, written from the
# interface alone, against the uncompressed events that the model expects, from the dump that
# the model writes where EB_COMP_DUMP points
COMP_DUMP := $(BUILD)/test/comp_crosscheck/comp_dump.txt
TESTS += comp_crosscheck
$(BUILD)/test/comp_crosscheck/result: $$(call sim_dir,tb_small)/build.ok $(PULSE_TABLES) FORCE
	@rm -f $(COMP_DUMP)
	@dv/scripts/run_check.sh --name comp_crosscheck --dir $(@D) --pass-line \
	  $(if $(KNOWN_FAIL.comp_crosscheck),--known-issue $(call shell_quote,$(KNOWN_FAIL.comp_crosscheck))) \
	  --needs $(call sim_dir,tb_small)/build.ok -- \
	  sh -c 'EB_COMP_DUMP=$(COMP_DUMP) $(call sim_dir,tb_small)/sim $(SIM_PLUSARGS) \
	    +TEST=comp_extremes +SEED=1 +PULSES=$(BUILD)/pulses \
	    $(call sim_run_args,comp_crosscheck,tb_small) && \
	    $(PYTHON) dv/scripts/comp_decode.py $(COMP_DUMP)'

# the model's filter and CRC against scipy.signal.lfilter and binascii.crc_hqx
TESTS += crosscheck
$(BUILD)/test/crosscheck/result: dv/scripts/crosscheck.py dv/model/eb_model.c FORCE
	@dv/scripts/run_check.sh --name crosscheck --dir $(@D) --pass-line -- \
	  $(PYTHON) dv/scripts/crosscheck.py --build-dir $(BUILD)/crosscheck

# the model's train positions, sets and settled flags against the rules worked out in Python
TESTS += sets_crosscheck
$(BUILD)/test/sets_crosscheck/result: dv/scripts/sets_crosscheck.py dv/model/eb_model.c FORCE
	@dv/scripts/run_check.sh --name sets_crosscheck --dir $(@D) --pass-line -- \
	  $(PYTHON) dv/scripts/sets_crosscheck.py --build-dir $(BUILD)/sets_crosscheck

# the model's time estimate against the floating-point parabola vertex in NumPy
TESTS += subtime_crosscheck
$(BUILD)/test/subtime_crosscheck/result: dv/scripts/subtime_crosscheck.py dv/model/eb_model.c FORCE
	@dv/scripts/run_check.sh --name subtime_crosscheck --dir $(@D) --pass-line -- \
	  $(PYTHON) dv/scripts/subtime_crosscheck.py --build-dir $(BUILD)/subtime_crosscheck

# the model's trigger objects against the seed and window search of dv/scripts/cluster_crosscheck.py
TESTS += cluster_crosscheck
$(BUILD)/test/cluster_crosscheck/result: dv/scripts/cluster_crosscheck.py dv/model/eb_model.c FORCE
	@dv/scripts/run_check.sh --name cluster_crosscheck --dir $(@D) --pass-line -- \
	  $(PYTHON) dv/scripts/cluster_crosscheck.py --build-dir $(BUILD)/cluster_crosscheck

# the learned table of bunch_learn against the NumPy learning of dv/scripts/learn_crosscheck.py,
# from the dump that the model writes where EB_LEARN_DUMP points
LEARN_DUMP := $(BUILD)/test/learn_crosscheck/learn_dump.txt
TESTS += learn_crosscheck
$(BUILD)/test/learn_crosscheck/result: $$(call sim_dir,tb_small)/build.ok $(PULSE_TABLES) FORCE
	@rm -f $(LEARN_DUMP)
	@dv/scripts/run_check.sh --name learn_crosscheck --dir $(@D) --pass-line \
	  --needs $(call sim_dir,tb_small)/build.ok -- \
	  sh -c 'EB_LEARN_DUMP=$(LEARN_DUMP) $(call sim_dir,tb_small)/sim $(SIM_PLUSARGS) \
	    +TEST=bunch_learn +SEED=1 +PULSES=$(BUILD)/pulses +LEARN_DUMP=$(LEARN_DUMP) \
	    $(call sim_run_args,learn_crosscheck,tb_small) && \
	    $(PYTHON) dv/scripts/learn_crosscheck.py $(LEARN_DUMP)'

# Target measurements. The pulse table has 40 steps per ns, so random phases are fine-grained.
TARGET_PULSES := $(BUILD)/pulses/target
TARGET_ARGS := +PULSES=$(TARGET_PULSES)

$(TARGET_PULSES)/pulse_info.txt: dv/scripts/pulses.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/pulses.py --out $(@D) --steps-per-ns 40 --length-ns 500 --seed $(SIM_SEED) > /dev/null

TARGET_TESTS := latency latency_os throughput efficiency_unsat efficiency_sat cycle_counts efficiency_bunch
TARGET_TESTS += efficiency_sets_unsat efficiency_sets_sat
TARGET_TESTS += efficiency_os_unsat efficiency_os_sat time_resolution
TARGET_TESTS += throughput_comp throughput_incompressible

$(foreach test,$(TARGET_TESTS),$(call sim_test, $(test)_small, tb_small, +TEST=$(test) $(TARGET_ARGS), $(TARGET_PULSES)/pulse_info.txt))
$(foreach test,$(TARGET_TESTS),$(call sim_test, $(test)_large, tb_large, +TEST=$(test) $(TARGET_ARGS), $(TARGET_PULSES)/pulse_info.txt))
test.throughput_small.timeout := 900
test.throughput_large.timeout := 900
test.throughput_comp_small.timeout := 900
test.throughput_comp_large.timeout := 900
test.efficiency_bunch_large.timeout := 1800

.PHONY: target-report
target-report:
	@$(PYTHON) dv/scripts/target_report.py $(wildcard $(BUILD)/test/*/log)

# Faults of dv/sva/plants.tsv planted one at a time in scratch copies of the tree,
# each of which must fire its properties
.PHONY: sva-plants
sva-plants:
	@$(PYTHON) dv/scripts/plant_sva.py --scratch $(BUILD)/plants --ccache $(CCACHE_DIR)
