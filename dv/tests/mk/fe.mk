# Front end, time base and FIFO unit tests
TESTS += fe_unit fifo_unit

FE_BUILD := $(BUILD)/fe

$(FE_BUILD)/unit/Vkg_fe_tb: rtl/pkg/kg_pkg.sv rtl/meas/kg_timebase.sv $(shell cat rtl/fe/kg_fe.f) \
		$(shell cat rtl/common/kg_common.f) dv/tb/fe/kg_fe_tb.sv
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_UNGROUPED) --Mdir $(FE_BUILD)/unit --top-module kg_fe_tb \
		rtl/pkg/kg_pkg.sv rtl/meas/kg_timebase.sv -f rtl/fe/kg_fe.f -f rtl/common/kg_common.f \
		dv/tb/fe/kg_fe_tb.sv

.PHONY: test-fe_unit
test-fe_unit: $(FE_BUILD)/unit/Vkg_fe_tb
	$(FE_BUILD)/unit/Vkg_fe_tb $(VL_RUN_FLAGS)

$(FE_BUILD)/fifo/Vkg_fifo_tb: rtl/common/kg_ram_dp.sv rtl/common/kg_fifo.sv dv/tb/fe/kg_fifo_tb.sv
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --Mdir $(FE_BUILD)/fifo --top-module kg_fifo_tb \
		rtl/common/kg_ram_dp.sv rtl/common/kg_fifo.sv dv/tb/fe/kg_fifo_tb.sv

.PHONY: test-fifo_unit
test-fifo_unit: $(FE_BUILD)/fifo/Vkg_fifo_tb
	$(FE_BUILD)/fifo/Vkg_fifo_tb $(VL_RUN_FLAGS)
