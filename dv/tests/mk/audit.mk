# Record audit: the DMA'd rings of a finished top-level run, decoded from the
# register map and checked against the generator's truth. It reads what
# make test-top_NAME left in its run folder and simulates nothing, so it is
# not part of make test. AUDIT_DIR points it at another run's folder.
AUDIT_SCENARIO_top_e2e := e2e
AUDIT_SCENARIO_top_e2e_short := e2e_short
AUDIT_SCENARIO_top_slip_validity := slip
AUDIT_SCENARIO_top_loop_latency := latency
AUDIT_SCENARIO_top_latency_small := latency_small
AUDIT_SCENARIO_top_side_peak := side_peak
AUDIT_SCENARIO_top_dme := dme
AUDIT_SCENARIO_top_dme_long := dme_long

audit-%:
	@test -n "$(AUDIT_SCENARIO_$*)" || { echo "FAIL record_audit: no scenario for $*"; exit 1; }
	python3 dv/scripts/record_audit.py $(AUDIT_SCENARIO_$*) $(or $(AUDIT_DIR),$(TOP_BUILD)/$*)
