rtl/corr/kg_nco_tapset.sv
rtl/corr/kg_nco.sv
rtl/corr/kg_corr_engine.sv
rtl/corr/kg_corr_cmd.sv
rtl/corr/kg_corr_collector.sv
rtl/corr/kg_corr.sv
