# Line, branch and cover-point coverage under Verilator, included by the top Makefile

COV := $(BUILD)/coverage
COV_MODELS := $(COV)/models
COV_RUNS := $(COV)/runs
COV_DIR := $(DV)/cov
COV_BUILD_JOBS ?= 2
VERILATOR_COVERAGE ?= verilator_coverage

# Tests that reach cover points no other test reaches
COVER_TESTS := bus_error_descriptor reset_busy
RUN_NAMES += $(addprefix cover-,$(COVER_TESTS))

$(RUNS)/cover-%/status:
	$(call run_group,$(RUNS)/cover-$*,blr_tb_top,test_cover,$(TOP_TB_F),$(PY_PATH),test_cover\.test_$*$$,$(PARAMS_full))

# Verilator models: the three shipped builds of the top-level bench and the unit benches
COV_MODEL_NAMES := full noecho norcorr post dma fmt ingest
COV_TOP_full := blr_tb_top
COV_TOP_noecho := blr_tb_top
COV_TOP_norcorr := blr_tb_top
COV_TOP_post := blr_post_tb
COV_TOP_dma := blr_dma_tb
COV_TOP_fmt := blr_fmt_tb
COV_TOP_ingest := blr_ingest_tb
COV_LIST_full := $(TOP_TB_F)
COV_LIST_noecho := $(TOP_TB_F)
COV_LIST_norcorr := $(TOP_TB_F)
COV_LIST_post := $(DV)/unit/post/tb.f
COV_LIST_dma := $(DV)/unit/dma/tb.f
COV_LIST_fmt := $(DV)/unit/fmt/tb.f
COV_LIST_ingest := $(DV)/unit/ingest/tb.f
COV_TOP_COVER := $(addprefix $(COV_DIR)/blr_cover_,top.sv post.sv dma.sv fmt.sv)
COV_COVER_full := $(COV_TOP_COVER)
COV_COVER_noecho := $(COV_TOP_COVER)
COV_COVER_norcorr := $(COV_TOP_COVER)
COV_COVER_post := $(COV_DIR)/blr_cover_post.sv
COV_COVER_dma := $(COV_DIR)/blr_cover_dma.sv
COV_COVER_fmt := $(COV_DIR)/blr_cover_fmt.sv
COV_COVER_ingest :=
COV_CLOCK_blr_tb_top := i_clk
COV_CLOCK_blr_post_tb := clk
COV_CLOCK_blr_dma_tb := clk
COV_CLOCK_blr_fmt_tb := clk
COV_CLOCK_blr_ingest_tb := clk

# SPAD histogram processor: one model per channel count that its coverage runs use
SPAD_COV_CHANNELS := 16 4 1
COV_MODEL_NAMES += $(addprefix spad,$(SPAD_COV_CHANNELS))
$(foreach n,$(SPAD_COV_CHANNELS),$(eval COV_TOP_spad$(n) := blr_spad_tb_top))
$(foreach n,$(SPAD_COV_CHANNELS),$(eval COV_LIST_spad$(n) := $(SPAD_TB_F)))
$(foreach n,$(SPAD_COV_CHANNELS),$(eval COV_COVER_spad$(n) := $(wildcard $(COV_DIR)/blr_spad_cover_*.sv)))
$(foreach n,$(SPAD_COV_CHANNELS),$(eval PARAMS_spad$(n) := -GNUM_CHANNELS=$(n)))
COV_CLOCK_blr_spad_tb_top := i_clk

