[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top hrt_formal_sequencer hrt_pkg.sv hrt_sequencer.sv hrt_formal_sequencer.sv
prep -top hrt_formal_sequencer

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_sequencer.sv
hrt_formal_sequencer.sv
