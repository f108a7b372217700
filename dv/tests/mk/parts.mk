# Unit tests of parts that their unit's testbench cannot reach: the
# acquisition remainder unit and lane array, and the RAM wrappers on the PDK's
# SRAM macro models
TESTS += acq_mod

PARTS_BUILD := $(BUILD)/parts
ACQ_PARTS_RTL := rtl/pkg/kg_pkg.sv rtl/acq/kg_acq_pkg.sv

.PHONY: test-acq_mod
test-acq_mod:
	$(VERILATOR) $(VL_SHORT_FLAGS) --top-module tb_acq_mod --Mdir $(PARTS_BUILD)/acq_mod -o tb_acq_mod \
		$(ACQ_PARTS_RTL) rtl/acq/kg_acq_mod.sv dv/tb/acq/tb_acq_mod.sv
	$(PARTS_BUILD)/acq_mod/tb_acq_mod $(VL_RUN_FLAGS) | tee $(PARTS_BUILD)/acq_mod/run.log
	grep -q "^PASS tb_acq_mod" $(PARTS_BUILD)/acq_mod/run.log

# Two groups of 16 lanes, so that both levels of the dump tree carry records
TESTS += acq_array

.PHONY: test-acq_array
test-acq_array:
	$(VERILATOR) $(VL_SHORT_FLAGS) --top-module tb_acq_array -GLanes=32 --Mdir $(PARTS_BUILD)/acq_array \
		-o tb_acq_array $(ACQ_PARTS_RTL) rtl/acq/kg_acq_lane.sv rtl/acq/kg_acq_array.sv \
		dv/tb/acq/tb_acq_array.sv
	$(PARTS_BUILD)/acq_array/tb_acq_array $(VL_RUN_FLAGS) | tee $(PARTS_BUILD)/acq_array/run.log
	grep -q "^PASS tb_acq_array" $(PARTS_BUILD)/acq_array/run.log

# RAM wrappers on the PDK's behavioural SRAM models, outside CI because they
# need the PDK. The build log must hold the flop warning for exactly the two
# unmapped sizes over 4,096 bits (kg_ram_sp 1024x16, kg_ram_dp 256x32).
LONG_TESTS += ram_macro

SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
RAM_MACRO_MODELS = $(addprefix $(SRAM_MODELS)/,RM_IHPSG13_1P_core_behavioral.v \
	RM_IHPSG13_1P_core_behavioral_bm_bist.v RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	RM_IHPSG13_1P_8192x32_c4.v RM_IHPSG13_1P_512x64_c2_bm_bist.v RM_IHPSG13_1P_512x32_c2_bm_bist.v \
	RM_IHPSG13_1P_4096x16_c3_bm_bist.v RM_IHPSG13_1P_4096x8_c3_bm_bist.v \
	RM_IHPSG13_1P_256x32_c2_bm_bist.v RM_IHPSG13_2P_512x32_c2_bm_bist.v)

.PHONY: test-ram_macro
test-ram_macro:
	@test -n "$(PDK_ROOT)" && test -d $(SRAM_MODELS) || { echo "FAIL ram_macro: no SRAM models under PDK_ROOT"; exit 1; }
	mkdir -p $(PARTS_BUILD)
	$(VERILATOR) $(VL_SHORT_FLAGS) --no-skip-identical -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD \
		+define+KG_SRAM_MACROS +define+FUNCTIONAL \
		--top-module tb_ram_macro --Mdir $(PARTS_BUILD)/ram_macro -o tb_ram_macro $(RAM_MACRO_MODELS) \
		rtl/common/kg_ram_sp.sv rtl/common/kg_ram_dp.sv dv/tb/common/tb_ram_macro.sv \
		2>&1 | tee $(PARTS_BUILD)/ram_macro_build.log; test $${PIPESTATUS[0]} -eq 0
	grep "^%Warning-USERWARN" $(PARTS_BUILD)/ram_macro_build.log \
		| grep -o "kg_ram_[sd]p: no SRAM macro for [0-9x]*" | sort -u \
		> $(PARTS_BUILD)/ram_macro_warnings.txt
	printf 'kg_ram_dp: no SRAM macro for 256x32\nkg_ram_sp: no SRAM macro for 1024x16\n' \
		| diff - $(PARTS_BUILD)/ram_macro_warnings.txt \
		|| { echo "FAIL ram_macro: flop warnings differ from the two unmapped sizes"; exit 1; }
	$(PARTS_BUILD)/ram_macro/tb_ram_macro $(VL_RUN_FLAGS) | tee $(PARTS_BUILD)/ram_macro/run.log
	grep -q "^PASS tb_ram_macro" $(PARTS_BUILD)/ram_macro/run.log
