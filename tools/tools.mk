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
  SIMPLE_RVT_SS_nldm_211120.lib.gz) $(SYNTH_LIB_DIR)/fakeregfile_64x64.lib
# The SPAD histogram processor keeps its banks in the one-port 2,048 x 39 RAM
SPAD_SYNTH_LIBS := $(filter-out %/fakeregfile_64x64.lib,$(SYNTH_LIBS)) \
  $(SYNTH_LIB_DIR)/fakeram7_2048x39.lib
# The chirped ranging engine keeps its banks and window table in the one-port RAM and its
# shorter FFT delays in the register files
CHIRP_SYNTH_LIBS := $(SYNTH_LIBS) $(SYNTH_LIB_DIR)/fakeregfile_32x46.lib \
  $(SYNTH_LIB_DIR)/fakeram7_2048x39.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(shell nproc)

# Synthesis with timing, cell and memory reports.
# $(1) top, $(2) file list, $(3) output folder, $(4) constraints,
# $(5) top parameters as NAME=VALUE, $(6) optional folder for the inner stages,
# $(7) optional libraries in place of SYNTH_LIBS
define synth
mkdir -p $(3) && \
$(SYNTH) $(ROOT)/tools/synth.tcl top=$(1) list=$(2) out=$(3) sdc=$(4) \
  $(addprefix lib=,$(or $(7),$(SYNTH_LIBS))) $(foreach p,$(SYNTH_DONT_USE),'dont_use=$(p)') \
  define=BLR_ASAP7_MACROS $(addprefix param=,$(5)) threads=$(SYNTH_THREADS) \
  $(if $(6),stages=$(6)) \
  > $(3)/synth.log 2>&1 || { tail -n 30 $(3)/synth.log; exit 1; }
endef

# Report of a synthesis run: slack, worst paths, cells, area, macros, latches
SYNTH_REPORT = $(PYTHON) $(ROOT)/tools/synth_report.py $(addprefix --lib ,$(SYNTH_LIBS))
SPAD_SYNTH_REPORT = $(PYTHON) $(ROOT)/tools/synth_report.py $(addprefix --lib ,$(SPAD_SYNTH_LIBS))
CHIRP_SYNTH_REPORT = $(PYTHON) $(ROOT)/tools/synth_report.py $(addprefix --lib ,$(CHIRP_SYNTH_LIBS))

# Layout under the OpenROAD flow with laypnr in place of openroad, from a
# netlist of gatesyn. One make call runs every stage, because the flow copies
# the netlist in again on each call.
# $(1) design config, $(2) work folder, $(3) netlist, $(4) cores, $(5) flow target
LAYOUT_EXE := $(shell command -v laypnr)
define layout
test -x "$(LAYOUT_EXE)" || { echo "layout: laypnr not found"; exit 1; } && \
mkdir -p $(2) && \
$(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) WORK_HOME=$(2) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$(LAYOUT_EXE) SYNTH_NETLIST_FILES=$(3) NUM_CORES=$(4) $(5) \
  > $(2)/flow.log 2>&1 || { tail -n 40 $(2)/flow.log; exit 1; }
endef

# Equivalence of a netlist to the RTL. eqcheck refuses symbolic links and
# inputs in its working folder, so the reference, the netlist and the hints of
# synthesis are copied one folder below it. Only exit status 0 passes.
# $(1) work folder, $(2) top, $(3) file list, $(4) netlist,
# $(5) top parameters as NAME=VALUE, $(6) folder of synthesis stages,
# $(7) optional libraries in place of SYNTH_LIBS
EQUIV = eqcheck
EQUIV_THREADS ?= 4
define equiv
rm -rf $(1) && mkdir -p $(1)/in && \
cp $(4) $(1)/in/net.v && cp -r $(6) $(1)/in/stages && \
$(SYNTH) ref --top $(2) $(addprefix --lib ,$(or $(7),$(SYNTH_LIBS))) -D BLR_ASAP7_MACROS \
  $(addprefix -G ,$(5)) -o $(1)/in/ref.v --findings $(1)/in/ref.found -F $(3) \
  > $(1)/ref.log 2>&1 || { tail -n 20 $(1)/ref.log; exit 1; } && \
sed -e 's|@TOP@|$(2)|' -e 's|@THREADS@|$(EQUIV_THREADS)|' \
  -e "s|@LIBS@|$(foreach lib,$(or $(7),$(SYNTH_LIBS)),'$(lib)',)|" -e 's|,\]|]|' \
  $(ROOT)/tools/eqcheck.yaml > $(1)/job.yaml && \
cd $(1) && { $(EQUIV) --config job.yaml > eqcheck.out 2>&1; status=$$?; \
  grep -h 'Verdict' eqcheck.out || tail -n 20 eqcheck.out; \
  echo "equivalence: eqcheck exit status $$status"; test $$status -eq 0; }
endef
