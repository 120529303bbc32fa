# Row m07 against the unchanged configuration check. scripts/mutants_run.py
# sets @gold@ to the repository and @gate@ to the mutated copy.
[gold]
read_slang @gold@/rtl/hrt_pkg.sv @gold@/rtl/hrt_config_check.sv @gold@/dv/mutants/check_wrap.sv --top check_wrap
prep -top check_wrap
flatten
async2sync

[gate]
read_slang @gold@/rtl/hrt_pkg.sv @gate@/rtl/hrt_config_check.sv @gold@/dv/mutants/check_wrap.sv --top check_wrap
prep -top check_wrap
flatten
async2sync

# Internal state stays unmatched, so the proof is sequential from reset. The
# rail stage registers are matched first, which keeps their multipliers out
# of that proof, and are proved equal in their own partitions.
[match *]
gold-match u_check.recip_1
gold-match u_check.current_room_1
gold-match u_check.low_2
gold-match u_check.high_2
gold-match u_check.rail_room_2
gold-match u_check.core_share_3
gold-match u_check.rail_room_3
gold-nomatch u_check.*
gate-nomatch u_check.*
gold-nomatch first_q
gate-nomatch first_q

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
