# kg_acq verification against the Python reference model: bit-exact maps, false-alarm and
# detection statistics, aided and cold searches, queue and generation cases
TESTS += acqv_map acqv_map_full acqv_false_alarm acqv_detect acqv_aided acqv_doppler

ACQV_BUILD := $(BUILD)/acqv
ACQV_SRC := rtl/pkg/kg_pkg.sv $(shell grep -hv kg_pkg.sv rtl/common/kg_common.f rtl/code/kg_code.f rtl/acq/kg_acq.f) \
	dv/tb/acqv/tb_acqv.sv
# glibc keeps freed arrays in the heap up to 1 GB instead of mapping them afresh. The model
# trials free arrays of tens of MB on every dwell, and their page faults cost acqv_doppler
# about a tenth of its CPU time.
ACQV_RUN := MALLOC_MMAP_THRESHOLD_=33554432 MALLOC_TRIM_THRESHOLD_=1073741824 python3 dv/scripts/acq_run.py

# Four tests share each build, so the build runs under a lock
$(ACQV_BUILD)/small/Vtb_acqv: $(ACQV_SRC)
	mkdir -p $(ACQV_BUILD)
	flock $(ACQV_BUILD)/small.lock sh -c '[ -x $@ ] && [ -z "$$(find $(ACQV_SRC) -newer $@)" ] || \
		$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_acqv -GShipped=0 --Mdir $(ACQV_BUILD)/small \
		-o Vtb_acqv $(ACQV_SRC)'

$(ACQV_BUILD)/shipped/Vtb_acqv: $(ACQV_SRC)
	mkdir -p $(ACQV_BUILD)
	flock $(ACQV_BUILD)/shipped.lock sh -c '[ -x $@ ] && [ -z "$$(find $(ACQV_SRC) -newer $@)" ] || \
		$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_acqv -GShipped=1 --Mdir $(ACQV_BUILD)/shipped \
		-o Vtb_acqv $(ACQV_SRC)'

# gen writes the case, the testbench replays it, check compares its log with the model
define acqv_case
	$(ACQV_RUN) gen $(2) $(ACQV_BUILD)/$(2)
	$(ACQV_BUILD)/$(1)/Vtb_acqv $(VL_RUN_FLAGS) +CaseDir=$(ACQV_BUILD)/$(2) > $(ACQV_BUILD)/$(2)/sim.log
	$(ACQV_RUN) check $(2) $(ACQV_BUILD)/$(2)
endef

.PHONY: test-acqv_map test-acqv_map_full test-acqv_false_alarm test-acqv_detect test-acqv_aided test-acqv_doppler

test-acqv_map: $(ACQV_BUILD)/small/Vtb_acqv
	$(call acqv_case,small,map)

test-acqv_map_full: $(ACQV_BUILD)/shipped/Vtb_acqv
	$(call acqv_case,shipped,map_full)

test-acqv_false_alarm: $(ACQV_BUILD)/small/Vtb_acqv
	$(call acqv_case,small,false_alarm)

test-acqv_detect: $(ACQV_BUILD)/small/Vtb_acqv
	$(call acqv_case,small,detect)

test-acqv_aided: $(ACQV_BUILD)/small/Vtb_acqv
	$(call acqv_case,small,aided)

# Four dwells of 64 ms on the RTL and the detection statistics on the model, about 4 CPU-minutes,
# nearly half of them the simulation
test-acqv_doppler: $(ACQV_BUILD)/small/Vtb_acqv
	$(call acqv_case,small,doppler)

