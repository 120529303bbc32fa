rtl/hrt_pkg.sv
rtl/hrt_pi_loop.sv
rtl/hrt_rail_model.sv
rtl/hrt_rail_rank.sv
rtl/hrt_rail_loop.sv
rtl/hrt_rail_guard.sv
rtl/hrt_limit_sample.sv
rtl/hrt_limit_package.sv
rtl/hrt_limit_controller.sv
rtl/hrt_thermal_levels.sv
rtl/hrt_thermal_limiter.sv
dv/unit/thermal/tb_hrt_thermal_limiter.sv
