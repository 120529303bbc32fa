+incdir+dv/unit
rtl/hrt_pkg.sv
rtl/hrt_sequencer.sv
dv/unit/sequencer/tb_hrt_sequencer.sv
