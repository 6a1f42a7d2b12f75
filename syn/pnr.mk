# Layout and netlist sign-off, included by the top Makefile

PNR_CONFIG := $(ROOT)/syn/config.mk
PNR_DIR := $(BUILD)/pnr
PNR_SYNTH := $(PNR_DIR)/synth
PNR_FLOW := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_FLOW)/results/asap7/blr/base
PNR_CORES ?= 4
PNR_THREADS ?= 4

# Top parameters of the layout build, taken from the layout config
PNR_PARAMS := $(shell sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' $(PNR_CONFIG) | xargs -n 2 printf '%s=%s ')

# Print how long a step took: $(1) step, $(2) start time in seconds
define pnr_took
echo "pnr: $(1) took $$(( $$(date +%s) - $(2) )) s"
endef

.PHONY: pnr pnr-blr pnr-synth pnr-layout pnr-report pnr-equiv

# Lay out both blocks, the second even when the first fails
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-blr || status=1; \
	$(MAKE) --no-print-directory pnr-spad || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi; echo "pnr: both blocks signed off"

# A layout that the flow gives up on still has its figures reported and its
# netlist checked, and the target fails at the end.
pnr-blr:
	@$(MAKE) --no-print-directory pnr-synth
	@status=0; \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: blr_top FAILED"; exit 1; fi; echo "pnr: blr_top signed off"

# Synthesize the layout build, keeping the inner stages for the equivalence check
pnr-synth: SYNTH_THREADS = $(PNR_THREADS)
pnr-synth:
	@echo "pnr: synthesis of blr_top with $(PNR_PARAMS)"
	@rm -rf $(PNR_SYNTH) && start=$$(date +%s) && \
	$(call synth,blr_top,$(RTL_F),$(PNR_SYNTH),$(SYNTH_SDC),$(PNR_PARAMS),$(PNR_SYNTH)/stages) && \
	$(call pnr_took,synthesis,$$start)

# Place and route from the synthesized netlist
pnr-layout:
	@echo "pnr: layout on $(PNR_CORES) cores, log in $(PNR_FLOW)/flow.log"
	@test -f $(PNR_SYNTH)/blr_top.v || { echo "pnr: no synthesized netlist, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_FLOW) && start=$$(date +%s) && \
	$(call layout,$(PNR_CONFIG),$(PNR_FLOW),$(PNR_SYNTH)/blr_top.v,$(PNR_CORES),finish) && \
	$(call pnr_took,layout,$$start)

# Print the layout figures and fail on any missing or failing one
pnr-report:
	@$(PYTHON) $(ROOT)/syn/pnr_report.py $(PNR_FLOW)

# SPAD histogram processor at reduced size, from its own config and SDC
SPAD_PNR_CONFIG := $(ROOT)/syn/spad_config.mk
SPAD_PNR_SDC := $(ROOT)/syn/blr_spad_top.sdc
SPAD_PNR_DIR := $(BUILD)/pnr_spad
SPAD_PNR_SYNTH := $(SPAD_PNR_DIR)/synth
SPAD_PNR_FLOW := $(SPAD_PNR_DIR)/flow
SPAD_PNR_RESULTS := $(SPAD_PNR_FLOW)/results/asap7/blr_spad/base
SPAD_PNR_PARAMS := $(shell sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' $(SPAD_PNR_CONFIG) | xargs -n 2 printf '%s=%s ')

# Two bank sets of one RAM per channel and one for the exposure
SPAD_PNR_CHANNELS := $(patsubst NUM_CHANNELS=%,%,$(filter NUM_CHANNELS=%,$(SPAD_PNR_PARAMS)))
SPAD_PNR_MACROS := $(shell echo $$(( 2 * ($(SPAD_PNR_CHANNELS) + 1) )))

.PHONY: pnr-spad pnr-spad-synth pnr-spad-layout pnr-spad-report pnr-spad-equiv

pnr-spad:
	@$(MAKE) --no-print-directory pnr-spad-synth
	@status=0; \
	$(MAKE) --no-print-directory pnr-spad-layout || status=1; \
	$(MAKE) --no-print-directory pnr-spad-report || status=1; \
	$(MAKE) --no-print-directory pnr-spad-equiv || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: blr_spad_top FAILED"; exit 1; fi; echo "pnr: blr_spad_top signed off"

pnr-spad-synth: SYNTH_THREADS = $(PNR_THREADS)
pnr-spad-synth:
	@echo "pnr: synthesis of blr_spad_top with $(SPAD_PNR_PARAMS)"
	@rm -rf $(SPAD_PNR_SYNTH) && start=$$(date +%s) && \
	$(call synth,blr_spad_top,$(SPAD_RTL_F),$(SPAD_PNR_SYNTH),$(SPAD_PNR_SDC),$(SPAD_PNR_PARAMS),$(SPAD_PNR_SYNTH)/stages,$(SPAD_SYNTH_LIBS)) && \
	$(SPAD_SYNTH_REPORT) --macro fakeram7_2048x39=$(SPAD_PNR_MACROS) $(SPAD_PNR_SYNTH) && \
	$(call pnr_took,synthesis,$$start)

pnr-spad-layout:
	@echo "pnr: layout of blr_spad_top on $(PNR_CORES) cores, log in $(SPAD_PNR_FLOW)/flow.log"
	@test -f $(SPAD_PNR_SYNTH)/blr_spad_top.v || { echo "pnr: no synthesized netlist, run make pnr-spad-synth"; exit 1; }
	@rm -rf $(SPAD_PNR_FLOW) && start=$$(date +%s) && \
	$(call layout,$(SPAD_PNR_CONFIG),$(SPAD_PNR_FLOW),$(SPAD_PNR_SYNTH)/blr_spad_top.v,$(PNR_CORES),finish) && \
	$(call pnr_took,layout,$$start)

pnr-spad-report:
	@$(PYTHON) $(ROOT)/syn/pnr_report.py --design blr_spad --macros $(SPAD_PNR_MACROS) $(SPAD_PNR_FLOW)

pnr-spad-equiv:
	@echo "pnr: equivalence of the routed blr_spad_top netlist to the RTL"
	@test -f $(SPAD_PNR_RESULTS)/5_2_route.v || { echo "pnr: no routed netlist, run make pnr-spad-layout"; exit 1; }
	@test -d $(SPAD_PNR_SYNTH)/stages || { echo "pnr: no synthesis stages, run make pnr-spad-synth"; exit 1; }
	@start=$$(date +%s) && \
	$(call equiv,$(SPAD_PNR_DIR)/equiv,blr_spad_top,$(SPAD_RTL_F),$(SPAD_PNR_RESULTS)/5_2_route.v,$(SPAD_PNR_PARAMS),$(SPAD_PNR_SYNTH)/stages,$(SPAD_SYNTH_LIBS)) && \
	$(call pnr_took,equivalence,$$start)

# Netlist tests: the full block synthesized and run on the simulator from
# unknown state. The reset check uses the platform's cell models. The top-level
# test swaps the kit's flip-flop models for the project's own, which run about
# forty times faster.
GATE_DIR := $(BUILD)/gate
GATE_SYNTH := $(GATE_DIR)/synth
GATE_RUNS := $(GATE_DIR)/runs
GATE_F := $(GATE_DIR)/gate.f
GATE_FAST_F := $(GATE_DIR)/gate_fast.f
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_FAST_CELLS = $(filter-out %SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(DV)/gate/asap7_dff.sv
GATE_SIM_ARGS := -nospecify
GATE_RUN_NAMES := gate-reset gate-single_echo

.PHONY: gate-test gate-test-blr gate-synth gate-summary

# Test both netlists, the second even when the first fails
gate-test:
	@status=0; \
	$(MAKE) --no-print-directory gate-test-blr || status=1; \
	$(MAKE) --no-print-directory gate-test-spad || status=1; \
	if [ $$status -ne 0 ]; then echo "gate: FAILED"; exit 1; fi; echo "gate: both netlists passed"

gate-test-blr:
	@start=$$(date +%s) && $(MAKE) --no-print-directory gate-synth && \
	$(call pnr_took,netlist synthesis,$$start)
	@rm -rf $(GATE_RUNS) && start=$$(date +%s) && \
	$(MAKE) --no-print-directory $(addprefix $(GATE_RUNS)/,$(addsuffix /status,$(GATE_RUN_NAMES))) && \
	$(call pnr_took,netlist tests,$$start)
	@$(MAKE) --no-print-directory gate-summary

# Synthesize the full block and list the netlist with its cell models
gate-synth: SYNTH_THREADS = $(PNR_THREADS)
gate-synth:
	@echo "gate: synthesis of blr_top, full size"
	@rm -rf $(GATE_SYNTH)
	@$(call synth,blr_top,$(RTL_F),$(GATE_SYNTH),$(SYNTH_SDC),)
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -f $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v || { echo "gate: no flip-flop models"; exit 1; }
	@printf '%s\n' $(addprefix -v ,$(GATE_CELLS)) $(GATE_SYNTH)/blr_top.v \
	  -F $(ROOT)/rtl/asap7/models.f $(DV)/gate/blr_tb_gate.sv > $(GATE_F)
	@printf '%s\n' $(addprefix -v ,$(GATE_FAST_CELLS)) $(GATE_SYNTH)/blr_top.v \
	  -F $(ROOT)/rtl/asap7/models.f $(DV)/gate/blr_tb_gate.sv > $(GATE_FAST_F)

gate-summary:
	@$(CHECK_RESULTS) $(addprefix $(GATE_RUNS)/,$(GATE_RUN_NAMES))

$(GATE_RUNS)/gate-reset/status:
	$(call run_group,$(GATE_RUNS)/gate-reset,blr_tb_gate,test_gate_reset,$(GATE_F),$(PY_PATH):$(DV)/gate,.,$(GATE_SIM_ARGS))

$(GATE_RUNS)/gate-single_echo/status:
	$(call run_group,$(GATE_RUNS)/gate-single_echo,blr_tb_gate,test_top,$(GATE_FAST_F),$(PY_PATH),test_top\.test_single_echo$$,$(GATE_SIM_ARGS))

# SPAD histogram processor netlist tests, at full size on the RAM models: the
# reset check with the kit's cell models, and the top-level tests test_basic
# and test_bins_before_gate with the project's own flip-flop models. test_basic
# places a target ahead of the background window on every channel and checks
# each channel's first echo, and test_bins_before_gate checks the bins below
# the lowest gate.
SPAD_GATE_DIR := $(BUILD)/gate_spad
SPAD_GATE_SYNTH := $(SPAD_GATE_DIR)/synth
SPAD_GATE_RUNS := $(SPAD_GATE_DIR)/runs
SPAD_GATE_F := $(SPAD_GATE_DIR)/gate.f
SPAD_GATE_FAST_F := $(SPAD_GATE_DIR)/gate_fast.f
SPAD_GATE_RUN_NAMES := gate-spad-reset gate-spad-basic gate-spad-bins_before_gate

.PHONY: gate-test-spad gate-spad-synth gate-spad-summary

gate-test-spad:
	@start=$$(date +%s) && $(MAKE) --no-print-directory gate-spad-synth && \
	$(call pnr_took,SPAD netlist synthesis,$$start)
	@rm -rf $(SPAD_GATE_RUNS) && start=$$(date +%s) && \
	$(MAKE) --no-print-directory $(addprefix $(SPAD_GATE_RUNS)/,$(addsuffix /status,$(SPAD_GATE_RUN_NAMES))) && \
	$(call pnr_took,SPAD netlist tests,$$start)
	@$(MAKE) --no-print-directory gate-spad-summary

gate-spad-synth: SYNTH_THREADS = $(PNR_THREADS)
gate-spad-synth:
	@echo "gate: synthesis of blr_spad_top, 16 channels"
	@rm -rf $(SPAD_GATE_SYNTH)
	@$(call synth,blr_spad_top,$(SPAD_RTL_F),$(SPAD_GATE_SYNTH),$(SPAD_PNR_SDC),NUM_CHANNELS=16,,$(SPAD_SYNTH_LIBS))
	@$(SPAD_SYNTH_REPORT) --paths 1 --macro fakeram7_2048x39=34 $(SPAD_GATE_SYNTH)
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -f $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v || { echo "gate: no flip-flop models"; exit 1; }
	@printf '%s\n' $(addprefix -v ,$(GATE_CELLS)) $(SPAD_GATE_SYNTH)/blr_spad_top.v \
	  -F $(ROOT)/rtl/asap7/models.f $(DV)/gate/blr_spad_tb_gate.sv > $(SPAD_GATE_F)
	@printf '%s\n' $(addprefix -v ,$(GATE_FAST_CELLS)) $(SPAD_GATE_SYNTH)/blr_spad_top.v \
	  -F $(ROOT)/rtl/asap7/models.f $(DV)/gate/blr_spad_tb_gate.sv > $(SPAD_GATE_FAST_F)

gate-spad-summary:
	@$(CHECK_RESULTS) $(addprefix $(SPAD_GATE_RUNS)/,$(SPAD_GATE_RUN_NAMES))

$(SPAD_GATE_RUNS)/gate-spad-reset/status:
	$(call run_group,$(SPAD_GATE_RUNS)/gate-spad-reset,blr_spad_tb_gate,test_gate_spad_reset,$(SPAD_GATE_F),$(PY_PATH):$(DV)/gate,.,$(GATE_SIM_ARGS))

$(SPAD_GATE_RUNS)/gate-spad-basic/status:
	$(call run_group,$(SPAD_GATE_RUNS)/gate-spad-basic,blr_spad_tb_gate,test_spad_top,$(SPAD_GATE_FAST_F),$(SPAD_PY_PATH),test_spad_top\.test_basic$$,$(GATE_SIM_ARGS))

$(SPAD_GATE_RUNS)/gate-spad-bins_before_gate/status:
	$(call run_group,$(SPAD_GATE_RUNS)/gate-spad-bins_before_gate,blr_spad_tb_gate,test_spad_top,$(SPAD_GATE_FAST_F),$(SPAD_PY_PATH),test_spad_top\.test_bins_before_gate$$,$(GATE_SIM_ARGS))

# Prove the routed netlist equal to the RTL of the layout build
pnr-equiv:
	@echo "pnr: equivalence of the routed netlist to the RTL"
	@test -f $(PNR_RESULTS)/5_2_route.v || { echo "pnr: no routed netlist, run make pnr-layout"; exit 1; }
	@test -d $(PNR_SYNTH)/stages || { echo "pnr: no synthesis stages, run make pnr-synth"; exit 1; }
	@start=$$(date +%s) && \
	$(call equiv,$(PNR_DIR)/equiv,blr_top,$(RTL_F),$(PNR_RESULTS)/5_2_route.v,$(PNR_PARAMS),$(PNR_SYNTH)/stages) && \
	$(call pnr_took,equivalence,$$start)
