fm_vector.sv
fm_nlu.sv
