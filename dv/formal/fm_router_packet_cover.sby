# Router: a body flit of the watched VC leaves while flits wait, 8 cycles
[options]
mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fm_router_formal -G CHECK_CREDIT=0 fm_pkg.sv fm_clock_gate.sv fm_rr_arbiter.sv fm_router_allocator.sv fm_router.sv fm_router_formal.sv
prep -top fm_router_formal
script fm_gated_clocks.ys

[files]
fm_gated_clocks.ys
fm_router_formal.sv
fm_reset_first.svh
../../rtl/pkg/fm_pkg.sv
../../rtl/common/fm_clock_gate.sv
../../rtl/common/fm_rr_arbiter.sv
../../rtl/mesh/fm_router_allocator.sv
../../rtl/mesh/fm_router.sv
