# Power controller Q-channel, reset sequencing and clock-gate rules, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fm_power_formal fm_pkg.sv fm_power.sv fm_power_formal.sv
prep -top fm_power_formal

[files]
fm_power_formal.sv
../../rtl/pkg/fm_pkg.sv
../../rtl/cluster/fm_power.sv
