# Dump-level closed-loop tracking tests (kg_coh, kg_disc, kg_lock, kg_loop
# around the C++ signal model)
TRK_BUILD := $(BUILD)/trk
TRK_RTL := rtl/pkg/kg_pkg.sv rtl/common/kg_ram_sp.sv \
	$(shell cat rtl/trk/kg_cohdisc.f rtl/trk/kg_trk.f | awk '!seen[$$0]++')
TRK_SRC := $(TRK_RTL) dv/tb/looplock/tb_lock_cov.sv dv/tb/trk/tb_trk.sv dv/tb/trk/trk_signal.cpp dv/tb/trk/trk_scint.cpp
# The test tasks inline into one coroutine of about 77,000 lines, which took
# most of the build at -O1. Small output files give it a file of its own,
# which verilated_tb.mk compiles at -O0, and the design's functions keep
# their usual size. The tests ran up to 11 % slower for it.
TRK_VL_FLAGS := $(VL_TEST_FLAGS) --output-split 100 --output-split-cfuncs 20000
# The shipped build's tests simulate for minutes in all. Its design code at
# -O2 ran three of them about 40 % faster than at -O1, for 40 CPU-s more build.
TRK_SHIPPED_FLAGS := $(TRK_VL_FLAGS) -MAKEFLAGS OPT_FAST=-O2

TESTS += trk_e5a_ti trk_e1_pullin trk_fade trk_coast_loss trk_jitter trk_restart trk_latency trk_e1_ti trk_acq_start \
	trk_jitter_e5a trk_load

.PHONY: trk-build-small trk-build-shipped test-trk_e5a_ti test-trk_e1_pullin test-trk_fade test-trk_coast_loss \
	test-trk_jitter test-trk_restart test-trk_latency test-trk_e1_ti test-trk_acq_start test-trk_jitter_e5a \
	test-trk_load

# Tests run in parallel share one build per size, so the build is locked
trk-build-small:
	mkdir -p $(TRK_BUILD)
	flock $(TRK_BUILD)/small.lock $(VERILATOR) $(TRK_VL_FLAGS) --Mdir $(TRK_BUILD)/small \
		--top-module tb_trk -Idv/tb/trk $(TRK_SRC) -o tb_trk

trk-build-shipped:
	mkdir -p $(TRK_BUILD)
	flock $(TRK_BUILD)/shipped.lock $(VERILATOR) $(TRK_SHIPPED_FLAGS) --Mdir $(TRK_BUILD)/shipped \
		--top-module tb_trk -GShipped=1 -Idv/tb/trk $(TRK_SRC) -o tb_trk

# $(1) build, $(2) test, $(3) plusargs
define trk_run
	$(TRK_BUILD)/$(1)/tb_trk $(VL_RUN_FLAGS) +test=$(2) +seed=$(SEED) $(3) > $(TRK_BUILD)/$(2).log 2>&1; \
		grep -v '^EPOCH' $(TRK_BUILD)/$(2).log
	grep -q '^TEST PASSED' $(TRK_BUILD)/$(2).log
endef

test-trk_e5a_ti: trk-build-small
	$(call trk_run,small,e5a_ti,+seconds=5)

test-trk_e1_pullin: trk-build-small
	$(call trk_run,small,e1_pullin,)

test-trk_fade: trk-build-small
	$(call trk_run,small,fade,)

test-trk_coast_loss: trk-build-small
	$(call trk_run,small,coast_loss,)

# E1 at 80 ms and 25 dB-Hz, the point of the short E1 set that misses the
# limit. The other four (20, 40, 60 and 100 ms) pass and are measured again
# in the sweep of every 2.5 dB on both bands, trk_jitter_full, outside CI.
# Without +ti_ms the testbench runs the whole short E1 set.
test-trk_jitter: trk-build-shipped
	$(call trk_run,shipped,jitter_sweep,+points=short +bands=2 +ti_ms=80)

test-trk_jitter_e5a: trk-build-shipped
	$(TRK_BUILD)/shipped/tb_trk $(VL_RUN_FLAGS) +test=jitter_sweep +seed=$(SEED) +points=short +bands=1 \
		> $(TRK_BUILD)/jitter_e5a.log 2>&1; grep -v '^EPOCH' $(TRK_BUILD)/jitter_e5a.log
	grep -q '^TEST PASSED' $(TRK_BUILD)/jitter_e5a.log

test-trk_restart: trk-build-small
	$(call trk_run,small,restart,)

test-trk_load: trk-build-small
	$(call trk_run,small,load,)

test-trk_latency: trk-build-shipped
	$(call trk_run,shipped,latency,+seconds=0.5)

