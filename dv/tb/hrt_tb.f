+incdir+dv/tests/top
+incdir+dv/tb
dv/tb/hrt_ref_pkg.sv
dv/tb/hrt_apb_master.sv
dv/tb/hrt_core_model.sv
dv/tb/hrt_pdn_model.sv
dv/tb/hrt_vr_model.sv
dv/tb/hrt_rc_thermal.sv
dv/tb/hrt_thermal_model.sv
dv/tb/hrt_tb.sv
