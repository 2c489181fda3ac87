../pkg/fm_pkg.sv
../pkg/fm_nlu_tables_pkg.sv
fm_clock_gate.sv
fm_sram_1rw.sv
fm_regfile_1r1w.sv
fm_fifo.sv
fm_gated_fifo.sv
fm_rr_arbiter.sv
