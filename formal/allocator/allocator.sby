[options]
mode prove
depth 4
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top hrt_formal_allocator hrt_pkg.sv hrt_allocator_bank.sv hrt_allocator.sv hrt_formal_divider_model.sv hrt_formal_search_model.sv hrt_formal_allocator.sv
hierarchy -top hrt_formal_allocator
proc
cutpoint hrt_formal_allocator/w:*u_divider.pick hrt_formal_allocator/w:u_alloc.u_search.pick hrt_formal_allocator/w:u_alloc.u_search.finish
prep -top hrt_formal_allocator

[files]
../../rtl/hrt_pkg.sv
../../rtl/hrt_allocator_bank.sv
../../rtl/hrt_allocator.sv
hrt_formal_divider_model.sv
hrt_formal_search_model.sv
hrt_formal_allocator.sv
