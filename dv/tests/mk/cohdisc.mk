# Unit tests of kg_coh and kg_disc
TESTS += coh_unit disc_unit

COHDISC_BUILD := $(BUILD)/cohdisc
COHDISC_RTL := rtl/pkg/kg_pkg.sv rtl/common/kg_ram_sp.sv $(shell cat rtl/trk/kg_cohdisc.f)

test-coh_unit:
	$(VERILATOR) $(VL_UNIT_OG_FLAGS) $(VL_UNGROUPED) --top-module tb_coh --Mdir $(COHDISC_BUILD)/coh \
		$(COHDISC_RTL) dv/tb/cohdisc/tb_coh.sv -o tb_coh
	$(COHDISC_BUILD)/coh/tb_coh $(VL_RUN_FLAGS)

test-disc_unit:
	$(VERILATOR) $(VL_SHORT_FLAGS) $(VL_UNGROUPED) --top-module tb_disc --Mdir $(COHDISC_BUILD)/disc \
		$(COHDISC_RTL) dv/tb/cohdisc/tb_disc.sv -o tb_disc
	$(COHDISC_BUILD)/disc/tb_disc $(VL_RUN_FLAGS)
