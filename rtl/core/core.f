fm_core.sv
