[options]
mode prove
depth 10

[engines]
abc pdr

[script]
read_slang --ignore-assertions -G Depth=4 -G Width=4 --top kg_fifo kg_ram_dp.sv kg_fifo.sv
read_slang -D FORMAL kg_fifo_formal.sv --top kg_fifo_formal
prep -top kg_fifo_formal

[files]
../../rtl/common/kg_ram_dp.sv
../../rtl/common/kg_fifo.sv
kg_fifo_formal.sv
