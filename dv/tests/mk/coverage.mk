# Line, branch, port-toggle and functional coverage of the unit tests, five
# engine tests for the command bins and the engine's clamps and two dump-level
# tracking tests for the T_I bins, outside CI. The top-level tests are not in
# the figure.
COV_TESTS := fifo_unit code_mem code_slot corr_unit coh_unit disc_unit loop_unit lock_unit handover_unit \
	host_unit meas_unit fe_unit fe_blank fe_notch fe_notch_inside acq_unit \
	engine_cmd_mix engine_cmd_epoch engine_cmd_meet engine_blank engine_taps_wrap trk_e5a_ti trk_e1_ti

.PHONY: coverage coverage-report
coverage:
	python3 dv/scripts/coverage.py run $(COV_TESTS)
	python3 dv/scripts/coverage.py report

coverage-report:
	python3 dv/scripts/coverage.py report
