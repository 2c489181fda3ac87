# Loops and drivers across module boundaries, on the flattened design
flatten
opt_clean
check -assert
stat
