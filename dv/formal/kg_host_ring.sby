[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top kg_host_ring -G RecBeats=4 -G FifoDepth=8 -G BatchMax=4 kg_pkg.sv kg_ram_dp.sv kg_fifo.sv kg_host_ring.sv
read_slang -D FORMAL --top kg_host_ring_formal kg_pkg.sv kg_host_ring_formal.sv
prep -top kg_host_ring_formal

[files]
../../rtl/pkg/kg_pkg.sv
../../rtl/common/kg_ram_dp.sv
../../rtl/common/kg_fifo.sv
../../rtl/host/kg_host_ring.sv
kg_host_ring_formal.sv
