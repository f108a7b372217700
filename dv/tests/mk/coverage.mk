# Line, branch, port-toggle and functional coverage of the unit tests, outside
# CI. The top-level and dump-level tests are not in the figure.
COV_TESTS := fifo_unit code_mem code_slot corr_unit coh_unit disc_unit loop_unit lock_unit handover_unit \
	host_unit meas_unit fe_unit fe_blank fe_notch acq_unit

.PHONY: coverage coverage-report
coverage:
	python3 dv/scripts/coverage.py run $(COV_TESTS)
	python3 dv/scripts/coverage.py report

coverage-report:
	python3 dv/scripts/coverage.py report
