# Read by the make that Verilator runs, after dv/scripts/verilated_tb.mk.
# When the fast and slow code compile with the same flags, the two
# precompiled headers are the same file, so the slow one is copied from the
# fast one rather than compiled a second time.
ifeq ($(OPT_FAST),$(OPT_SLOW))
$(VK_PCH_H).slow.gch: $(VK_PCH_H).fast.gch
	cp $< $@
endif
