# Row m12 against the unchanged leakage interpolation. scripts/mutants_run.py sets
# @gold@ to the repository and @gate@ to the mutated copy.
[gold]
read_slang @gold@/rtl/hrt_pkg.sv @gold@/rtl/hrt_estimator_leakage.sv --top hrt_estimator_leakage
prep -top hrt_estimator_leakage
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w hrt_estimator_leakage

[gate]
read_slang @gold@/rtl/hrt_pkg.sv @gate@/rtl/hrt_estimator_leakage.sv --top hrt_estimator_leakage
prep -top hrt_estimator_leakage
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w hrt_estimator_leakage

# The index, its successor and the valid bit that qualifies their use stay
# unmatched, so their partition is proved from reset over the pipeline
[match *]
gold-nomatch t_index0
gate-nomatch t_index0
gold-nomatch valid0
gate-nomatch valid0
gold-nomatch t_next
gate-nomatch t_next

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
