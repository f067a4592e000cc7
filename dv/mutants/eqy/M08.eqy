# M08 sets est_ready_q to 1 on reset and clear. The flag is read only in IDLE, by the tick
# branch and by the tick_pending_q clear, and both come after a pending freeze, whose own
# branch writes est_ready_q to 0 in both designs. A tick becomes pending only while frozen,
# and the freeze branch is passed over only while a block is closing. A block still closes
# after a frozen tick only if a tick was accepted one or two cycles before it, and the shell
# drops ticks closer than MIN_TICK_GAP, so the reset value never reaches the engine state.
# With MIN_TICK_GAP at 2 the proof fails on exactly that sequence.
#
# The freeze, tick and block-close control and the shell's gap counter are left unmatched,
# together with every wire name of their nets, because eqy cuts at a matched wire as it
# does at a matched register. Each matched signal is a partition of its own, so only the
# engine state partition holds est_ready_q, and PDR closes it in seconds. k-induction
# cannot, because the step may start with the gold and gate copies of frozen_q apart, and
# they stay apart for any number of cycles while the engine waits on its free inputs.
# make mutants runs it, because M08 is listed in proved.txt.
[match *]
gold-nomatch gap_q
gold-nomatch tick_legal
gold-nomatch ticks.upd_tick
gold-nomatch u_dut.est_ready_q
gold-nomatch u_dut.tick_pending_q
gold-nomatch u_dut.freeze_pending_q
gold-nomatch u_dut.frozen_q
gold-nomatch u_dut.block_pending_q
gold-nomatch u_dut.accept
gold-nomatch u_dut.closing
gold-nomatch u_dut.block_valid
gold-nomatch u_dut.u_block.tick
gold-nomatch u_dut.u_block.close
gold-nomatch u_dut.u_block.closing
gold-nomatch u_dut.u_block.close1_q
gold-nomatch u_dut.u_block.close2_q
gold-nomatch u_dut.u_block.block_valid

# One partition per matched signal, the unused interface fields in one
[collect *]
group csr.*
group /(?!csr\.).*/ \0

[strategy pdr]
use sby
engine abc pdr
