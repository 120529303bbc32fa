# Row m07 against the unchanged configuration check. Run from the repository
# root after scripts/mutants_run.py -i m07, which leaves the mutated copy in
# build/mutants/m07.
[gold]
read_slang rtl/hrt_pkg.sv rtl/hrt_config_check.sv dv/mutants/check_wrap.sv --top check_wrap
prep -top check_wrap
flatten
async2sync

[gate]
read_slang rtl/hrt_pkg.sv build/mutants/m07/rtl/hrt_config_check.sv dv/mutants/check_wrap.sv --top check_wrap
prep -top check_wrap
flatten
async2sync

# Internal state stays unmatched, so the proof is sequential from reset
[match *]
gold-nomatch u_check.*
gate-nomatch u_check.*
gold-nomatch first_q
gate-nomatch first_q

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
