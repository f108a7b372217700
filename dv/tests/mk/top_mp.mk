# Multipath flow under a reflected ray and the code-field rule at the top level.
# Each needs over half a second of signal (about 30 minutes of simulation), so
# both run in make test-long.
LONG_TESTS += top_mp_flow top_code_commit top_gen_band
.PHONY: test-top_mp_flow test-top_code_commit test-top_gen_band

# The generator's band-limited signal and ray against the float model's correlation function
test-top_gen_band:
	python3 dv/scripts/model_selfcheck.py band

test-top_mp_flow: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_mp_flow,mp_flow,small)

test-top_code_commit: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_code_commit,code_commit,small)
