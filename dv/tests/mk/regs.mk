# Testbench register package against the C header: the committed package must
# be the header's translation, and every constant and macro must give the same
# value in C and in SV
TESTS += regs_pkg

REGS_BUILD := $(BUILD)/regs

.PHONY: test-regs_pkg
test-regs_pkg:
	python3 dv/scripts/gen_regs_pkg.py --check
	python3 dv/scripts/gen_regs_pkg.py --probe $(REGS_BUILD)
	cc -std=c11 -Wall -Werror -Isw -o $(REGS_BUILD)/probe_c $(REGS_BUILD)/probe.c
	$(REGS_BUILD)/probe_c > $(REGS_BUILD)/c.txt
	$(VERILATOR) $(VL_SHORT_FLAGS) --top-module tb_regs_probe --Mdir $(REGS_BUILD)/obj -o Vtb_regs_probe \
		dv/tb/common/kg_regs_pkg.sv $(REGS_BUILD)/tb_regs_probe.sv
	$(REGS_BUILD)/obj/Vtb_regs_probe | grep -E '^(KG_|kg_)' > $(REGS_BUILD)/sv.txt
	test -s $(REGS_BUILD)/c.txt
	diff $(REGS_BUILD)/c.txt $(REGS_BUILD)/sv.txt
	echo "PASS regs_pkg: $$(wc -l < $(REGS_BUILD)/c.txt) values equal in C and SV"
