# kg_acq unit tests: reduced size (32 lanes) and one short run at 256 lanes
TESTS += acq_unit acq_full

ACQ_BUILD := $(BUILD)/acq
ACQ_SRC := rtl/pkg/kg_pkg.sv $(shell cat rtl/common/kg_common.f rtl/acq/kg_acq.f | grep -v kg_pkg.sv) \
	dv/tb/acq/tb_acq.sv

.PHONY: test-acq_unit test-acq_full
test-acq_unit:
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_UNGROUPED) --top-module tb_acq -GLanes=32 --Mdir $(ACQ_BUILD)/unit \
		-o Vtb_acq $(ACQ_SRC)
	$(ACQ_BUILD)/unit/Vtb_acq $(VL_RUN_FLAGS)

test-acq_full:
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_acq -GLanes=256 -GShort=1 --Mdir $(ACQ_BUILD)/full \
		-o Vtb_acq $(ACQ_SRC)
	$(ACQ_BUILD)/full/Vtb_acq $(VL_RUN_FLAGS)
