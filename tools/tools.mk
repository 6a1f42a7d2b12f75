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
$(SYNTH_LINT) --top $(1) --rules chip --no-latches -f $(2) $(3)
endef
