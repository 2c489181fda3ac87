fm_packet_mux.sv
fm_l2.sv
fm_axi_bridge.sv
fm_memtile.sv
