# Second untimed starts over E1 runs parked beyond the code at code rate zero,
# on the small build (about 1.8 ms of signal)
TESTS += top_wrap_still

.PHONY: test-top_wrap_still
test-top_wrap_still: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_wrap_still,wrap_still,small)
	! grep -q "%Error" $(TOP_BUILD)/top_wrap_still/run.log
