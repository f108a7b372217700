# Corner cases that no other top-level scenario reaches: the carrier rate
# through zero and a load on the first sample of an epoch, eight channels
TESTS += top_corner_small

.PHONY: test-top_corner_small
test-top_corner_small: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_corner_small,corner_small,small)
