fm_apb_regs.sv
fm_top.sv
