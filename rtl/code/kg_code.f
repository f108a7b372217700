rtl/code/kg_code_arb.sv
rtl/code/kg_code_mem.sv
rtl/code/kg_code_seek.sv
rtl/code/kg_code_seek_share.sv
rtl/code/kg_code_sec.sv
rtl/code/kg_code_e1_reader.sv
rtl/code/kg_code_slot.sv
