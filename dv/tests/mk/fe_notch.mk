# Adaptive notch unit test: two kg_fe_notch in cascade against the Python model
TESTS += fe_notch

NOTCH_BUILD := $(BUILD)/fe/notch
NOTCH_SRC := rtl/pkg/kg_pkg.sv rtl/fe/kg_fe_notch_pkg.sv rtl/fe/kg_fe_notch.sv dv/tb/fe/tb_fe_notch.sv

$(NOTCH_BUILD)/Vtb_fe_notch: $(NOTCH_SRC)
	$(VERILATOR) $(VL_TEST_FLAGS) --Mdir $(NOTCH_BUILD) --top-module tb_fe_notch $(NOTCH_SRC)

.PHONY: test-fe_notch
test-fe_notch: $(NOTCH_BUILD)/Vtb_fe_notch
	python3 dv/scripts/notch_run.py gen $(NOTCH_BUILD)/run --seed $(SEED)
	$(NOTCH_BUILD)/Vtb_fe_notch $(VL_RUN_FLAGS) +dir=$(NOTCH_BUILD)/run | tee $(NOTCH_BUILD)/run/run.log
	grep -q "^DONE tb_fe_notch" $(NOTCH_BUILD)/run/run.log
	python3 dv/scripts/notch_run.py check $(NOTCH_BUILD)/run
