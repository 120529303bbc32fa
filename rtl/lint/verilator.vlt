`verilator_config

// The package describes the whole die, and some of its constants and enum
// members are used only by the testbench or the documentation.
lint_off -rule UNUSEDPARAM -file "*rtl/hrt_pkg.sv"

// The field abort of hrt_seq_t is renamed by Verilator in its C++ output, so
// the match with a C++ word is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/hrt_pkg.sv" -match "*'abort'*"

// The ASAP7 RAM macro model is an empty blackbox from the platform, so its
// outputs have no driver and its inputs no load.
lint_off -rule UNDRIVEN -file "*/fakeram7_128x64.sv"
lint_off -rule UNUSEDSIGNAL -file "*/fakeram7_128x64.sv"
lint_off -rule DECLFILENAME -file "*/fakeram7_128x64.sv"