# Mean carrier phase error of settled track windows, E1 at 48 dB-Hz climbing
# to 100 ms; the sweep runs both bands at three C/N0 and two targets
TESTS += trk_bias
LONG_TESTS += trk_bias_sweep
.PHONY: test-trk_bias test-trk_bias_sweep

test-trk_bias: trk-build-small
	$(call trk_run,small,bias,+seconds=6)

BIAS_POINTS := e1:48:2 e1:48:7 e1:40:2 e1:40:7 e1:35:7 e5a:48:2 e5a:48:7 e5a:35:7

test-trk_bias_sweep: trk-build-small
	failed=0; for point in $(BIAS_POINTS); do \
		set -- $$(echo $$point | tr ':' ' '); \
		$(TRK_BUILD)/small/tb_trk $(VL_RUN_FLAGS) +test=bias +seed=$(SEED) +seconds=12 +band=$$1 +cn0=$$2 \
			+ti_step=$$3 > $(TRK_BUILD)/bias_$$1_$$2_$$3.log 2>&1; \
		grep -h '^TRK' $(TRK_BUILD)/bias_$$1_$$2_$$3.log | grep -v 'climb\|test='; \
		grep -q '^TEST PASSED' $(TRK_BUILD)/bias_$$1_$$2_$$3.log || failed=1; \
	done; test $$failed = 0

# Integrity: model correlation shape, side peak start, slips, sync verdict and
# scintillation (short runs here, the full sets in test-long)
TESTS += trk_boc_shape trk_side_peak trk_slip trk_sync_gap trk_scint trk_verdict
LONG_TESTS += trk_slip_rate trk_scint_full trk_slip_detect trk_fade_seeds

.PHONY: test-trk_boc_shape test-trk_side_peak test-trk_slip test-trk_sync_gap test-trk_scint test-trk_verdict \
	test-trk_slip_rate test-trk_scint_full test-trk_slip_detect test-trk_fade_seeds

test-trk_boc_shape: trk-build-small
	$(call trk_run,small,boc_shape,)

test-trk_side_peak: trk-build-small
	$(call trk_run,small,side_peak,)

test-trk_slip: trk-build-small
	$(call trk_run,small,slip,+seconds=1.5)

test-trk_sync_gap: trk-build-small
	$(call trk_run,small,sync_gap,)

test-trk_scint: trk-build-small
	$(call trk_run,small,scint,+seconds=3 +scenario=severe)

test-trk_verdict: trk-build-small
	$(call trk_run,small,verdict,+seconds=4)

# Signal removed for good: E1 at 4 ms and E5a at 1 ms from 48 dB-Hz with a
# 20 ms coast limit, both bands at 20 ms from 35 dB-Hz with 200 ms, eight
# noise seeds each
TESTS += trk_loss
.PHONY: test-trk_loss

test-trk_loss: trk-build-small
	$(call trk_run,small,loss,+runs=8)

# Verdict availability on clean signals: the first valid snapshot after sync
# at 40 to 48 dB-Hz, and the valid share in settled track on every T_I of both
# bands at 35 to 48 dB-Hz (judged) and at 25 and 30 dB-Hz (printed)
TESTS += trk_verdict_first trk_verdict_settled
.PHONY: test-trk_verdict_first test-trk_verdict_settled

test-trk_verdict_first: trk-build-small
	$(call trk_run,small,verdict_first,+seconds=1.5)

test-trk_verdict_settled: trk-build-shipped
	$(TRK_BUILD)/shipped/tb_trk $(VL_RUN_FLAGS) +test=verdict_settled +seed=$(SEED) +seconds=4 +points=info \
		> $(TRK_BUILD)/verdict_settled_info.log 2>&1; grep '^TRK' $(TRK_BUILD)/verdict_settled_info.log
	grep -q '^TEST PASSED' $(TRK_BUILD)/verdict_settled_info.log
	$(call trk_run,shipped,verdict_settled,+seconds=4 +points=judged)

test-trk_slip_rate: trk-build-shipped
	$(call trk_run,shipped,slip_rate,+seconds=25)

# Slip detection against the slip's duration, 16 events a point
test-trk_slip_detect: trk-build-shipped
	$(call trk_run,shipped,slip_detect,+runs=16)

# Three fades on each of 64 channels: 12 a band and T_I step
test-trk_fade_seeds: trk-build-shipped
	$(call trk_run,shipped,fade_seeds,)

test-trk_scint_full: trk-build-shipped
	$(call trk_run,shipped,scint,+seconds=3)

