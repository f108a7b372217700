[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
# One read, so that the harness can name kg_corr_cmd's registers in its
# helper invariants. The properties are wires of the harness, added here as
# assumptions and assertions, because the read leaves out every SVA.
read_slang --ignore-assertions --top kg_corr_cmd_formal kg_pkg.sv kg_corr_cmd.sv kg_corr_cmd_formal.sv
add -assume q_reset_first kg_corr_cmd_formal
add -assume q_source_held kg_corr_cmd_formal
add -assume q_accept_offered kg_corr_cmd_formal
add -assume q_land_in_tick kg_corr_cmd_formal
add -assert p_ready_model -if rst_n kg_corr_cmd_formal
add -assert p_ready_waited -if rst_n kg_corr_cmd_formal
add -assert p_one_ready -if rst_n kg_corr_cmd_formal
add -assert p_wait_bound -if rst_n kg_corr_cmd_formal
add -assert p_bus_load -if rst_n kg_corr_cmd_formal
add -assert p_bus_hold -if rst_n kg_corr_cmd_formal
add -assert p_bus_source -if rst_n kg_corr_cmd_formal
add -assert p_conserve -if rst_n kg_corr_cmd_formal
add -assert p_drop -if rst_n kg_corr_cmd_formal
add -assert h_turn -if rst_n kg_corr_cmd_formal
add -assert h_waiting -if rst_n kg_corr_cmd_formal
add -assert h_wait -if rst_n kg_corr_cmd_formal
prep -top kg_corr_cmd_formal

[files]
../../rtl/pkg/kg_pkg.sv
../../rtl/corr/kg_corr_cmd.sv
kg_corr_cmd_formal.sv
