# Power controller Q-channel, reset sequencing and clock-gate rules at the real drain limit of 4096 cycles, k-induction depth 4
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fm_power_formal fm_pkg.sv fm_power.sv fm_power_formal.sv
prep -top fm_power_formal

[files]
fm_power_formal.sv
../../rtl/pkg/fm_pkg.sv
../../rtl/cluster/fm_power.sv
