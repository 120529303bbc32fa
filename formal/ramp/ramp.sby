[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top hrt_formal_ramp hrt_pkg.sv hrt_ramp_pkg.sv hrt_ramp_blame.sv hrt_ramp_reclaim.sv hrt_ramp_grant.sv hrt_ramp_clamp.sv hrt_ramp_limiter.sv hrt_formal_ramp.sv
hierarchy -top hrt_formal_ramp
proc
cutpoint hrt_formal_ramp/w:u_ramp.u_grant.room hrt_formal_ramp/w:u_ramp.u_grant.allowance_left hrt_formal_ramp/w:u_ramp.u_grant.pair_request hrt_formal_ramp/w:u_ramp.u_reclaim.ramp_slack_sum
flatten
prep -top hrt_formal_ramp

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_ramp_pkg.sv
../../rtl/hrt_ramp_blame.sv
../../rtl/hrt_ramp_reclaim.sv
../../rtl/hrt_ramp_grant.sv
../../rtl/hrt_ramp_clamp.sv
../../rtl/hrt_ramp_limiter.sv
hrt_formal_ramp.sv
