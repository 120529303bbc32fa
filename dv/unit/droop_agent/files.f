rtl/hrt_pkg.sv
rtl/hrt_droop_agent.sv
dv/unit/droop_agent/tb_hrt_droop_agent.sv
