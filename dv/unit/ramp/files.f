rtl/hrt_pkg.sv
rtl/hrt_ramp_pkg.sv
rtl/hrt_ramp_blame.sv
rtl/hrt_ramp_reclaim.sv
rtl/hrt_ramp_grant.sv
rtl/hrt_ramp_clamp.sv
rtl/hrt_ramp_limiter.sv
dv/unit/ramp/tb_hrt_ramp_limiter.sv
