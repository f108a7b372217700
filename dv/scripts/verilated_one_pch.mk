# Read by the make that Verilator runs, after dv/scripts/verilated_tb.mk

# With the same flags for fast and slow code the two precompiled headers are
# one file, so the slow one is a copy
ifeq ($(OPT_FAST),$(OPT_SLOW))
$(VK_PCH_H).slow.gch: $(VK_PCH_H).fast.gch
	cp $< $@
endif
