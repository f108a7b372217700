# CW interference at the top level: E5a tones through kg_fe, kg_corr and the
# C/N0 of kg_lock. top_notch checks the notch at the top level and top_cw
# compares the C/N0 with the clean run; the sweep runs in make test-long.
TESTS += top_notch top_cw
LONG_TESTS += top_cw_sweep

CW_BUILD := $(TOP_BUILD)/cw
CW_SWEEP := cw_off cw_one cw_centre cw_drift cw_two cw_j10 cw_j15 cw_j20 cw_j25 cw_j30 cw_j35

$(TOP_BUILD)/small/Vtb_top: dv/tb/top/top_tests_notch.svh

# Generate, run and check one scenario: $(1) scenario, $(2) extra top_gen options
define cw_run
	python3 dv/scripts/top_gen.py $(1) $(CW_BUILD)/$(1) $(2)
	$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +test=top_cw +dir=$(CW_BUILD)/$(1) \
		| tee $(CW_BUILD)/$(1)/run.log
	grep -q "^PASS top_cw" $(CW_BUILD)/$(1)/run.log
	python3 dv/scripts/top_check.py $(1) $(CW_BUILD)/$(1) | tee $(CW_BUILD)/$(1)/check.log
	grep -q "^PASS top_check" $(CW_BUILD)/$(1)/check.log
endef

.PHONY: test-top_notch test-top_cw test-top_cw_sweep

test-top_notch: $(TOP_BUILD)/small/Vtb_top
	$(call cw_run,cw_one,--ms 30)

test-top_cw: $(TOP_BUILD)/small/Vtb_top
	$(call cw_run,cw_clean,--ms 60)
	$(call cw_run,cw_one,--ms 60)
	python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/cw_clean $(CW_BUILD)/cw_one

# Every case against one long clean run; all comparisons are printed before
# the target fails
test-top_cw_sweep: $(TOP_BUILD)/small/Vtb_top
	$(call cw_run,cw_clean,--ms 200)
	$(foreach s,$(CW_SWEEP),$(call cw_run,$(s),--ms 200)
	)
	status=0; for s in $(CW_SWEEP); do \
		python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/cw_clean $(CW_BUILD)/$$s || status=1; \
	done; exit $$status
