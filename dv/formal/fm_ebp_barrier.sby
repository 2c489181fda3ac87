# Barrier release and barrier events, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fm_ebp_formal fm_pkg.sv fm_clock_gate.sv fm_ebp.sv fm_ebp_formal.sv
prep -top fm_ebp_formal
script fm_gated_clocks.ys

[files]
fm_gated_clocks.ys
fm_ebp_formal.sv
fm_reset_first.svh
../../rtl/pkg/fm_pkg.sv
../../rtl/common/fm_clock_gate.sv
../../rtl/cluster/fm_ebp.sv
