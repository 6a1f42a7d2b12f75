# Bichir-LRP build and test

ROOT := $(abspath .)
BUILD := $(ROOT)/build
RTL_F := $(ROOT)/rtl/blr.f
SPAD_RTL_F := $(ROOT)/rtl/blr_spad.f

include tools/tools.mk

# Shipped builds: name and top-level parameters. The reduced build m10 is the
# one that layout runs, and its tests run on the register-file macro models.
BUILDS := full noecho norcorr m10
PARAMS_full :=
PARAMS_noecho := -GBLR_ECHO=0
PARAMS_norcorr := -GBLR_RCORR=0
PARAMS_m10 := -GM_MAX=10
MACRO_MODELS := -DBLR_ASAP7_MACROS -F $(ROOT)/rtl/asap7/models.f

VERILATOR ?= verilator
SLANG ?= slang
PYTEST ?= $(PYTHON) -m pytest

DV := $(ROOT)/dv
CHECK_RESULTS := $(PYTHON) $(DV)/tests/run_check.py
# Keep dv/ itself off the path, because its coverage folder would hide the
# Python package of that name from the libraries that look for it
PY_PATH := $(DV)/model:$(DV)/tests

.PHONY: all lint elab test test-model test-sweep-long clean

all: lint elab test

# Lint every shipped build
lint: $(addprefix lint-,$(BUILDS))
	@echo "lint: all builds clean"

lint-%:
	@echo "lint: build $* (Verilator)"
	$(VERILATOR) --lint-only -Wall --top-module blr_top rtl/blr_lint.vlt -F $(RTL_F) $(PARAMS_$*)
	@echo "lint: build $* (slang)"
	$(SLANG) -q --top blr_top -F $(RTL_F) $(PARAMS_$*)

