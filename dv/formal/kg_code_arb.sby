[tasks]
two_groups
three_groups

[options]
mode prove

[engines]
abc pdr

[script]
two_groups: read_slang --ignore-assertions --top kg_code_arb -G NumReq=10 -G GroupSize=8 kg_code_arb.sv
two_groups: read_slang -D FORMAL --top kg_code_arb_formal -G NumReq=10 kg_code_arb_formal.sv
three_groups: read_slang --ignore-assertions --top kg_code_arb -G NumReq=17 -G GroupSize=8 kg_code_arb.sv
three_groups: read_slang -D FORMAL --top kg_code_arb_formal -G NumReq=17 kg_code_arb_formal.sv
prep -top kg_code_arb_formal

[files]
../../rtl/code/kg_code_arb.sv
kg_code_arb_formal.sv
