rtl/trk/kg_loop_coef_pkg.sv
rtl/trk/kg_lock_table_pkg.sv
rtl/trk/kg_lock_pkg.sv
rtl/trk/kg_loop.sv
rtl/trk/kg_lock_est.sv
rtl/trk/kg_lock_req.sv
rtl/trk/kg_lock_cond.sv
rtl/trk/kg_lock_fsm.sv
rtl/trk/kg_lock_fll.sv
rtl/trk/kg_lock_chan.sv
rtl/trk/kg_lock_mag.sv
rtl/trk/kg_lock.sv
rtl/trk/kg_handover.sv
