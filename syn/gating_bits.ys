# Flattens one cluster around its clock gates and vector lanes for syn/gating_bits.py

# Lanes keep their own module, so the register file of a single lane class is
# processed once. The lane instances are composed again in the script.
setattr -mod -set keep_hierarchy 1 fm_clock_gate* fm_vlane*
flatten
opt_clean

# memory -nomap without opt_mem_priority. The lane register file has a write
# port per bit, so the priority pass would run a SAT query per pair of ports
# for many minutes. It only clears write priorities, which the count never
# reads.
opt_mem
opt_mem_feedback
memory_bmux2rom
memory_dff
opt_clean
memory_share
opt_mem_widen
opt_clean
memory_collect
opt_clean
