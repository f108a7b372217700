# SymbiYosys proofs of dv/formal, outside CI. Every proof must end proven.
# PROOFS names a subset, as FILE or FILE:TASK.
PROOFS ?=
.PHONY: formal
formal:
	bash dv/scripts/formal.sh $(PROOFS)

# The harness properties as Verilator assertions under random stimulus
TESTS += formal_sim

FORMAL_SIM_SRC := rtl/pkg/kg_pkg.sv rtl/common/kg_ram_dp.sv rtl/common/kg_fifo.sv rtl/host/kg_host_axil.sv \
	rtl/code/kg_code_arb.sv rtl/corr/kg_nco_tapset.sv rtl/corr/kg_nco.sv rtl/host/kg_host_ring.sv rtl/corr/kg_corr_cmd.sv dv/formal/kg_fifo_formal.sv \
	dv/formal/kg_host_axil_formal.sv dv/formal/kg_code_arb_formal.sv dv/formal/kg_nco_formal.sv \
	dv/formal/kg_host_ring_formal.sv dv/formal/kg_corr_cmd_formal.sv dv/formal/tb_formal_sim.sv

.PHONY: test-formal_sim
test-formal_sim:
	$(VERILATOR) $(VL_SHORT_FLAGS) --top-module tb_formal_sim --Mdir $(BUILD)/formal_sim -o Vtb_formal_sim \
		$(FORMAL_SIM_SRC)
	$(BUILD)/formal_sim/Vtb_formal_sim $(VL_RUN_FLAGS) | tee $(BUILD)/formal_sim/run.log
	grep -q "^PASS tb_formal_sim" $(BUILD)/formal_sim/run.log
