# Tool commands, included by the top Makefile

PYTHON ?= python3
SIM_PYTHON := $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
COCOTB_VPI = $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_GPI_USERS = $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)

SIM = poppy sim
SYNTH = gatesyn
SYNTH_LINT = gatesyn lint

# Run cocotb tests on the simulator.
# $(1) build dir, $(2) top level, $(3) test modules, $(4) file list,
# $(5) python path, $(6) extra simulator arguments
define sim_cocotb
mkdir -p $(1) && cd $(1) && rm -f results.xml && \
COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) COCOTB_RESULTS_FILE=results.xml \
PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(COCOTB_GPI_USERS)" PYTHONPATH=$(5) \
$(SIM) -F $(4) --top $(2) --timescale 1ns/1ps -vpi $(COCOTB_VPI) $(6)
endef

# Synthesis lint: no latch, no loop, no undriven or multiply driven net.
# $(1) top, $(2) file list, $(3) extra arguments
define synth_lint
$(SYNTH_LINT) --top $(1) --rules chip --no-latches -F $(2) $(3)
endef

# Slow-corner libraries of the ASAP7 platform, with the register-file macro
# last because its Liberty file is in other time units
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz) $(SYNTH_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(shell nproc)

# Synthesis with timing, cell and memory reports.
# $(1) top, $(2) file list, $(3) output folder, $(4) constraints,
# $(5) top parameters as NAME=VALUE
define synth
mkdir -p $(3) && \
$(SYNTH) $(ROOT)/tools/synth.tcl top=$(1) list=$(2) out=$(3) sdc=$(4) \
  $(addprefix lib=,$(SYNTH_LIBS)) $(foreach p,$(SYNTH_DONT_USE),'dont_use=$(p)') \
  define=BLR_ASAP7_MACROS $(addprefix param=,$(5)) threads=$(SYNTH_THREADS) \
  > $(3)/synth.log 2>&1 || { tail -n 30 $(3)/synth.log; exit 1; }
endef

# Report of a synthesis run: slack, worst paths, cells, area, macros, latches
SYNTH_REPORT = $(PYTHON) $(ROOT)/tools/synth_report.py $(addprefix --lib ,$(SYNTH_LIBS))
