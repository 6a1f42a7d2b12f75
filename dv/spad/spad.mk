# SPAD histogram processor tests, included by the top Makefile

SPAD_RTL_F := $(ROOT)/rtl/blr_spad.f
SPAD_DV := $(DV)/spad
SPAD_TB_F := $(SPAD_DV)/tb/tb.f
SPAD_PY_PATH := $(PY_PATH):$(SPAD_DV)/model:$(SPAD_DV)/tests

# Tests by module. Each runs in its own simulator run, build/runs/spad-NAME.
SPAD_TOP_TESTS := basic every_shift widths peak_edges two_targets saturated_return broken_plateau \
  bins_before_gate bg_empty thesis_uniform thesis_background thesis_detection sparse_steps sparse_single_photon \
  matched_width config_changes \
  long_to_short go_clear ring_full bus_error reset_mid_frame reset_mid_chain reset_mid_burst random_init \
  reset_pulse_mid_frame reset_pulse_mid_chain reset_pulse_mid_burst \
  one_channel go_while_clearing long_runs stop_while_waiting random_mix_a random_mix_b random_mix_c \
  ring_wrap ring_full_slow max_shots
SPAD_PORT_TESTS := port_rows window_edges frame_end_results late_frontend late_at_boundary code_edges strays_idle \
  registers check_rules commit_races same_cycle go_toggle strays_restart
SPAD_PERF_TESTS := throughput
SPAD_FAULT_TESTS := ready_after_valid

# The longest runs come first so that make -j starts them early
SPAD_LONG_TESTS := max_shots throughput random_mix_c sparse_single_photon matched_width sparse_steps
SPAD_RUN_NAMES := $(addprefix spad-,$(SPAD_LONG_TESTS) \
  $(filter-out $(SPAD_LONG_TESTS),$(SPAD_PERF_TESTS) $(SPAD_TOP_TESTS) $(SPAD_PORT_TESTS) \
  $(SPAD_FAULT_TESTS)))

# Channels of the block under test: four unless a test names its own
SPAD_CHANNELS = $(or $(SPAD_CHANNELS_$(1)),4)
SPAD_CHANNELS_throughput := 16
SPAD_CHANNELS_one_channel := 1
SPAD_CHANNELS_max_shots := 2
SPAD_CHANNELS_random_mix_c := 16
SPAD_CHANNELS_registers := 16
SPAD_CHANNELS_broken_plateau := 8

# A random start state for every register of the block
SPAD_SIM_ARGS_random_init := --two-state=random:7 --two-state-module blr_spad_top

spad_module = $(if $(filter $(1),$(SPAD_FAULT_TESTS)),test_spad_faults,$(if $(filter $(1),$(SPAD_PERF_TESTS)),test_spad_perf,$(if $(filter $(1),$(SPAD_PORT_TESTS)),test_spad_ports,test_spad_top)))

.PHONY: test-spad test-spad-model test-spad-summary

test-spad: test-spad-model
	@rm -rf $(addprefix $(RUNS)/,$(SPAD_RUN_NAMES))
	@$(MAKE) --no-print-directory $(addprefix $(RUNS)/,$(addsuffix /status,$(SPAD_RUN_NAMES)))
	@$(MAKE) --no-print-directory test-spad-summary

test-spad-model:
	@echo "test: SPAD reference model"
	cd $(SPAD_DV)/model && $(PYTEST) -q -p no:cacheprovider test_spad_model.py

test-spad-summary:
	@$(CHECK_RESULTS) $(addprefix $(RUNS)/,$(SPAD_RUN_NAMES))

$(RUNS)/spad-%/status:
	$(call run_group,$(RUNS)/spad-$*,blr_spad_tb_top,$(call spad_module,$*),$(SPAD_TB_F),$(SPAD_PY_PATH),$(call spad_module,$*)\.test_$*$$,-GNUM_CHANNELS=$(call SPAD_CHANNELS,$*) $(SPAD_SIM_ARGS_$*))
