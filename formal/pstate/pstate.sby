[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top hrt_formal_pstate hrt_pkg.sv hrt_actuator_step.sv hrt_actuator_pstate.sv hrt_formal_pstate.sv
prep -top hrt_formal_pstate

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_actuator_step.sv
../../rtl/hrt_actuator_pstate.sv
hrt_formal_pstate.sv
