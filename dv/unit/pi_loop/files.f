+incdir+dv/unit
rtl/hrt_pkg.sv
rtl/hrt_pi_loop.sv
dv/unit/pi_loop/tb_hrt_pi_loop.sv
