# Flag sets of the unit testbench builds

# Short simulations build like VL_SHORT_FLAGS, with one precompiled header
# in place of two
VL_UNIT_SHORT_FLAGS = $(VL_SHORT_FLAGS) -MAKEFLAGS --file=$(CURDIR)/dv/tb/common/verilated_one_pch.mk

# Simulations of a few seconds compile the design's logic at -Og, which
# builds faster than -O1 and runs nearly as fast
VL_UNIT_OG_FLAGS = $(subst OPT_FAST=-O1,OPT_FAST=-Og,$(VL_TEST_FLAGS))
