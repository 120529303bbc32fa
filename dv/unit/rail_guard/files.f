rtl/hrt_pkg.sv
rtl/hrt_pi_loop.sv
rtl/hrt_rail_guard.sv
dv/unit/rail_guard/tb_hrt_rail_guard.sv
