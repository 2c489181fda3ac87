# Gated-clock model of the proofs against plain clock enables, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fm_clock_gate_model_formal fm_clock_gate.sv fm_clock_gate_model_formal.sv
prep -top fm_clock_gate_model_formal
script fm_gated_clocks.ys

[files]
fm_gated_clocks.ys
fm_clock_gate_model_formal.sv
../../rtl/common/fm_clock_gate.sv
