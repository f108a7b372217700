rtl/meas/kg_timebase.sv
rtl/meas/kg_meas_valid.sv
rtl/meas/kg_meas_snap.sv
rtl/meas/kg_meas.sv
