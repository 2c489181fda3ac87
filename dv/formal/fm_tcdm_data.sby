# Crossbar data order through one symbolic word, k-induction
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fm_tcdm_formal fm_pkg.sv fm_clock_gate.sv fm_tcdm_sram_formal.sv fm_tcdm_bank.sv fm_tcdm_reservation.sv fm_tcdm.sv fm_tcdm_formal.sv
prep -top fm_tcdm_formal
script fm_gated_clocks.ys

[files]
fm_gated_clocks.ys
fm_tcdm_formal.sv
fm_reset_first.svh
../../rtl/pkg/fm_pkg.sv
../../rtl/common/fm_clock_gate.sv
fm_tcdm_sram_formal.sv
../../rtl/cluster/fm_tcdm_bank.sv
../../rtl/cluster/fm_tcdm_reservation.sv
../../rtl/cluster/fm_tcdm.sv
