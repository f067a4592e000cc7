# Checks the rewrite in the [script] of M01.eqy against each design on its own. Gold
# defines UNCUT, so it reads product_q and pa_mag_q directly, and gate is the same design
# after the rewrite. The unit's own product_q is left unmatched, so the product partition
# holds the register and the cut copy together, and the rest is collected into one
# partition that reads the product at its cut point. That partition must also show that
# pa_window covers every read of pa_mag_q (steps 10 and 11 of an update, steps 6, 7, 9
# and 10 of a switch).
#
# The product partition must show that the product of the operands masked with live_q
# equals the unmasked product whenever live_q is set. ABC's iprove proves this lemma on
# its own, as a combinational miter, in about 4 s. This check has not been run on the
# present loop filter. On the loop filter before the smoothed-input switch, with the same
# product rewrite, the product partition did not decide: PDR timed out after 120 s, and
# k-induction with yices did not finish before the runner's time-out of 600 s. After the
# smtbmc time-out sby reports TIMEOUT but does not return, so the job ends at the
# runner's --proof-timeout.
[gold]
verilog_defaults -add -D UNCUT

[match *]
gold-nomatch core.u_dut.product_q
gold-nomatch product_raw

[collect *]
group /(?!(product_used|core\.u_dut\.product_q\.i)$).*/

[strategy pdr]
use sby
engine abc scorr; dc2; pdr
timeout 120

[strategy smt]
use sby
engine smtbmc yices
depth 4
timeout 120
