# Correlator engine array against the Python model
ENGINE_DIR := $(BUILD)/dvdata
ENGINE_BIN := $(ENGINE_DIR)/obj/Vengine_tb
ENGINE_CASES := engine_random engine_cmd_mix engine_taps_wrap engine_cmd_epoch engine_all_dump engine_blank \
	engine_restart engine_reset engine_host_burst engine_late engine_fast_code \
	engine_hold_valid engine_resume_midtick engine_doppler_zero engine_cmd_meet
# Multipath taps and code fields. engine_tapset_meet runs in CI, the rest with test-long.
ENGINE_MP_CASES := engine_tapset_meet
ENGINE_MP_LONG_CASES := engine_tap_limit engine_nine_taps engine_tapset_slew engine_code_commit
# Chip and secondary indices beyond the code, and loads that wait for their preparation past
# their apply tick
ENGINE_EDGE_CASES := engine_chip_beyond engine_sec_beyond engine_late_prep engine_edge_random \
	engine_wrap_hold engine_wrap_still

TESTS += engine_model $(ENGINE_CASES) $(ENGINE_MP_CASES) $(ENGINE_EDGE_CASES)
LONG_TESTS += $(ENGINE_MP_LONG_CASES)

ENGINE_ALL_CASES := $(ENGINE_CASES) $(ENGINE_MP_CASES) $(ENGINE_MP_LONG_CASES) $(ENGINE_EDGE_CASES)

.PHONY: test-engine_model engine_build $(addprefix test-,$(ENGINE_ALL_CASES))

test-engine_model:
	python3 dv/scripts/model_selfcheck.py all

# Assertion failures are counted rather than stopping the run, and the checker fails on them.

# One build shared by every case. The lock keeps parallel suite jobs from building at once.
engine_build:
	mkdir -p $(ENGINE_DIR)
	flock $(ENGINE_DIR)/.build.lock $(VERILATOR) $(VL_TEST_FLAGS) --top-module engine_tb \
		rtl/pkg/kg_pkg.sv -f rtl/common/kg_common.f -f rtl/code/kg_code.f -f rtl/corr/kg_corr.f \
		dv/tb/engine/engine_tb.sv --Mdir $(ENGINE_DIR)/obj

$(addprefix test-,$(ENGINE_ALL_CASES)): test-%: engine_build
	python3 dv/scripts/engine_run.py gen $* --seed $(SEED) --dir $(ENGINE_DIR)/$*
	timeout 600 $(ENGINE_BIN) $(VL_RUN_FLAGS) +verilator+error+limit+1000 +case=$(ENGINE_DIR)/$* > $(ENGINE_DIR)/$*/sim.log 2>&1 \
		|| (tail -n 20 $(ENGINE_DIR)/$*/sim.log; exit 1)
	python3 dv/scripts/engine_run.py check $* --seed $(SEED) --dir $(ENGINE_DIR)/$*
