# Chirped ranging engine tests, included by the top Makefile

CHIRP_RTL_F := $(ROOT)/rtl/blr_chirp.f
CHIRP_DV := $(DV)/chirp
CHIRP_TB_F := $(CHIRP_DV)/tb/tb.f
CHIRP_PY_PATH := $(PY_PATH):$(CHIRP_DV)/model:$(CHIRP_DV)/tests

# Unit runs: chirp-unit-UNIT or chirp-unit-UNIT-VARIANT runs dv/chirp/unit/UNIT, whose
# testbench is blr_chirp_UNIT_tb and tests test_UNIT.py, with the simulator arguments
# CHIRP_UNIT_ARGS_<run name after chirp-unit->
chirp_unit = $(firstword $(subst -, ,$(1)))

$(RUNS)/chirp-unit-%/status:
	$(call run_group,$(RUNS)/chirp-unit-$*,blr_chirp_$(call chirp_unit,$*)_tb,test_$(call chirp_unit,$*),$(CHIRP_DV)/unit/$(call chirp_unit,$*)/tb.f,$(CHIRP_PY_PATH):$(CHIRP_DV)/unit/$(call chirp_unit,$*),.,$(CHIRP_UNIT_ARGS_$*))

# Shipped builds: the full size, a reduced build and one channel, linted and elaborated like the
# other blocks
CHIRP_BUILDS := 8 2 1
CHIRP_PARAMS_8 := -GNUM_CHANNELS=8 -GN_MAX=4096
CHIRP_PARAMS_2 := -GNUM_CHANNELS=2 -GN_MAX=1024
CHIRP_PARAMS_1 := -GNUM_CHANNELS=1 -GN_MAX=256

lint: $(addprefix lint-chirp-,$(CHIRP_BUILDS))
elab: $(addprefix elab-chirp-,$(CHIRP_BUILDS))

lint-chirp-%:
	@echo "lint: chirp build $* (Verilator)"
	$(VERILATOR) --lint-only -Wall --top-module blr_chirp_top rtl/blr_lint.vlt -F $(CHIRP_RTL_F) $(CHIRP_PARAMS_$*)
	@echo "lint: chirp build $* (slang)"
	$(SLANG) -q --top blr_chirp_top -F $(CHIRP_RTL_F) $(CHIRP_PARAMS_$*)

