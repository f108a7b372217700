# Unit tests of kg_loop, kg_lock and kg_handover
LOOPLOCK_BUILD := $(BUILD)/looplock
LOOPLOCK_RTL := rtl/pkg/kg_pkg.sv rtl/common/kg_ram_sp.sv $(shell cat rtl/trk/kg_trk.f)

TESTS += loop_unit lock_unit handover_unit

.PHONY: test-loop_unit test-lock_unit test-handover_unit

test-loop_unit:
	python3 dv/scripts/gen_loop_coef.py --check
	python3 dv/tb/looplock/loop_model.py gen $(LOOPLOCK_BUILD) $(SEED)
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --Mdir $(LOOPLOCK_BUILD)/loop_obj --top-module tb_loop \
		$(LOOPLOCK_RTL) dv/tb/looplock/tb_loop.sv
	$(LOOPLOCK_BUILD)/loop_obj/Vtb_loop $(VL_RUN_FLAGS) +dir=$(LOOPLOCK_BUILD) \
		| tee $(LOOPLOCK_BUILD)/loop_unit.log
	grep -q "tb_loop: PASS" $(LOOPLOCK_BUILD)/loop_unit.log

test-lock_unit:
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --Mdir $(LOOPLOCK_BUILD)/lock_obj --top-module tb_lock \
		$(LOOPLOCK_RTL) dv/tb/looplock/tb_lock_cov.sv dv/tb/looplock/tb_lock.sv
	$(LOOPLOCK_BUILD)/lock_obj/Vtb_lock $(VL_RUN_FLAGS) | tee $(LOOPLOCK_BUILD)/lock_unit.log
	grep -q "tb_lock: PASS" $(LOOPLOCK_BUILD)/lock_unit.log

test-handover_unit:
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --Mdir $(LOOPLOCK_BUILD)/handover_obj --top-module tb_handover \
		$(LOOPLOCK_RTL) dv/tb/looplock/tb_handover.sv
	$(LOOPLOCK_BUILD)/handover_obj/Vtb_handover $(VL_RUN_FLAGS) \
		| tee $(LOOPLOCK_BUILD)/handover_unit.log
	grep -q "tb_handover: PASS" $(LOOPLOCK_BUILD)/handover_unit.log
