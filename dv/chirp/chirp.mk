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
