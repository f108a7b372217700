[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
# One read, so that the harness can name kg_nco's registers in its helper
# invariants. The properties are wires of the harness, added here as
# assumptions and assertions, because the read leaves out every SVA.
read_slang --ignore-assertions --top kg_nco_formal kg_pkg.sv kg_nco_tapset.sv kg_nco.sv kg_nco_formal.sv
add -assume q_reset_first kg_nco_formal
add -assume q_config_fixed kg_nco_formal
add -assume q_load_legal kg_nco_formal
add -assume q_slew_legal kg_nco_formal
add -assert p_accept_cycle -if rst_n kg_nco_formal
add -assert p_prep -if rst_n kg_nco_formal
add -assert p_active -if rst_n kg_nco_formal
add -assert p_gen -if rst_n kg_nco_formal
add -assert p_stale_count -if rst_n kg_nco_formal
add -assert p_late_count -if rst_n kg_nco_formal
add -assert p_used_ready -if rst_n kg_nco_formal
add -assert p_stop_wins -if rst_n kg_nco_formal
add -assert p_load_wins -if rst_n kg_nco_formal
add -assert p_used_restart -if rst_n kg_nco_formal
add -assert p_used_active -if rst_n kg_nco_formal
add -assert p_used_gen -if rst_n kg_nco_formal
add -assert p_used_tick -if rst_n kg_nco_formal
add -assert p_used_rates -if rst_n kg_nco_formal
add -assert p_load_state -if rst_n kg_nco_formal
add -assert p_carrier_phase -if rst_n kg_nco_formal
add -assert p_code_phase -if rst_n kg_nco_formal
add -assert p_code_move -if rst_n kg_nco_formal
add -assert p_epoch_end -if rst_n kg_nco_formal
add -assert h_stage -if rst_n kg_nco_formal
add -assert h_pending -if rst_n kg_nco_formal
add -assert h_load_ready -if rst_n kg_nco_formal
add -assert h_advanced -if rst_n kg_nco_formal
add -assert h_code -if rst_n kg_nco_formal
prep -top kg_nco_formal

[files]
../../rtl/pkg/kg_pkg.sv
../../rtl/corr/kg_nco_tapset.sv
../../rtl/corr/kg_nco.sv
kg_nco_formal.sv
