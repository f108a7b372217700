# Top-level event test on the small build: refused handover requests raise
# the handover-reject event. It needs no samples, so no case is generated.
TESTS += top_ho_reject

.PHONY: test-top_ho_reject
test-top_ho_reject: $(TOP_BUILD)/small/Vtb_top
	mkdir -p $(TOP_BUILD)/top_ho_reject
	$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +test=top_ho_reject +dir=$(TOP_BUILD)/top_ho_reject \
		+max_cycles=200000 | tee $(TOP_BUILD)/top_ho_reject/run.log
	grep -q "^PASS top_ho_reject" $(TOP_BUILD)/top_ho_reject/run.log
