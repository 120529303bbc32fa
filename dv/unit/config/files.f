rtl/hrt_pkg.sv
rtl/hrt_config_pkg.sv
rtl/hrt_config_shadow.sv
rtl/hrt_config_active.sv
rtl/hrt_config_regs.sv
rtl/hrt_config_check.sv
rtl/hrt_config_port.sv
rtl/hrt_config.sv
rtl/hrt_sequencer.sv
dv/tb/hrt_apb_master.sv
dv/unit/config/tb_hrt_config.sv
