fm_memtile.sv
