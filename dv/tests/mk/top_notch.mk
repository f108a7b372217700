# CW interference at the top level: E5a tones through kg_fe, kg_corr and the
# C/N0 of kg_lock. top_notch checks one notch at the top level, top_cw
# compares its C/N0 with the clean run, and the sweep over tone cases and
# levels runs in make test-long.
TESTS += top_notch top_cw
LONG_TESTS += top_cw_sweep

CW_BUILD := $(TOP_BUILD)/cw
CW_SWEEP := cw_off cw_one cw_centre cw_drift cw_two cw_j10 cw_j15 cw_j20 cw_j30
CW_SHORT_MS := 9
CW_SWEEP_MS := 45

$(TOP_BUILD)/small/Vtb_top: dv/tb/top/top_tests_notch.svh

# Generate, run and check one scenario: $(1) scenario, $(2) folder, $(3) ms
define cw_run
	python3 dv/scripts/top_gen.py $(1) $(CW_BUILD)/$(2)/$(1) --ms $(3)
	$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +test=top_cw +dir=$(CW_BUILD)/$(2)/$(1) \
		> $(CW_BUILD)/$(2)/$(1)/run.log
	grep -q "^PASS top_cw" $(CW_BUILD)/$(2)/$(1)/run.log
	python3 dv/scripts/top_check.py $(1) $(CW_BUILD)/$(2)/$(1) | tee $(CW_BUILD)/$(2)/$(1)/check.log
	grep -q "^PASS top_check" $(CW_BUILD)/$(2)/$(1)/check.log
endef

# The 9 ms cw_one run serves top_notch and top_cw, which check the same run
# log and records, so it is simulated once. The suite runs both tests at the
# same time, so the run and each test's check hold a lock, and a run older
# than the build or the scripts is made again.
CW_ONE := $(CW_BUILD)/accept/cw_one
CW_ONE_DEPS := $(TOP_BUILD)/small/Vtb_top $(wildcard dv/scripts/*.py)

define cw_one_run
	mkdir -p $(CW_BUILD)/accept
	flock $(CW_ONE).lock sh -c '[ -f $(CW_ONE)/run.log ] && \
		[ -z "$$(find $(CW_ONE_DEPS) -newer $(CW_ONE)/run.log | head -n 1)" ] || { \
		python3 dv/scripts/top_gen.py cw_one $(CW_ONE) --ms $(CW_SHORT_MS) && \
		$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +test=top_cw +dir=$(CW_ONE) \
			> $(CW_ONE)/run.part; mv $(CW_ONE)/run.part $(CW_ONE)/run.log; }'
	grep -q "^PASS top_cw" $(CW_ONE)/run.log
	flock $(CW_ONE).lock python3 dv/scripts/top_check.py cw_one $(CW_ONE) \
		| tee $(CW_ONE)/check_$(1).log
	grep -q "^PASS top_check" $(CW_ONE)/check_$(1).log
endef

.PHONY: test-top_notch test-top_cw test-top_cw_sweep

test-top_notch: $(TOP_BUILD)/small/Vtb_top
	$(call cw_one_run,notch)

test-top_cw: $(TOP_BUILD)/small/Vtb_top
	$(call cw_run,cw_clean,accept,$(CW_SHORT_MS))
	$(call cw_one_run,cw)
	python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/accept/cw_clean $(CW_ONE)

# One target per scenario, so that make -j runs them side by side; every
# comparison is printed before the target fails
CW_SWEEP_RUNS := $(addprefix cw-sweep-,cw_clean $(CW_SWEEP))
.PHONY: $(CW_SWEEP_RUNS)

$(CW_SWEEP_RUNS): cw-sweep-%: $(TOP_BUILD)/small/Vtb_top
	$(call cw_run,$*,sweep,$(CW_SWEEP_MS))

test-top_cw_sweep: $(CW_SWEEP_RUNS)
	status=0; for s in $(CW_SWEEP); do \
		python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/sweep/cw_clean $(CW_BUILD)/sweep/$$s \
			|| status=1; \
	done; exit $$status

# CW runs with the AGC in the loop: the testbench's E5a ADC quantizes analog
# samples at kg_fe's gain word, so the design's AGC sets the operating point.
# top_cw_agc runs one and two tones at 40 dB, and the sweep runs the AGC
# target against the loss (and against the clean run's own C/N0) and the
# tone level at the default target.
LONG_TESTS += top_cw_agc top_cw_agc_sweep

CW_AGC_MS := 45
CW_AGC_TARGETS := 50 100 410 820
CW_AGC_LEVELS := j15 j17 j20 j30
CW_AGC_ACCEPT := cw_clean_agc cw_one_agc cw_two_agc
CW_AGC_SWEEP := $(foreach t,$(CW_AGC_TARGETS),cw_clean_agc_t$(t) cw_one_agc_t$(t)) \
	$(addprefix cw_,$(addsuffix _agc,$(CW_AGC_LEVELS)))
CW_AGC_RUNS := $(addprefix cw-agc-,$(CW_AGC_ACCEPT) $(CW_AGC_SWEEP))
.PHONY: test-top_cw_agc test-top_cw_agc_sweep $(CW_AGC_RUNS)

$(CW_AGC_RUNS): cw-agc-%: $(TOP_BUILD)/small/Vtb_top
	$(call cw_run,$*,agc,$(CW_AGC_MS))

test-top_cw_agc: $(addprefix cw-agc-,$(CW_AGC_ACCEPT))
	status=0; for s in cw_one_agc cw_two_agc; do \
		python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/agc/cw_clean_agc $(CW_BUILD)/agc/$$s \
			|| status=1; \
	done; exit $$status

test-top_cw_agc_sweep: $(addprefix cw-agc-,cw_clean_agc $(CW_AGC_SWEEP))
	status=0; for s in $(filter-out cw_clean_agc_t%,$(CW_AGC_SWEEP)); do \
		python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/agc/cw_clean_agc $(CW_BUILD)/agc/$$s \
			|| status=1; \
	done; for t in $(CW_AGC_TARGETS); do \
		python3 dv/scripts/cw_tones.py compare $(CW_BUILD)/agc/cw_clean_agc \
			$(CW_BUILD)/agc/cw_clean_agc_t$$t || status=1; \
	done; exit $$status
