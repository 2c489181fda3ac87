# Power controller: every handshake outcome and unit gating reached, 24 cycles
# The drain limit is cut to 6 cycles so that a deny at the limit fits the depth.
[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fm_power_formal -G DRAIN_LIMIT=6 fm_pkg.sv fm_power.sv fm_power_formal.sv
prep -top fm_power_formal

[files]
fm_power_formal.sv
../../rtl/pkg/fm_pkg.sv
../../rtl/cluster/fm_power.sv