# Sources of the models, so that a change to one block's bench or cover points
# rebuilds only that block's models
COV_SOURCES := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f $(DV)/tb/* $(DV)/tb/verilator/* \
  $(DV)/unit/*/*.sv $(DV)/unit/*/tb.f $(COV_DIR)/blr_cover_*.sv)
SPAD_COV_SOURCES := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f $(DV)/tb/verilator/* $(SPAD_DV)/tb/* \
  $(COV_DIR)/blr_spad_cover_*.sv)
$(addprefix $(COV_MODELS)/,$(addsuffix /Vtop,$(filter-out spad%,$(COV_MODEL_NAMES)))): $(COV_SOURCES)
$(addprefix $(COV_MODELS)/spad,$(addsuffix /Vtop,$(SPAD_COV_CHANNELS))): $(SPAD_COV_SOURCES)

COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
COV_LIB_DIR = $(shell $(COCOTB_CONFIG) --lib-dir)
COV_MAIN = $(shell $(COCOTB_CONFIG) --share)/lib/verilator/verilator.cpp
COV_PYTHON = $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
COV_GPI_USERS = $(shell $(COCOTB_CONFIG) --libpython);$(shell $(COCOTB_CONFIG) --pygpi-entry-point)

# Build one model with line, branch and user coverage and assertions on.
# The model is named Vdut and wrapped as Vtop for the cocotb main.
$(COV_MODELS)/%/Vtop:
	@echo "coverage: building model $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(VERILATOR) --cc --exe --build --build-jobs $(COV_BUILD_JOBS) -Mdir $(@D) \
	  --top-module $(COV_TOP_$*) --prefix Vdut -o Vtop --vpi --timescale 1ns/1ps \
	  --assert --coverage-line --coverage-user \
	  -CFLAGS "-I$(DV)/tb/verilator -DBLR_TB_CLOCK=$(COV_CLOCK_$(COV_TOP_$*))" \
	  -LDFLAGS "-Wl,-rpath,$(COV_LIB_DIR) -L$(COV_LIB_DIR) -lcocotbvpi_verilator" \
	  $(DV)/tb/verilator/benches.vlt -F $(COV_LIST_$*) $(COV_COVER_$*) \
	  $(PARAMS_$*) $(COV_MAIN) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	@echo "coverage: model $* built"

# Run one group on a model: $(1) folder, $(2) model, $(3) top level,
# $(4) test module, $(5) python path, $(6) test filter. Every run starts from
# its own random initial state, seeded from the run name.
define cov_run
@echo "coverage: $(notdir $(1)) started"
@rm -rf $(1) && mkdir -p $(1)
@seed=$$(( $$(printf '%s' '$(notdir $(1))' | cksum | cut -d' ' -f1) % 1000000 + 1 )); \
  echo "coverage: model $(2), +verilator+rand+reset+2 +verilator+seed+$$seed" > $(1)/sim.log; \
  ( cd $(1) && export COCOTB_TEST_FILTER='$(6)' COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(3) \
    COCOTB_RESULTS_FILE=results.xml PYGPI_PYTHON_BIN=$(COV_PYTHON) GPI_USERS="$(COV_GPI_USERS)" \
    PYTHONPATH=$(5) && \
    $(COV_MODELS)/$(2)/Vtop +verilator+rand+reset+2 +verilator+seed+$$seed \
    +verilator+coverage+file+$(1)/coverage.dat ) >> $(1)/sim.log 2>&1 </dev/null; \
  echo $$? > $(1)/status.tmp
@mv $(1)/status.tmp $(1)/status
@echo "coverage: $(notdir $(1)) finished, status $$(cat $(1)/status)"
endef

$(COV_RUNS)/unit-%/status: $(COV_MODELS)/%/Vtop
	$(call cov_run,$(@D),$*,blr_$*_tb,test_$*,$(PY_PATH):$(DV)/unit/$*,.)

$(COV_RUNS)/fmt-%/status: $(COV_MODELS)/fmt/Vtop
	$(call cov_run,$(@D),fmt,blr_fmt_tb,test_fmt,$(PY_PATH):$(DV)/unit/fmt,test_fmt\.test_$*\b)

$(COV_RUNS)/full-%/status: $(COV_MODELS)/full/Vtop
	$(call cov_run,$(@D),full,blr_tb_top,test_top,$(PY_PATH),test_top\.test_$*$$)

$(COV_RUNS)/noecho-%/status: $(COV_MODELS)/noecho/Vtop
	$(call cov_run,$(@D),noecho,blr_tb_top,test_top,$(PY_PATH),test_top\.test_$*$$)

$(COV_RUNS)/norcorr-%/status: $(COV_MODELS)/norcorr/Vtop
	$(call cov_run,$(@D),norcorr,blr_tb_top,test_top,$(PY_PATH),test_top\.test_$*$$)

$(COV_RUNS)/perf-%/status: $(COV_MODELS)/full/Vtop
	$(call cov_run,$(@D),full,blr_tb_top,test_perf,$(PY_PATH),test_perf\.test_$*$$)

$(COV_RUNS)/corner-%/status: $(COV_MODELS)/full/Vtop
	$(call cov_run,$(@D),full,blr_tb_top,test_corner,$(PY_PATH),test_corner\.test_$*$$)

$(COV_RUNS)/cover-%/status: $(COV_MODELS)/full/Vtop
	$(call cov_run,$(@D),full,blr_tb_top,test_cover,$(PY_PATH),test_cover\.test_$*$$)

$(COV_RUNS)/sweep-%/status: $(COV_MODELS)/full/Vtop
	$(call cov_run,$(@D),full,blr_tb_top,test_sweep,$(PY_PATH),test_sweep\.test_$*$$)

$(COV_RUNS)/time-%/status: $(COV_MODELS)/full/Vtop
	$(call cov_run,$(@D),full,blr_tb_top,test_timebase,$(PY_PATH),test_timebase\.test_$*$$)

# SPAD runs of make coverage: the fewest and shortest that reach every SPAD cover
# point, on one, four and 16 channels. Every SPAD run can also be run by name
# under Verilator. A run uses the model of its own channel count unless one is
# given below. ring_wrap runs on one channel, which reaches its point sooner, and
# the counts without a model take one that holds every channel the test uses.
SPAD_COV_TESTS := long_runs ring_wrap widths every_shift ring_full reset_mid_burst bus_error \
  window_edges port_rows registers
SPAD_COV_CHANNELS_ring_wrap := 1
SPAD_COV_CHANNELS_max_shots := 1
SPAD_COV_CHANNELS_broken_plateau := 16
spad_cov_model = spad$(or $(SPAD_COV_CHANNELS_$(1)),$(call SPAD_CHANNELS,$(1)))

define spad_cov_rule
$(COV_RUNS)/spad-$(1)/status: $(COV_MODELS)/$(call spad_cov_model,$(1))/Vtop
	$$(call cov_run,$$(@D),$(call spad_cov_model,$(1)),blr_spad_tb_top,$(call spad_module,$(1)),$(SPAD_PY_PATH),$(call spad_module,$(1))\.test_$(1)$$$$)
endef

$(foreach test,$(patsubst spad-%,%,$(SPAD_RUN_NAMES)),$(eval $(call spad_cov_rule,$(test))))

# Let a run be named from the repository root as build/coverage/runs/NAME/status
build/coverage/runs/%/status:
	@$(MAKE) --no-print-directory $(COV_RUNS)/$*/status

