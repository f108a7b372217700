rtl/fe/kg_fe_notch_pkg.sv
rtl/fe/kg_fe_capture.sv
rtl/fe/kg_fe_blank.sv
rtl/fe/kg_fe_dc.sv
rtl/fe/kg_fe_hist.sv
rtl/fe/kg_fe_agc.sv
rtl/fe/kg_fe_decim.sv
rtl/fe/kg_fe_notch.sv
rtl/fe/kg_fe.sv
