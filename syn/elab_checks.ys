# Structural checks after read_slang: latches, loops, undriven and multiply driven nets
hierarchy -check -top fm_top
proc
opt_clean

# The clock-gate wrapper holds the only intended latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u fm_clock_gate*/* %d

check -assert
stat