# Every run of make test on the shipped builds of Bichir-LRP. The reduced layout
# build and the macro models are left out, because coverage is counted on the
# shipped RTL. Of the SPAD runs only those listed above run, because together
# they reach every SPAD cover point and the figures well above the target.
# The chirped ranging engine is not measured yet.
COV_RUN_DIRS = $(addprefix $(COV_RUNS)/,$(filter-out m10-% m10perf-% fmtm10-% fmtmacro-% spad-% chirp-%,$(RUN_NAMES)) \
  $(addprefix spad-,$(SPAD_COV_TESTS)))

.PHONY: coverage coverage-models coverage-runs coverage-report

# Every test of make test, then the test summary and the coverage report.
# Each run waits only for its own model, so the long runs start early.
coverage:
	@rm -rf $(COV_RUNS) $(COV)/report
	@$(MAKE) --no-print-directory coverage-runs
	@$(MAKE) --no-print-directory coverage-report

coverage-models: $(addprefix $(COV_MODELS)/,$(addsuffix /Vtop,$(COV_MODEL_NAMES)))

coverage-runs: $(addsuffix /status,$(COV_RUN_DIRS))

# The report fails on a failed test, a missing or unparsed file, a stale
# exclusion or a cover point never hit. A line or branch figure below the
# target is printed as a known issue and fails nothing.
coverage-report:
	@mkdir -p $(COV)/report
	@tests=0; $(CHECK_RESULTS) --known $(DV)/known_issues.txt $(COV_RUN_DIRS) || tests=1; \
	  report=0; $(PYTHON) $(COV_DIR)/report.py --exclusions $(COV_DIR)/exclusions.txt --rtl $(ROOT)/rtl \
	    --out $(COV)/report/summary.txt $(COV_RUN_DIRS) || report=$$?; \
	  $(VERILATOR_COVERAGE) --write $(COV)/report/merged.dat \
	    $(wildcard $(addsuffix /coverage.dat,$(COV_RUN_DIRS))) && \
	  $(VERILATOR_COVERAGE) --annotate $(COV)/report/annotated --annotate-min 1 \
	    $(COV)/report/merged.dat > /dev/null || report=1; \
	  if [ $$tests -ne 0 ]; then echo "coverage: a test failed under Verilator"; exit 1; fi; \
	  if [ $$report -eq 2 ]; then echo "coverage: target missed, a known issue"; \
	  elif [ $$report -ne 0 ]; then exit 1; fi
