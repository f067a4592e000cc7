# M09 sets the reset value of s1_grid_ns_eq to 1. The flag is read only through grid_hit,
# which also needs s1_valid, and reset clears s1_valid in the same branch. Both registers
# are left unmatched so that the proof follows them together. The whole unit is one
# partition, so every other register is kept in both designs and compared in every cycle.
# A start-state difference reaches a port within two cycles, so depth 4 is ample.
[match *]
gold-nomatch u_dut.s1_grid_ns_eq
gold-nomatch u_dut.s1_valid

[collect *]
group *

[strategy induction]
use sby
engine smtbmc yices
depth 4