# Three noise seeds run as channels of one simulation
test-trk_e1_ti: trk-build-shipped
	$(call trk_run,shipped,e1_ti,+seconds=5 +runs=3)

test-trk_acq_start: trk-build-shipped
	$(call trk_run,shipped,acq_start,+runs=3)

LONG_TESTS += trk_jitter_full
.PHONY: test-trk_jitter_full

# Both bands every 2.5 dB at every T_I, in two simulations at once
test-trk_jitter_full: trk-build-shipped
	$(TRK_BUILD)/shipped/tb_trk $(VL_RUN_FLAGS) +test=jitter_sweep +seed=$(SEED) +points=full +bands=1 \
		> $(TRK_BUILD)/jitter_full_e5a.log 2>&1 & \
	$(TRK_BUILD)/shipped/tb_trk $(VL_RUN_FLAGS) +test=jitter_sweep +seed=$(SEED) +points=full +bands=2 \
		> $(TRK_BUILD)/jitter_full_e1.log 2>&1; wait
	grep -h '^TRK' $(TRK_BUILD)/jitter_full_e1.log $(TRK_BUILD)/jitter_full_e5a.log
	grep -q '^TEST PASSED' $(TRK_BUILD)/jitter_full_e1.log
	grep -q '^TEST PASSED' $(TRK_BUILD)/jitter_full_e5a.log

# Monte Carlo of the ATAN2 discriminator and of the code discriminator, then
# the budget of every point of the last full sweep (ATAN2 with the prompt at
# the point's code error)
.PHONY: trk-jitter-budget
trk-jitter-budget:
	python3 dv/scripts/jitter_budget.py
	python3 dv/scripts/jitter_budget.py --dll
	for log in $(TRK_BUILD)/jitter_full_e1.log $(TRK_BUILD)/jitter_full_e5a.log; do \
		test -f $$log && python3 dv/scripts/jitter_budget.py $$log; done; true

# E5a pull-in as after a handover: carrier within 1 Hz, phase 47 to 60 degrees
# from the nearer lock point, 45 and 48 dB-Hz, eight noise seeds
TESTS += trk_e5a_handover
.PHONY: test-trk_e5a_handover

test-trk_e5a_handover: trk-build-shipped
	$(call trk_run,shipped,e5a_handover,+runs=8)

# E5a channels started from the host 41.7 Hz and a quarter chip off (64
# channels), and E5a channels held 10 Hz off through secondary sync
TESTS += trk_e5a_host_start trk_sync_limit
.PHONY: test-trk_e5a_host_start test-trk_sync_limit

test-trk_e5a_host_start: trk-build-shipped
	$(call trk_run,shipped,e5a_host_start,+seconds=1.5)

test-trk_sync_limit: trk-build-small
	$(call trk_run,small,sync_limit,)

# Multipath correlators: tap set changes (findings 16, 17 and 22) in CI; the
# error envelope, code jitter, verdict and availability in the multipath set
# outside it, each against dv/model/kg_multipath.py through the cases file
TESTS += trk_mp_switch
LONG_TESTS += trk_mp_envelope trk_mp_jitter trk_mp_integrity trk_mp_avail
.PHONY: test-trk_mp_switch test-trk_mp_envelope test-trk_mp_jitter test-trk_mp_integrity test-trk_mp_avail \
	trk-mp-cases

TRK_MP_CASES := dv/tests/cases/trk_multipath.txt

trk-mp-cases:
	python3 dv/model/kg_multipath.py --check $(TRK_MP_CASES)

test-trk_mp_switch: trk-build-small
	$(call trk_run,small,mp_switch,)

# 206 cases in four simulations of up to 64 channels, two at a time
test-trk_mp_envelope: trk-build-shipped trk-mp-cases
	for pair in "0 1" "2 3"; do \
		for part in $$pair; do \
			$(TRK_BUILD)/shipped/tb_trk $(VL_RUN_FLAGS) +test=mp_envelope +seed=$(SEED) +part=$$part \
				> $(TRK_BUILD)/mp_envelope_$$part.log 2>&1 & \
		done; wait; \
	done
	grep -h '^TRK envelope\|^ERROR' $(TRK_BUILD)/mp_envelope_[0-3].log
	for part in 0 1 2 3; do grep -q '^TEST PASSED' $(TRK_BUILD)/mp_envelope_$$part.log || exit 1; done

test-trk_mp_jitter: trk-build-shipped
	$(call trk_run,shipped,mp_jitter,+seconds=13)

test-trk_mp_integrity: trk-build-shipped
	$(call trk_run,shipped,mp_integrity,)

test-trk_mp_avail: trk-build-shipped
	$(call trk_run,shipped,mp_avail,+seconds=4)
