rtl/hrt_pkg.sv
rtl/hrt_config_pkg.sv
rtl/hrt_pi_loop.sv
rtl/hrt_rail_model.sv
rtl/hrt_rail_rank.sv
rtl/hrt_rail_loop.sv
rtl/hrt_rail_guard.sv
rtl/hrt_config_shadow.sv
rtl/hrt_config_active.sv
rtl/hrt_config_regs.sv
dv/unit/rail_guard/tb_hrt_rail_guard.sv
