[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top hrt_formal_divider hrt_divider.sv hrt_formal_divider.sv
prep -top hrt_formal_divider

[files]
../../rtl/hrt_divider.sv
hrt_formal_divider.sv
