fm_top.sv
