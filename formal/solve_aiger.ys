# Solver to AIGER for the sequential equivalence check

# Elaborate and flatten
hierarchy -top lv_solve_ports
proc
flatten
opt -full
memory -nomap
opt_clean

# Lower to single-bit gates and registers
memory_map
opt -full
techmap
opt -fast
dffunmap

# Start every register at 0 and tie off what nothing drives
setundef -undriven -zero
setundef -init -zero
aigmap
opt_clean
stat
