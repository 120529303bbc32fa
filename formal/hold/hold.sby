[tasks]
prove

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top hrt_formal_hold hrt_pkg.sv hrt_droop_agent.sv hrt_formal_hold.sv
prep -top hrt_formal_hold

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_droop_agent.sv
hrt_formal_hold.sv
