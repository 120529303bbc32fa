--assert
--timing
-Wno-fatal
-Wno-lint
-Wno-style
--x-assign unique
--x-initial unique
--stats
// Lifetime analysis took 163 of the 223 s that Verilator spent on the testbench alone, and it only removes dead assignments
-fno-life
-fno-life-post
// Every output file includes the model header, which grows with the netlist, so fewer and larger files compile faster
--output-split 20000
--output-split-cfuncs 20000
-CFLAGS -O0
