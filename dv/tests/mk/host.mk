# kg_meas and kg_host unit tests, reduced configuration (8 channels)
TESTS += meas_unit host_unit

HOST_BUILD := $(BUILD)/host
HOST_COMMON := rtl/pkg/kg_pkg.sv $(shell grep -v kg_pkg.sv rtl/common/kg_common.f)

.PHONY: test-meas_unit test-host_unit

# The scenario runs on a 2,400-tick epoch grid with 8 and with 64 channels; a
# third build checks the shipped 240,000-tick spacing over two epochs.
test-meas_unit:
	$(VERILATOR) $(VL_UNIT_OG_FLAGS) $(VL_UNGROUPED) --top-module tb_meas -GScale=100 --Mdir $(HOST_BUILD)/meas \
		-o Vtb_meas $(HOST_COMMON) $(shell cat rtl/meas/kg_meas.f) dv/tb/host/tb_meas.sv
	$(HOST_BUILD)/meas/Vtb_meas $(VL_RUN_FLAGS) | tee $(HOST_BUILD)/meas/run.log
	grep -q "^PASS tb_meas" $(HOST_BUILD)/meas/run.log
	$(VERILATOR) $(VL_UNIT_OG_FLAGS) $(VL_UNGROUPED) --top-module tb_meas -GScale=100 -GFullSize=1 \
		--Mdir $(HOST_BUILD)/meas_64 -o Vtb_meas $(HOST_COMMON) $(shell cat rtl/meas/kg_meas.f) \
		dv/tb/host/tb_meas.sv
	$(HOST_BUILD)/meas_64/Vtb_meas $(VL_RUN_FLAGS) | tee $(HOST_BUILD)/meas_64/run.log
	grep -q "^PASS tb_meas" $(HOST_BUILD)/meas_64/run.log
	$(VERILATOR) $(VL_UNIT_OG_FLAGS) $(VL_UNGROUPED) --top-module tb_meas -GScale=1 --Mdir $(HOST_BUILD)/meas_full \
		-o Vtb_meas $(HOST_COMMON) $(shell cat rtl/meas/kg_meas.f) dv/tb/host/tb_meas.sv
	$(HOST_BUILD)/meas_full/Vtb_meas $(VL_RUN_FLAGS) | tee $(HOST_BUILD)/meas_full/run.log
	grep -q "^PASS tb_meas" $(HOST_BUILD)/meas_full/run.log

test-host_unit:
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --top-module tb_host --Mdir $(HOST_BUILD)/unit -o Vtb_host \
		$(HOST_COMMON) $(shell cat rtl/host/kg_host.f) \
		dv/tb/common/kg_regs_pkg.sv dv/tb/host/tb_axil_host.sv dv/tb/host/tb_axi_mem.sv \
		dv/tb/host/tb_host_regcov.sv dv/tb/host/tb_host.sv
	$(HOST_BUILD)/unit/Vtb_host $(VL_RUN_FLAGS) | tee $(HOST_BUILD)/unit/run.log
	grep -q "^PASS tb_host" $(HOST_BUILD)/unit/run.log
