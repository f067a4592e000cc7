# M08 sets est_ready_q to 1 on reset and clear. The flag is read only in IDLE, where a
# pending freeze is served first unless a block is closing, and a tick is pending only if
# it came after the freeze cycle. Both need ticks two cycles apart around the freeze, which
# the shell drops (MIN_TICK_GAP). The freeze, tick and block-close control, the close
# pipeline of the block accumulator and the shell's tick gap counter are left unmatched.
# The engine state is a cut point like every other register, which only widens the
# behaviour the proof has to cover.
#
# k-induction cannot close this proof, because a start state with a pending tick and no
# freeze keeps for any number of cycles, so it runs PDR. It is not run by make mutants.
[match *]
gold-nomatch gap_q
gold-nomatch u_dut.est_ready_q
gold-nomatch u_dut.tick_pending_q
gold-nomatch u_dut.freeze_pending_q
gold-nomatch u_dut.frozen_q
gold-nomatch u_dut.block_pending_q
gold-nomatch u_dut.u_block.close1_q
gold-nomatch u_dut.u_block.close2_q
gold-nomatch u_dut.u_block.block_valid

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
