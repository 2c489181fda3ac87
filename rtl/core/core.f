fm_core_pkg.sv
fm_core_expand.sv
fm_core_decode.sv
fm_core_vdecode.sv
fm_core_bht.sv
fm_core_regfile.sv
fm_core_alu.sv
fm_core_mul.sv
fm_core_div.sv
fm_core_pmp.sv
fm_core_fetch.sv
fm_core_lsu.sv
fm_core_vorder.sv
fm_core_csr.sv
fm_core_hazard.sv
fm_core_execute.sv
fm_core_memory.sv
fm_core_writeback.sv
fm_core_trace.sv
fm_core.sv
