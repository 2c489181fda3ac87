# Flattens one cluster around its clock gates for syn/gating_bits.py
blackbox fm_fakeram_1rw* fake*
hierarchy -top fm_cluster
setattr -mod -set keep_hierarchy 1 fm_clock_gate*
proc
flatten
opt_clean
memory -nomap
opt_clean
