fm_debug_pkg.sv
fm_debug_sba.sv
fm_debug.sv
fm_apb_regs.sv
fm_top.sv
