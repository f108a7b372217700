[tasks]
run
errors
reach

[options]
run: mode prove
run: depth 12
errors: mode bmc
errors: depth 15
reach: mode cover
reach: depth 15

[engines]
run: smtbmc bitwuzla
errors: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
# One read, so that the harness can name kg_host_ring's registers in its
# helper invariants. The properties are wires of the harness, added here as
# assumptions and assertions, because the read leaves out every SVA.
read_slang --ignore-assertions --top kg_host_ring_formal kg_pkg.sv kg_ram_dp.sv kg_fifo.sv kg_host_ring.sv kg_host_ring_formal.sv
add -assume q_reset_first kg_host_ring_formal
add -assume q_setup_fixed kg_host_ring_formal
add -assume q_setup_legal kg_host_ring_formal
add -assume q_records_zero kg_host_ring_formal
add -assume q_grant_room kg_host_ring_formal
add -assume q_pop_offered kg_host_ring_formal
add -assume q_done_ready kg_host_ring_formal
run: add -assume q_enable_fixed kg_host_ring_formal
run: add -assume q_resp_okay kg_host_ring_formal
~reach: add -assert p_first_head -if rst_n kg_host_ring_formal
~reach: add -assert p_data_in_order -if rst_n kg_host_ring_formal
~reach: add -assert p_no_overwrite -if rst_n kg_host_ring_formal
~reach: add -assert p_head_after_data -if rst_n kg_host_ring_formal
run: add -assert p_no_drop_kind -if rst_n kg_host_ring_formal
errors: add -assert p_drop_stopped -if rst_n kg_host_ring_formal
~reach: add -assert p_halt_status -if rst_n kg_host_ring_formal
~reach: add -assert p_no_head_after_error -if rst_n kg_host_ring_formal
~reach: add -assert p_data_after_error -if rst_n kg_host_ring_formal
~reach: add -assert p_drop_halted -if rst_n kg_host_ring_formal
~reach: add -assert p_restart_quiet -if rst_n kg_host_ring_formal
~reach: add -assert p_running_rise -if rst_n kg_host_ring_formal
~reach: add -assert p_busy_quiet -if rst_n kg_host_ring_formal
run: add -assert h_idle_start -if rst_n kg_host_ring_formal
run: add -assert h_first_head -if rst_n kg_host_ring_formal
run: add -assert h_indices -if rst_n kg_host_ring_formal
run: add -assert h_queue -if rst_n kg_host_ring_formal
run: add -assert h_plan -if rst_n kg_host_ring_formal
run: add -assert h_request -if rst_n kg_host_ring_formal
reach: add -cover c_data_after_error -if rst_n kg_host_ring_formal
reach: add -cover c_restart_data -if rst_n kg_host_ring_formal
prep -top kg_host_ring_formal

[files]
../../rtl/pkg/kg_pkg.sv
../../rtl/common/kg_ram_dp.sv
../../rtl/common/kg_fifo.sv
../../rtl/host/kg_host_ring.sv
kg_host_ring_formal.sv
