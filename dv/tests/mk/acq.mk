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

# The E1 decimator against the model's decimator, with the code-rate word changing
TESTS += acq_decim
ACQ_DECIM_SRC := rtl/pkg/kg_pkg.sv rtl/fe/kg_fe_decim.sv dv/tb/acq/tb_acq_decim.sv

.PHONY: test-acq_decim
test-acq_decim:
	python3 dv/scripts/acq_decim.py gen $(ACQ_BUILD)/decim
	$(VERILATOR) $(VL_SHORT_FLAGS) --top-module tb_acq_decim --Mdir $(ACQ_BUILD)/decim \
		-o Vtb_acq_decim $(ACQ_DECIM_SRC)
	$(ACQ_BUILD)/decim/Vtb_acq_decim $(VL_RUN_FLAGS) +CaseDir=$(ACQ_BUILD)/decim
	python3 dv/scripts/acq_decim.py check $(ACQ_BUILD)/decim