elab-chirp-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: chirp build $*"
	$(call synth_lint,blr_chirp_top,$(CHIRP_RTL_F),$(CHIRP_PARAMS_$*)) > $(BUILD)/elab/chirp$*.log 2>&1 || { tail -n 30 $(BUILD)/elab/chirp$*.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/chirp$*.log

# Top-level runs: chirp-NAME runs test_NAME of its module on blr_chirp_tb_top
CHIRP_TOP_TESTS := basic single_target_bh dynamic_range every_size sweeps_one sweeps_many edge_bins \
  zero_range clipped_sweep gaps config_changes go_clear
CHIRP_PORT_TESTS := registers check_rules fir_bound commit_races window_busy ring_full bus_error \
  overrun reset_mid_sweep reset_mid_fft reset_mid_burst reset_one_cycle_mid_sweep \
  reset_one_cycle_mid_fft reset_one_cycle_mid_burst random_init
CHIRP_PERF_TESTS := target_rate irq_rate
# Runs too long for every test run, in make test-chirp-long
CHIRP_LONG_TESTS := sweeps_max target_rate irq_rate

chirp_module = $(if $(filter $(1),$(CHIRP_PERF_TESTS)),test_chirp_perf,$(if $(filter $(1),$(CHIRP_PORT_TESTS)),test_chirp_ports,test_chirp_top))

# Channels and largest FFT size of the block under test
CHIRP_SIZE_basic := 4 1024
CHIRP_SIZE_single_target_bh := 4 1024
CHIRP_SIZE_dynamic_range := 2 1024
CHIRP_SIZE_every_size := 2 1024
CHIRP_SIZE_sweeps_one := 1 256
CHIRP_SIZE_sweeps_many := 1 256
CHIRP_SIZE_sweeps_max := 1 256
CHIRP_SIZE_edge_bins := 4 256
CHIRP_SIZE_zero_range := 4 1024
CHIRP_SIZE_clipped_sweep := 2 256
CHIRP_SIZE_gaps := 2 256
CHIRP_SIZE_config_changes := 2 1024
CHIRP_SIZE_go_clear := 2 256
CHIRP_SIZE_registers := 3 256
CHIRP_SIZE_check_rules := 4 1024
CHIRP_SIZE_fir_bound := 4 256
CHIRP_SIZE_commit_races := 2 256
CHIRP_SIZE_window_busy := 2 512
CHIRP_SIZE_ring_full := 1 256
CHIRP_SIZE_bus_error := 2 256
CHIRP_SIZE_overrun := 4 256
CHIRP_SIZE_reset_mid_sweep := 2 256
CHIRP_SIZE_reset_mid_fft := 2 256
CHIRP_SIZE_reset_mid_burst := 2 256
CHIRP_SIZE_reset_one_cycle_mid_sweep := 2 256
CHIRP_SIZE_reset_one_cycle_mid_fft := 2 256
CHIRP_SIZE_reset_one_cycle_mid_burst := 2 256
CHIRP_SIZE_random_init := 2 256
CHIRP_SIZE_target_rate := 8 4096
CHIRP_SIZE_irq_rate := 8 4096
chirp_size = $(or $(CHIRP_SIZE_$(1)),2 256)
chirp_params = -GNUM_CHANNELS=$(word 1,$(call chirp_size,$(1))) -GN_MAX=$(word 2,$(call chirp_size,$(1)))

# A random start state for every register of the block
CHIRP_SIM_ARGS_random_init := --two-state=random:7 --two-state-module blr_chirp_top

$(RUNS)/chirp-%/status:
	$(call run_group,$(RUNS)/chirp-$*,blr_chirp_tb_top,$(call chirp_module,$*),$(CHIRP_TB_F),$(CHIRP_PY_PATH),$(call chirp_module,$*)\.test_$*$$,$(call chirp_params,$*) $(CHIRP_SIM_ARGS_$*))

.PHONY: test-chirp-long

test-chirp-long:
	@rm -rf $(addprefix $(RUNS)/chirp-,$(CHIRP_LONG_TESTS))
	@$(MAKE) --no-print-directory $(addprefix $(RUNS)/chirp-,$(addsuffix /status,$(CHIRP_LONG_TESTS)))
	@$(CHECK_RESULTS) $(addprefix $(RUNS)/chirp-,$(CHIRP_LONG_TESTS))

# Unit runs and their sizes
CHIRP_UNIT_ARGS_fft-4096x1 := -GN_MAX=4096 -GNUM_CHANNELS=1
CHIRP_UNIT_ARGS_fft-1024x2 := -GN_MAX=1024 -GNUM_CHANNELS=2

.PHONY: test-chirp-model

test-model: test-chirp-model

test-chirp-model:
	@echo "test: chirp reference model"
	cd $(CHIRP_DV)/model && $(PYTEST) -q -p no:cacheprovider test_chirp_model.py
CHIRP_UNIT_ARGS_accum-c2 := -GNUM_CHANNELS=2 -GN_MAX=1024
CHIRP_UNIT_ARGS_accum-c1 := -GNUM_CHANNELS=1 -GN_MAX=256
CHIRP_UNIT_ARGS_frontend-c1 := -GNUM_CHANNELS=1
CHIRP_UNIT_ARGS_frontend-c8 := -GNUM_CHANNELS=8
CHIRP_UNIT_ARGS_dma-two := -GNUM_CHANNELS=2 -GN_MAX=1024
CHIRP_UNIT_ARGS_dma-one := -GNUM_CHANNELS=1 -GN_MAX=256

# The chirp runs of every test run: unit runs at small sizes and the top-level runs outside
# CHIRP_LONG_TESTS
CHIRP_UNIT_RUNS := chirp-unit-fft-4096x1 chirp-unit-fft-1024x2 chirp-unit-frontend chirp-unit-frontend-c1 \
  chirp-unit-accum-c2 chirp-unit-accum-c1 chirp-unit-echo chirp-unit-dma-two chirp-unit-dma-one
CHIRP_RUN_NAMES := $(CHIRP_UNIT_RUNS) $(addprefix chirp-,$(filter-out $(CHIRP_LONG_TESTS), \
  $(CHIRP_TOP_TESTS) $(CHIRP_PORT_TESTS) $(CHIRP_PERF_TESTS)))

.PHONY: test-chirp

test-chirp: test-chirp-model
	@rm -rf $(addprefix $(RUNS)/,$(CHIRP_RUN_NAMES))
	@$(MAKE) --no-print-directory $(addprefix $(RUNS)/,$(addsuffix /status,$(CHIRP_RUN_NAMES)))
	@$(CHECK_RESULTS) $(addprefix $(RUNS)/,$(CHIRP_RUN_NAMES))
