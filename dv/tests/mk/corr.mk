# Correlator array unit test
TESTS += corr_unit

CORR_UNIT_DIR := $(BUILD)/corr/unit

test-corr_unit:
	$(VERILATOR) $(VL_UNIT_OG_FLAGS) $(VL_UNGROUPED) --timescale 1ns/1ps --Mdir $(CORR_UNIT_DIR) --top-module tb_corr_unit \
		rtl/pkg/kg_pkg.sv -f rtl/common/kg_common.f -f rtl/code/kg_code.f \
		-f rtl/corr/kg_corr.f dv/tb/corr/tb_corr_unit.sv
	$(CORR_UNIT_DIR)/Vtb_corr_unit $(VL_RUN_FLAGS) | tee $(CORR_UNIT_DIR)/run.log
	grep -q '^PASS corr_unit' $(CORR_UNIT_DIR)/run.log
