# Barrier release and barrier events, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fm_ebp_formal fm_pkg.sv fm_clock_gate_formal.sv fm_ebp.sv fm_ebp_formal.sv
prep -top fm_ebp_formal

[files]
fm_clock_gate_formal.sv
fm_ebp_formal.sv
../../rtl/pkg/fm_pkg.sv
../../rtl/cluster/fm_ebp.sv
