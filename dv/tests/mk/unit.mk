# Flag sets of the unit testbench builds

# Simulations of a few seconds compile the design's logic at -Og, which
# builds faster than -O1 and runs nearly as fast
VL_UNIT_OG_FLAGS = $(subst OPT_FAST=-O1,OPT_FAST=-Og,$(VL_TEST_FLAGS))
