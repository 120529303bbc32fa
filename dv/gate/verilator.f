// The testbench checks its own assertions and waits on delays and events, as in the RTL runs
--assert
--timing
// A synthesized netlist draws width, unused and naming warnings by the thousand, none of which stops a simulation
-Wno-fatal
-Wno-lint
-Wno-style
// Every flop starts from a random value, so the test only passes if reset sets what it must
--x-assign unique
--x-initial unique
// The scripts read the time and peak memory of every stage from the statistics file
--stats
// Lifetime analysis took 163 of the 223 s that Verilator spent on the testbench alone, and it only removes dead assignments
-fno-life
-fno-life-post
// Every output file includes the model header, which grows with the netlist, so fewer and larger files compile faster
--output-split 20000
--output-split-cfuncs 20000
