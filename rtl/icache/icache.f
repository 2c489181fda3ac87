fm_icache.sv
