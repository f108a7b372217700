[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top kg_host_axil kg_pkg.sv kg_host_axil.sv
read_slang -D FORMAL --top kg_host_axil_formal kg_pkg.sv kg_host_axil_formal.sv
prep -top kg_host_axil_formal

[files]
../../rtl/pkg/kg_pkg.sv
../../rtl/host/kg_host_axil.sv
kg_host_axil_formal.sv
