# Router switch allocator: safe grants and a bounded wait, k-induction
[options]
mode prove
depth 22

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top fm_router_allocator_formal fm_rr_arbiter.sv fm_router_allocator.sv fm_router_allocator_formal.sv
prep -top fm_router_allocator_formal

[files]
fm_router_allocator_formal.sv
fm_reset_first.svh
../../rtl/common/fm_rr_arbiter.sv
../../rtl/mesh/fm_router_allocator.sv
