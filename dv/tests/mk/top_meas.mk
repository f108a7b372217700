# Top-level register and epoch grid tests on the small build. An assertion of
# the design only counts as an error in these runs, so that every case runs,
# and fails the test through the log.

# Reserved register bits, the parameter words' fields and the acquisition
# result words with no result held (4 ms of noise, one aided search)
TESTS += top_reg_reserved
# PPS alignment and GRID_EN restarts a few ticks after an epoch's request
# (about 44 ms of signal)
TESTS += top_pps_offset
# Snapshots between a sync slew's ordering window and its apply tick (about
# 135 ms of signal, the longest of the three)
TESTS += top_sync_snap

.PHONY: test-top_reg_reserved test-top_pps_offset test-top_sync_snap

test-top_reg_reserved: $(TOP_BUILD)/small/Vtb_top
	python3 dv/scripts/top_gen.py reg_reserved $(TOP_BUILD)/top_reg_reserved
	$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +verilator+error+limit+100 +test=top_reg_reserved \
		+dir=$(TOP_BUILD)/top_reg_reserved +max_cycles=600000 | tee $(TOP_BUILD)/top_reg_reserved/run.log
	grep -q "^PASS top_reg_reserved" $(TOP_BUILD)/top_reg_reserved/run.log
	! grep -q "%Error" $(TOP_BUILD)/top_reg_reserved/run.log

test-top_pps_offset: $(TOP_BUILD)/small/Vtb_top
	python3 dv/scripts/top_gen.py pps_offset $(TOP_BUILD)/top_pps_offset
	$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +verilator+error+limit+1000 +test=top_pps_offset \
		+dir=$(TOP_BUILD)/top_pps_offset | tee $(TOP_BUILD)/top_pps_offset/run.log
	grep -q "^PASS top_pps_offset" $(TOP_BUILD)/top_pps_offset/run.log
	! grep -q "%Error" $(TOP_BUILD)/top_pps_offset/run.log

test-top_sync_snap: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_sync_snap,sync_snap,small)
	! grep -q "%Error" $(TOP_BUILD)/top_sync_snap/run.log
