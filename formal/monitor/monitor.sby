[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top hrt_formal_monitor hrt_pkg.sv hrt_ram_sp.sv hrt_monitor_log.sv hrt_monitor_counters.sv hrt_monitor.sv hrt_formal_monitor.sv
prep -top hrt_formal_monitor

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_ram_sp.sv
../../rtl/hrt_monitor_log.sv
../../rtl/hrt_monitor_counters.sv
../../rtl/hrt_monitor.sv
hrt_formal_monitor.sv
