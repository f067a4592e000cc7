# M03 makes the default of issue_last 1. issue_last reaches a port only through
# adjust_last[4] with adjust_valid[4], and the issue stage assigns issue_last in the one
# branch that sets issue_valid and issue_adjust together. The issue flags and the adjust
# pipeline are left unmatched so that the proof follows them as one. The whole unit is
# one partition, so every other register is kept in both designs and compared in every
# cycle.
#
# A difference in the start state of an induction step takes up to six cycles to reach
# resp_valid (issue, four adjust stages, the response register), so depth 7 closes it.
# At depth 5 the step fails on exactly that path.
[match *]
gold-nomatch u_dut.issue_valid
gold-nomatch u_dut.issue_adjust
gold-nomatch u_dut.issue_last
gold-nomatch u_dut.adjust_valid
gold-nomatch u_dut.adjust_last

[collect *]
group *

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 7
