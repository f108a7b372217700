# Front end, time base and FIFO unit tests. fe_unit, fe_blank and
# fe_notch_inside run three parts of the same testbench, so its build is made
# once under a lock.
TESTS += fe_unit fe_blank fe_notch_inside fifo_unit

FE_BUILD := $(BUILD)/fe

$(FE_BUILD)/unit/Vkg_fe_tb: rtl/pkg/kg_pkg.sv rtl/meas/kg_timebase.sv $(shell cat rtl/fe/kg_fe.f) \
		$(shell cat rtl/common/kg_common.f) dv/tb/fe/kg_fe_tb.sv
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_UNGROUPED) --Mdir $(FE_BUILD)/unit --top-module kg_fe_tb \
		rtl/pkg/kg_pkg.sv rtl/meas/kg_timebase.sv -f rtl/fe/kg_fe.f -f rtl/common/kg_common.f \
		dv/tb/fe/kg_fe_tb.sv

.PHONY: test-fe_unit test-fe_blank
test-fe_unit:
	mkdir -p $(FE_BUILD)
	flock $(FE_BUILD)/unit.lock $(MAKE) -s $(FE_BUILD)/unit/Vkg_fe_tb
	$(FE_BUILD)/unit/Vkg_fe_tb $(VL_RUN_FLAGS) +part=base

# Blanking against the Python front-end model, then the AGC under interference
test-fe_blank:
	mkdir -p $(FE_BUILD)/blank
	flock $(FE_BUILD)/unit.lock $(MAKE) -s $(FE_BUILD)/unit/Vkg_fe_tb
	$(FE_BUILD)/unit/Vkg_fe_tb $(VL_RUN_FLAGS) +part=blank +blank_log=$(FE_BUILD)/blank/log.txt
	python3 dv/scripts/fe_blank_check.py $(FE_BUILD)/blank/log.txt

# Both notches inside kg_fe against the Python front-end model
.PHONY: test-fe_notch_inside
test-fe_notch_inside:
	mkdir -p $(FE_BUILD)/notch_inside
	flock $(FE_BUILD)/unit.lock $(MAKE) -s $(FE_BUILD)/unit/Vkg_fe_tb
	$(FE_BUILD)/unit/Vkg_fe_tb $(VL_RUN_FLAGS) +part=notch \
		+notch_log=$(FE_BUILD)/notch_inside/log.txt
	python3 dv/scripts/notch_run.py fe $(FE_BUILD)/notch_inside/log.txt

$(FE_BUILD)/fifo/Vkg_fifo_tb: rtl/common/kg_ram_dp.sv rtl/common/kg_fifo.sv dv/tb/fe/kg_fifo_tb.sv
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --Mdir $(FE_BUILD)/fifo --top-module kg_fifo_tb \
		rtl/common/kg_ram_dp.sv rtl/common/kg_fifo.sv dv/tb/fe/kg_fifo_tb.sv

.PHONY: test-fifo_unit
test-fifo_unit: $(FE_BUILD)/fifo/Vkg_fifo_tb
	$(FE_BUILD)/fifo/Vkg_fifo_tb $(VL_RUN_FLAGS)
