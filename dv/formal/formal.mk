# Formal proofs, included by the top Makefile
#
# One SymbiYosys run per .sby file, side by side under make -j. Each run
# leaves its folder and log in build/formal. Only PASS passes: a failed,
# undecided or timed-out proof, or a missing tool, fails the target.

SBY ?= sby
FORMAL_DIR := $(ROOT)/dv/formal
FORMAL_RUNS := $(BUILD)/formal
# List the longest proofs first, so that they start first
FORMAL_PROOFS := spad_dma_records dma_pack_queue spad_dma spad_dma_page spad_dma_ring dma_bounded spad_dma_entry spad_ingest \
  spad_hist dma dma_pack accum spad_sched fmt fifo dma_wdata

.PHONY: formal formal-check

formal: $(addprefix $(FORMAL_RUNS)/,$(addsuffix /status,$(FORMAL_PROOFS)))
	@echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed"

formal-check:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) is missing"; exit 1; }
	@command -v yosys >/dev/null || { echo "formal: yosys is missing"; exit 1; }

$(FORMAL_RUNS)/%/status: formal-check
	@echo "formal: $* started"
	@mkdir -p $(FORMAL_RUNS)
	@cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_RUNS)/$* blr_$*.sby > $(FORMAL_RUNS)/$*.log 2>&1 \
	  || { grep -E "failed|error|ERROR|timeout|UNKNOWN" $(FORMAL_RUNS)/$*.log | tail -n 20; \
	       echo "formal: $* FAILED, see $(FORMAL_RUNS)/$*.log"; exit 1; }
	@grep -q "^PASS" $@ || { echo "formal: $* did not pass"; exit 1; }
	@echo "formal: $* passed, $$(grep -o 'Elapsed clock time.*' $(FORMAL_RUNS)/$*.log | tail -n 1)"
