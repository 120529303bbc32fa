# Row m24 against the unchanged allocator bank. scripts/mutants_run.py sets
# @gold@ to the repository and @gate@ to the mutated copy.
[gold]
read_slang @gold@/rtl/hrt_pkg.sv @gold@/rtl/hrt_allocator_bank.sv @gold@/dv/mutants/bank_wrap.sv --top bank_wrap
prep -top bank_wrap
flatten
async2sync

[gate]
read_slang @gold@/rtl/hrt_pkg.sv @gate@/rtl/hrt_allocator_bank.sv @gold@/dv/mutants/bank_wrap.sv --top bank_wrap
prep -top bank_wrap
flatten
async2sync

# The valid chain, the sum flags and the reset stay unmatched, so their
# partition is proved from reset over the pipeline
[match *]
gold-nomatch first_q
gate-nomatch first_q
gold-nomatch u_bank.*valid*
gate-nomatch u_bank.*valid*
gold-nomatch u_bank.*sum_q
gate-nomatch u_bank.*sum_q
gold-nomatch *valid
gate-nomatch *valid
gold-nomatch busy
gate-nomatch busy

# Partitions cut at matched registers are the same logic on both sides
[strategy simple]
use sat
depth 2

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
