[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top hrt_formal_commit hrt_pkg.sv hrt_config_pkg.sv hrt_config_shadow.sv hrt_config_active.sv hrt_config_regs.sv hrt_config_check.sv hrt_config_port.sv hrt_config.sv hrt_formal_commit.sv
hierarchy -top hrt_formal_commit
proc
flatten
opt_clean
prep -top hrt_formal_commit

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_config_pkg.sv
../../rtl/hrt_config_shadow.sv
../../rtl/hrt_config_active.sv
../../rtl/hrt_config_regs.sv
../../rtl/hrt_config_check.sv
../../rtl/hrt_config_port.sv
../../rtl/hrt_config.sv
hrt_formal_commit.sv
