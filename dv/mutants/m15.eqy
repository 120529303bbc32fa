# Row m15 against the unchanged calibration. scripts/mutants_run.py sets
# @gold@ to the repository and @gate@ to the mutated copy.
[gold]
read_slang @gold@/rtl/hrt_pkg.sv @gold@/rtl/hrt_divider.sv @gold@/rtl/hrt_calibration_rail.sv @gold@/rtl/hrt_calibration.sv --top hrt_calibration
prep -top hrt_calibration
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w hrt_calibration

[gate]
read_slang @gold@/rtl/hrt_pkg.sv @gold@/rtl/hrt_divider.sv @gate@/rtl/hrt_calibration_rail.sv @gold@/rtl/hrt_calibration.sv --top hrt_calibration
prep -top hrt_calibration
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w hrt_calibration

# The energy sample, the divider's start and dividend, the valid flag and the
# stage chain that qualify its use stay unmatched, so their partition is
# proved from reset over the 12 stages. With the start matched, the divider's
# registers took it as a free input and failed at the first step.
[match *]
gold-nomatch g_rail*energy
gate-nomatch g_rail*energy
gold-nomatch g_rail*u_divider.dividend_i
gate-nomatch g_rail*u_divider.dividend_i
gold-nomatch g_rail*u_divider.start_i
gate-nomatch g_rail*u_divider.start_i
gold-nomatch g_rail*enable
gate-nomatch g_rail*enable
gold-nomatch stage
gate-nomatch stage
gold-nomatch g_rail*stage_i
gate-nomatch g_rail*stage_i

# Partitions cut at matched registers are the same logic on both sides
[strategy simple]
use sat
depth 2

[strategy sby]
use sby
depth 14
engine smtbmc bitwuzla
