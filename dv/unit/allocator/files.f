rtl/hrt_pkg.sv
rtl/hrt_divider.sv
rtl/hrt_allocator_search.sv
rtl/hrt_allocator_bank.sv
rtl/hrt_allocator.sv
dv/unit/allocator/tb_hrt_allocator.sv