# Synthesis lint of every shipped build
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: all builds clean"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: build $*"
	$(call synth_lint,blr_top,$(RTL_F),$(PARAMS_$*)) > $(BUILD)/elab/$*.log 2>&1 || { tail -n 30 $(BUILD)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/$*.log

# SPAD histogram processor: the full build and the reduced build that layout
# runs, linted and elaborated like the builds above
SPAD_BUILDS := 16 4
SPAD_PARAMS_16 := -GNUM_CHANNELS=16
SPAD_PARAMS_4 := -GNUM_CHANNELS=4

lint: $(addprefix lint-spad-,$(SPAD_BUILDS))
elab: $(addprefix elab-spad-,$(SPAD_BUILDS))

lint-spad-%:
	@echo "lint: SPAD build with $* channels (Verilator)"
	$(VERILATOR) --lint-only -Wall --top-module blr_spad_top rtl/blr_lint.vlt -F $(SPAD_RTL_F) $(SPAD_PARAMS_$*)
	@echo "lint: SPAD build with $* channels (slang)"
	$(SLANG) -q --top blr_spad_top -F $(SPAD_RTL_F) $(SPAD_PARAMS_$*)

elab-spad-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: SPAD build with $* channels"
	$(call synth_lint,blr_spad_top,$(SPAD_RTL_F),$(SPAD_PARAMS_$*)) > $(BUILD)/elab/spad$*.log 2>&1 || { tail -n 30 $(BUILD)/elab/spad$*.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/spad$*.log

# Tests: one simulator run per test group, side by side under make -j.
# Each run leaves its results file, log and exit status in its own folder, and
# test-summary fails on any failed or missing result, failed assertion or
# simulator error.
RUNS := $(BUILD)/runs

# Let a run be named from the repository root as build/runs/NAME/status
build/runs/%/status:
	@$(MAKE) --no-print-directory $(RUNS)/$*/status

FMT_TESTS := degrees pass_spacing delta_background windows backpressure back_to_back drop diag \
  reset_recovery random_mix
TOP_TESTS := single_echo background beam_delays random_profiles bus_stalls adc_gaps \
  registers go_stop ring_full irq_handler reset_midway references guard_on_change \
  diag_capture restart_guard bus_error go_toggle long_m12_frame
OPTION_TESTS := single_echo random_profiles registers references
M10_TESTS := single_echo random_profiles registers
PERF_TESTS := target_rate full_window min_frame_m7 min_frame_m8 min_frame_m9 min_frame_m10 \
  min_frame_m11 bus_utilization configure_and_go near_ties
CORNER_TESTS := echo_cases threshold_tie noise_threshold mid_frame_change change_to_shorter_code \
  clipped_period overrun reject_while_running diag_to_normal reset_during_transform \
  same_cycle_events echo_k_noise_units reset_one_cycle
SWEEP_TESTS := codes_small codes_m11 codes_m12 every_lag_m7 negative_profiles exponent_range \
  irq_target_rate
# Sweeps too long for every run of the tests, selected by name
SWEEP_LONG_TESTS := p1_shift irq_ring_wrap full_scale
TIMEBASE_TESTS := dr11_target window_edges guard_gaps delay_overlap valid_low_frames stop_gaps \
  random_gaps gaps_write_race read_write_same_cycle response_backpressure boundary_writes ring_rd_claim \
  check_status_timing

# The longest runs come first so that make -j starts them early
LONG_RUNS := perf-target_rate perf-full_window perf-min_frame_m11 perf-near_ties \
  full-long_m12_frame time-random_gaps time-dr11_target fmt-random_mix
RUN_NAMES := $(LONG_RUNS) $(filter-out $(LONG_RUNS), \
  unit-post unit-dma unit-ingest $(addprefix fmt-,$(FMT_TESTS)) \
  $(addprefix full-,$(TOP_TESTS)) \
  $(addprefix perf-,$(PERF_TESTS)) \
  $(addprefix corner-,$(CORNER_TESTS)) \
  $(addprefix sweep-,$(SWEEP_TESTS)) \
  $(addprefix time-,$(TIMEBASE_TESTS)) \
  $(addprefix noecho-,$(OPTION_TESTS)) \
  $(addprefix norcorr-,$(OPTION_TESTS)) \
  $(addprefix m10-,$(M10_TESTS)) m10perf-min_frame_m10 fmtmacro-back_to_back \
  fmtm10-diag fmtm10-delta_background)

test: test-model
	@rm -rf $(RUNS)
	@$(MAKE) --no-print-directory $(addprefix $(RUNS)/,$(addsuffix /status,$(RUN_NAMES)))
	@$(MAKE) --no-print-directory test-summary

test-model: test-spad-model
	@echo "test: reference model"
	cd $(DV)/model && $(PYTEST) -q -p no:cacheprovider test_model.py

test-summary:
	@$(CHECK_RESULTS) --known $(DV)/known_issues.txt $(addprefix $(RUNS)/,$(RUN_NAMES))

# Run one group: $(1) folder, $(2) wrapper, $(3) test module, $(4) file list,
# $(5) python path, $(6) test filter, $(7) simulator arguments
define run_group
@echo "test: $(notdir $(1)) started"
@mkdir -p $(1)
@( export COCOTB_TEST_FILTER='$(6)'; $(call sim_cocotb,$(1),$(2),$(3),$(4),$(5),$(7)) ) \
  > $(1)/sim.log 2>&1 </dev/null; echo $$? > $(1)/status.tmp
@mv $(1)/status.tmp $(1)/status
@echo "test: $(notdir $(1)) finished, simulator status $$(cat $(1)/status)"
endef

$(RUNS)/unit-%/status:
	$(call run_group,$(RUNS)/unit-$*,blr_$*_tb,test_$*,$(DV)/unit/$*/tb.f,$(PY_PATH):$(DV)/unit/$*,.,)

$(RUNS)/fmt-%/status:
	$(call run_group,$(RUNS)/fmt-$*,blr_fmt_tb,test_fmt,$(DV)/unit/fmt/tb.f,$(PY_PATH):$(DV)/unit/fmt,test_fmt\.test_$*\b,)

# The transform unit on the macro models of a full-size lane
$(RUNS)/fmtmacro-%/status:
	$(call run_group,$(RUNS)/fmtmacro-$*,blr_fmt_tb,test_fmt,$(DV)/unit/fmt/tb.f,$(PY_PATH):$(DV)/unit/fmt,test_fmt\.test_$*\b,$(MACRO_MODELS))

# The transform unit on the banks of the reduced build
$(RUNS)/fmtm10-%/status:
	$(call run_group,$(RUNS)/fmtm10-$*,blr_fmt_tb,test_fmt,$(DV)/unit/fmt/tb.f,$(PY_PATH):$(DV)/unit/fmt,test_fmt\.test_$*\b,$(PARAMS_m10) $(MACRO_MODELS))

$(RUNS)/full-%/status:
	$(call run_group,$(RUNS)/full-$*,blr_tb_top,test_top,$(TOP_TB_F),$(PY_PATH),test_top\.test_$*$$,$(PARAMS_full))

$(RUNS)/noecho-%/status:
	$(call run_group,$(RUNS)/noecho-$*,blr_tb_top,test_top,$(TOP_TB_F),$(PY_PATH),test_top\.test_$*$$,$(PARAMS_noecho))

$(RUNS)/norcorr-%/status:
	$(call run_group,$(RUNS)/norcorr-$*,blr_tb_top,test_top,$(TOP_TB_F),$(PY_PATH),test_top\.test_$*$$,$(PARAMS_norcorr))

# The tests of the reduced build know its largest degree
$(RUNS)/m10-%/status $(RUNS)/m10perf-%/status: export BLR_M_MAX := 10

$(RUNS)/m10-%/status:
	$(call run_group,$(RUNS)/m10-$*,blr_tb_top,test_top,$(TOP_TB_F),$(PY_PATH),test_top\.test_$*$$,$(PARAMS_m10) $(MACRO_MODELS))

$(RUNS)/m10perf-%/status:
	$(call run_group,$(RUNS)/m10perf-$*,blr_tb_top,test_perf,$(TOP_TB_F),$(PY_PATH),test_perf\.test_$*$$,$(PARAMS_m10) $(MACRO_MODELS))

$(RUNS)/perf-%/status:
	$(call run_group,$(RUNS)/perf-$*,blr_tb_top,test_perf,$(TOP_TB_F),$(PY_PATH),test_perf\.test_$*$$,$(PARAMS_full))

$(RUNS)/corner-%/status:
	$(call run_group,$(RUNS)/corner-$*,blr_tb_top,test_corner,$(TOP_TB_F),$(PY_PATH),test_corner\.test_$*$$,$(PARAMS_full))

$(RUNS)/sweep-%/status:
	$(call run_group,$(RUNS)/sweep-$*,blr_tb_top,test_sweep,$(TOP_TB_F),$(PY_PATH),test_sweep\.test_$*$$,$(PARAMS_full))

test-sweep-long:
	@rm -rf $(addprefix $(RUNS)/sweep-,$(SWEEP_LONG_TESTS))
	@$(MAKE) --no-print-directory $(addprefix $(RUNS)/sweep-,$(addsuffix /status,$(SWEEP_LONG_TESTS)))
	@$(CHECK_RESULTS) --known $(DV)/known_issues.txt $(addprefix $(RUNS)/sweep-,$(SWEEP_LONG_TESTS))
$(RUNS)/time-%/status:
	$(call run_group,$(RUNS)/time-$*,blr_tb_top,test_timebase,$(TOP_TB_F),$(PY_PATH),test_timebase\.test_$*$$,$(PARAMS_full))

# The long top-level runs pause the register responses at random
$(addprefix $(RUNS)/,$(addsuffix /status,$(filter-out fmt-%,$(LONG_RUNS)))): export BLR_REGISTER_PAUSES := 0.25

TOP_TB_F := $(DV)/tb/tb.f

include dv/spad/spad.mk
include dv/chirp/chirp.mk
include dv/spad/unit/rate/rate.mk

# The SPAD histogram processor's runs join every test run
SPAD_UNIT_RUNS := spad-unit-rate spad-unit-rate-banks spad-unit-rate-one
# The long SPAD runs start first, because max_shots alone takes about as long
# as all the other runs on eight jobs
SPAD_FIRST_RUNS := $(addprefix spad-,$(SPAD_LONG_TESTS))
RUN_NAMES := $(SPAD_FIRST_RUNS) $(RUN_NAMES) $(SPAD_UNIT_RUNS) $(filter-out $(SPAD_FIRST_RUNS),$(SPAD_RUN_NAMES))
# The chirped ranging engine's runs join every test run
RUN_NAMES += $(CHIRP_RUN_NAMES)

include dv/cov/coverage.mk

clean:
	rm -rf $(BUILD)

# Synthesis at the slow corner, full size and unit by unit
SYNTH_SDC := $(ROOT)/syn/blr_top.sdc
SPAD_SYNTH_SDC := $(ROOT)/syn/blr_spad_top.sdc
SYNTH_UNITS := seq ingest accum banks fmt post dma csr
SYNTH_MACROS_banks := --macro fakeregfile_64x64=1024

.PHONY: synth synth-m10 synth-spad synth-chirp synth-units

synth:
	@echo "synth: blr_top, M_MAX = 12, echo and range correction on"
	@$(call synth,blr_top,$(RTL_F),$(BUILD)/synth/blr_top,$(SYNTH_SDC),M_MAX=12 BLR_ECHO=1 BLR_RCORR=1)
	@$(SYNTH_REPORT) --macro fakeregfile_64x64=1024 $(BUILD)/synth/blr_top

# The reduced build that layout runs
synth-m10:
	@echo "synth: blr_top, M_MAX = 10, echo and range correction on"
	@$(call synth,blr_top,$(RTL_F),$(BUILD)/synth/blr_top_m10,$(SYNTH_SDC),M_MAX=10 BLR_ECHO=1 BLR_RCORR=1)
	@$(SYNTH_REPORT) --macro fakeregfile_64x64=256 $(BUILD)/synth/blr_top_m10

# The SPAD histogram processor at full size, 16 channels and 34 bank RAMs
synth-spad:
	@echo "synth: blr_spad_top, 16 channels"
	@$(call synth,blr_spad_top,$(SPAD_RTL_F),$(BUILD)/synth/blr_spad_top,$(SPAD_SYNTH_SDC),NUM_CHANNELS=16,,$(SPAD_SYNTH_LIBS))
	@$(SPAD_SYNTH_REPORT) --macro fakeram7_2048x39=34 $(BUILD)/synth/blr_spad_top

# The chirped ranging engine at full size, 8 channels and N_MAX = 4,096
CHIRP_SYNTH_SDC := $(ROOT)/syn/blr_chirp_top.sdc
CHIRP_SYNTH_MACROS := --macro fakeram7_2048x39=71 --macro fakeregfile_64x64=62

synth-chirp:
	@echo "synth: blr_chirp_top, 8 channels, N_MAX = 4096"
	@$(call synth,blr_chirp_top,$(CHIRP_RTL_F),$(BUILD)/synth/blr_chirp_top,$(CHIRP_SYNTH_SDC),NUM_CHANNELS=8 N_MAX=4096,,$(CHIRP_SYNTH_LIBS))
	@$(CHIRP_SYNTH_REPORT) $(CHIRP_SYNTH_MACROS) $(BUILD)/synth/blr_chirp_top

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%:
	@echo "synth: unit blr_$*"
	@$(call synth,blr_$*,$(RTL_F),$(BUILD)/synth/blr_$*,$(SYNTH_SDC),)
	@$(SYNTH_REPORT) --paths 1 $(SYNTH_MACROS_$*) $(BUILD)/synth/blr_$*

# Mutation testing: every row of the mutant table on its own copy of the sources
.PHONY: mutants

mutants:
	@PYTHON=$(PYTHON) dv/mutants/run.sh

# Formal proofs
include dv/formal/formal.mk

# Layout, netlist equivalence and netlist tests
include syn/pnr.mk
