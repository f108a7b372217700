# Flag sets of the unit testbench builds

# Short simulations build like VL_SHORT_FLAGS, with one precompiled header
# in place of two
VL_UNIT_SHORT_FLAGS = $(VL_SHORT_FLAGS) -MAKEFLAGS --file=$(CURDIR)/dv/tb/common/verilated_one_pch.mk
