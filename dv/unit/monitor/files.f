rtl/hrt_pkg.sv
rtl/hrt_ram_sp.sv
rtl/hrt_monitor_log.sv
rtl/hrt_monitor_counters.sv
rtl/hrt_monitor.sv
dv/unit/monitor/tb_hrt_monitor.sv
