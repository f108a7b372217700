# Gate-level checks of kg_top at KgCfgSmall, outside CI. The flow synthesizes
# kg_top flat with the SRAM macros black-boxed, and the macros are simulated
# as the RAM wrapper's behavioural models (dv/scripts/gates_prep.py).
# top_smoke_small runs on the netlist in Verilator, and Icarus starts the
# netlist from an unknown state with the PDK's cell models to check the
# outputs after reset. Each step's time goes to $(GATES_BUILD)/times.txt.
GATES_BUILD := $(BUILD)/gates
GATES_FLOW := $(BUILD)/flow/results/ihp-sg13g2/kirkcaldy/kg_top_small
GATES_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATES_RTL := $(wildcard rtl/*/*.sv rtl/*/*.f rtl/*.f) syn/config.mk
GATES_TIME = /usr/bin/time -a -o $(GATES_BUILD)/times.txt -f "$(1) %e s wall, %U s user, %M KB"
# Memory limit of the Verilator and Icarus builds of the block, so that a
# build too large for the machine fails instead of starving other work
GATES_MEM_GB ?= 16
GATES_LIMIT = ulimit -v $$(( $(GATES_MEM_GB) * 1024 * 1024 )) &&
# kg_fe's notch ROMs and, at this size, kg_acq's map RAM and kg_meas's
# snapshot RAMs have no macro and are built from flops, above the flow's usual
# memory limit
GATES_SYN_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/flow \
	NUM_CORES=1 FLOW_VARIANT=kg_top_small SYN_TOP=kg_top SYN_PARAMS="Cfg kg_pkg::KgCfgSmall" \
	SYNTH_MEMORY_MAX_BITS=16384
GATES_RAMS := rtl/common/kg_ram_sp.sv rtl/common/kg_ram_dp.sv
GATES_TB = dv/tb/gates/kg_top_gates.sv dv/tb/gates/top_corner_off.sv \
	$(filter-out dv/tb/top/top_corner_mon.sv,$(TOP_TB))

.PHONY: gates gates-netlist gates-smoke gates-reset gates-units

gates: gates-reset gates-smoke
	@cat $(GATES_BUILD)/times.txt
	@grep -E "^\s+[0-9]+ +[0-9.E+]+ +cells$$" $(GATES_BUILD)/synth_stat.txt | head -n 1

gates-netlist: $(GATES_BUILD)/netlist.v

# A fresh synthesis whenever the RTL changed, because the flow's own
# dependencies do not follow the RTL files
$(GATES_FLOW)/1_2_yosys.v: $(GATES_RTL)
	mkdir -p $(GATES_BUILD)
	rm -rf $(GATES_FLOW) $(BUILD)/flow/objects/ihp-sg13g2/kirkcaldy/kg_top_small \
		$(BUILD)/flow/logs/ihp-sg13g2/kirkcaldy/kg_top_small
	$(call GATES_TIME,synthesis) $(MAKE) $(GATES_SYN_ARGS) $(CURDIR)/$@ \
		> $(GATES_BUILD)/synth.log 2>&1 || { tail -n 30 $(GATES_BUILD)/synth.log; exit 1; }

$(GATES_BUILD)/netlist.v: $(GATES_FLOW)/1_2_yosys.v dv/scripts/gates_prep.py
	python3 dv/scripts/gates_prep.py $< $(GATES_BUILD) --cells $(GATES_CELLS)/sg13g2_stdcell.v
	cp $(BUILD)/flow/reports/ihp-sg13g2/kirkcaldy/kg_top_small/synth_stat.txt $(GATES_BUILD)/synth_stat.txt

# top_smoke_small on the netlist
$(GATES_BUILD)/smoke/Vtb_top: $(GATES_BUILD)/netlist.v $(GATES_TB) $(wildcard dv/tb/top/*.svh)
	$(GATES_LIMIT) $(call GATES_TIME,smoke build) $(VERILATOR) $(VL_TEST_FLAGS) $(VL_TOP_SPLIT) -DKG_GATES \
		--top-module tb_top --Mdir $(GATES_BUILD)/smoke -o Vtb_top -Idv/tb/top rtl/pkg/kg_pkg.sv $(GATES_RAMS) \
		$(GATES_BUILD)/cells_vl.v $(GATES_CELLS)/sg13g2_udp.v $(GATES_BUILD)/sram_models.sv \
		$(GATES_BUILD)/netlist.v $(GATES_TB) > $(GATES_BUILD)/smoke.build.log 2>&1 || \
		{ tail -n 40 $(GATES_BUILD)/smoke.build.log; exit 1; }

gates-smoke: $(GATES_BUILD)/smoke/Vtb_top
	python3 dv/scripts/top_gen.py smoke $(GATES_BUILD)/top_smoke_small
	$(call GATES_TIME,smoke run) $(GATES_BUILD)/smoke/Vtb_top $(VL_RUN_FLAGS) +test=top_smoke_small \
		+dir=$(GATES_BUILD)/top_smoke_small > $(GATES_BUILD)/top_smoke_small/run.log 2>&1 || true
	tail -n 5 $(GATES_BUILD)/top_smoke_small/run.log
	grep -q "^PASS top_smoke_small" $(GATES_BUILD)/top_smoke_small/run.log
	python3 dv/scripts/top_check.py smoke $(GATES_BUILD)/top_smoke_small \
		| tee $(GATES_BUILD)/top_smoke_small/check.log
	grep -q "^PASS top_check" $(GATES_BUILD)/top_smoke_small/check.log

# Bit positions of the handshakes in the bus ports, from kg_pkg's types
$(GATES_BUILD)/gates_fields.vh: rtl/pkg/kg_pkg.sv dv/tb/gates/gates_fields.sv
	$(VERILATOR) --binary -Wno-fatal -Wno-lint -Wno-style --top-module gates_fields \
		--Mdir $(GATES_BUILD)/fields -o Vgates_fields $^ > $(GATES_BUILD)/fields.build.log 2>&1 || \
		{ tail -n 20 $(GATES_BUILD)/fields.build.log; exit 1; }
	$(GATES_BUILD)/fields/Vgates_fields | grep '^`define' > $@

# Reset from X in Icarus, first with one output made unknown, which must fail
$(GATES_BUILD)/reset.vvp: $(GATES_BUILD)/netlist.v $(GATES_BUILD)/gates_fields.vh dv/tb/gates/tb_gates_reset.v
	$(GATES_LIMIT) $(call GATES_TIME,reset build) iverilog -g2012 -gno-specify -DGATES_BLOCK -I$(GATES_BUILD) -s tb_gates_reset -o $@ \
		$(GATES_CELLS)/sg13g2_stdcell.v $(GATES_CELLS)/sg13g2_udp.v $(GATES_RAMS) \
		$(GATES_BUILD)/sram_models.sv $(GATES_BUILD)/netlist.v dv/tb/gates/tb_gates_reset.v \
		> $(GATES_BUILD)/reset.build.log 2>&1 || { grep -v sorry $(GATES_BUILD)/reset.build.log | tail -n 20; exit 1; }

gates-reset: $(GATES_BUILD)/reset.vvp
	vvp -n $< +inject_x > $(GATES_BUILD)/reset_inject.log 2>&1 || true
	grep -q "^FAIL gates_reset" $(GATES_BUILD)/reset_inject.log
	grep -q "injected bit is unknown" $(GATES_BUILD)/reset_inject.log
	$(call GATES_TIME,reset run) vvp -n $< > $(GATES_BUILD)/reset.log 2>&1 || true
	cat $(GATES_BUILD)/reset.log
	grep -q "^PASS gates_reset" $(GATES_BUILD)/reset.log

# The reset check on one unit's netlist from an earlier make synth-UNIT, on
# the checked outputs that the unit has (kg_host's bus ports and irq, kg_fe's
# gain). Every other input of the unit is held at 0.
GATES_UNIT_NETLIST = $(BUILD)/flow/results/ihp-sg13g2/kirkcaldy/$*/1_2_yosys.v

.PHONY: gates-reset-kg_host gates-reset-kg_fe gates-reset-kg_fe_e5a
gates-units: gates-reset-kg_host gates-reset-kg_fe gates-reset-kg_fe_e5a

gates-reset-kg_host gates-reset-kg_fe gates-reset-kg_fe_e5a: gates-reset-%: $(GATES_BUILD)/gates_fields.vh
	test -f $(GATES_UNIT_NETLIST) || { echo "FAIL gates_reset: no netlist, run make synth-$*"; exit 1; }
	python3 dv/scripts/gates_prep.py $(GATES_UNIT_NETLIST) $(GATES_BUILD)/$* --top $(or $(SYN_TOP_$*),$*)
	$(call GATES_TIME,reset build $*) iverilog -g2012 -gno-specify -I$(GATES_BUILD)/$* -I$(GATES_BUILD) \
		-s tb_gates_reset -o $(GATES_BUILD)/$*/reset.vvp $(GATES_CELLS)/sg13g2_stdcell.v \
		$(GATES_CELLS)/sg13g2_udp.v $(GATES_RAMS) $(GATES_BUILD)/$*/sram_models.sv \
		$(GATES_BUILD)/$*/netlist.v dv/tb/gates/tb_gates_reset.v > $(GATES_BUILD)/$*/reset.build.log 2>&1 || \
		{ grep -v sorry $(GATES_BUILD)/$*/reset.build.log | tail -n 20; exit 1; }
	vvp -n $(GATES_BUILD)/$*/reset.vvp +inject_x > $(GATES_BUILD)/$*/reset_inject.log 2>&1 || true
	grep -q "^FAIL gates_reset" $(GATES_BUILD)/$*/reset_inject.log
	grep -q "injected bit is unknown" $(GATES_BUILD)/$*/reset_inject.log
	$(call GATES_TIME,reset run $*) vvp -n $(GATES_BUILD)/$*/reset.vvp > $(GATES_BUILD)/$*/reset.log 2>&1 || true
	cat $(GATES_BUILD)/$*/reset.log
	grep -q "^PASS gates_reset" $(GATES_BUILD)/$*/reset.log
