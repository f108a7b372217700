# Unit tests of kg_code: code memory arbiters and host map, slot replica
TESTS += code_mem code_slot code_mem_random code_slot_random

CODE_BUILD := $(BUILD)/code
CODE_RTL := rtl/pkg/kg_pkg.sv rtl/common/kg_ram_sp.sv $(shell cat rtl/code/kg_code.f)
# Random grant latency: a testbench arbiter stands in for kg_code_arb
CODE_RTL_RANDOM := $(filter-out rtl/code/kg_code_arb.sv,$(CODE_RTL)) dv/tb/code/tb_code_arb_random.sv \
	+define+CODE_ARB_RANDOM

.PHONY: test-code_mem test-code_slot test-code_mem_random test-code_slot_random

# Shipped size (65 code readers) and the two-engine size (9 code readers)
test-code_mem:
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --top-module tb_code_mem --Mdir $(CODE_BUILD)/mem \
		$(CODE_RTL) dv/tb/code/tb_code_mem.sv -o tb_code_mem
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --top-module tb_code_mem --Mdir $(CODE_BUILD)/mem_small \
		-GNumReaders=9 -GNumSecReaders=8 $(CODE_RTL) dv/tb/code/tb_code_mem.sv -o tb_code_mem
	$(CODE_BUILD)/mem/tb_code_mem $(VL_RUN_FLAGS) | tee $(CODE_BUILD)/mem/run.log
	$(CODE_BUILD)/mem_small/tb_code_mem $(VL_RUN_FLAGS) | tee $(CODE_BUILD)/mem_small/run.log
	grep -q "^PASS tb_code_mem" $(CODE_BUILD)/mem/run.log
	grep -q "^PASS tb_code_mem" $(CODE_BUILD)/mem_small/run.log

# The random arbiter draws for every requester in every cycle, so this build
# keeps optimized C++ even though its simulation is short once optimized
test-code_mem_random:
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_UNGROUPED) --top-module tb_code_mem --Mdir $(CODE_BUILD)/mem_random \
		$(CODE_RTL_RANDOM) dv/tb/code/tb_code_mem.sv -o tb_code_mem
	$(CODE_BUILD)/mem_random/tb_code_mem $(VL_RUN_FLAGS) | tee $(CODE_BUILD)/mem_random/run.log
	grep -q "^PASS tb_code_mem" $(CODE_BUILD)/mem_random/run.log

test-code_slot:
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_UNGROUPED) --top-module tb_code_slot --Mdir $(CODE_BUILD)/slot \
		$(CODE_RTL) dv/tb/code/tb_code_slot.sv -o tb_code_slot
	$(CODE_BUILD)/slot/tb_code_slot $(VL_RUN_FLAGS) | tee $(CODE_BUILD)/slot/run.log
	grep -q "^PASS tb_code_slot" $(CODE_BUILD)/slot/run.log

test-code_slot_random:
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_UNGROUPED) --top-module tb_code_slot --Mdir $(CODE_BUILD)/slot_random \
		$(CODE_RTL_RANDOM) dv/tb/code/tb_code_slot.sv -o tb_code_slot
	$(CODE_BUILD)/slot_random/tb_code_slot $(VL_RUN_FLAGS) | tee $(CODE_BUILD)/slot_random/run.log
	grep -q "^PASS tb_code_slot" $(CODE_BUILD)/slot_random/run.log
