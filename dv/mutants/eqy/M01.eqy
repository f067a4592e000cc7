# M01 widens the P issue of an update from steps 4 to 6 to every step from 4 to the
# select step. The extra products carry the P tag. Digit 3 products land in prod_hi_q
# after P was taken at step 9. The extra digit 2 product rewrites pa_mag_q in the cycle
# after select from the same mag_q and prop_gain_q, and a request taken in that cycle or
# later reloads pa_mag_q from p_last_q before anything reads it. The leftovers of steps
# 11 and 12 land before the next operation's own digit 0.
#
# With the whole unit collected into one partition, eqy keeps every register of both
# designs and compares each matched signal in every cycle. We leave unmatched the digit
# and issue logic, the multiplier pipeline with its tags, the product registers, the
# shift tests and pa_mag_q with the switch sums that read it while idle. These differ in
# reachable states, or are equal only because the same product is formed twice. The
# sequencer stays matched and compared.
#
# k-induction cannot close this proof at any depth. The x-propagation model lets a gold
# register such as busy_q hold x for as long as no reset or request comes, and the miter
# does not compare a bit that is x in gold. Turning xprop off does not help, because the
# miter then accepts any gate bit wherever the gold bit is 0. ABC therefore merges the
# equal registers with scorr and runs PDR on the rest. PDR has not yet closed the outputs
# fed by b_mag_q and pa_mag_q, so make mutants does not run this proof.
[match *]
# issue and digit logic
gold-nomatch u_dut.issue_valid
gold-nomatch u_dut.issue_second
gold-nomatch u_dut.issue_digit
gold-nomatch u_dut.issue_mag
gold-nomatch u_dut.digit_in
gold-nomatch u_dut.digit_sum
gold-nomatch u_dut.mag_carry_q

# multiplier pipeline and tags
gold-nomatch u_dut.mul_valid_q
gold-nomatch u_dut.mul_second_q
gold-nomatch u_dut.mul_digit_q
gold-nomatch u_dut.mul_a_q
gold-nomatch u_dut.mul_b_q
gold-nomatch u_dut.product_q
gold-nomatch u_dut.product_valid_q
gold-nomatch u_dut.product_second_q
gold-nomatch u_dut.product_digit_q

# product assembly
gold-nomatch u_dut.prod_lo_q
gold-nomatch u_dut.prod_hi_q
gold-nomatch u_dut.prod_mid_q
gold-nomatch u_dut.prod_carry_q
gold-nomatch u_dut.prod_lo_sum
gold-nomatch u_dut.prod

# shift and saturation
gold-nomatch u_dut.shift_valid_q
gold-nomatch u_dut.shift_second_q
gold-nomatch u_dut.shift_integ
gold-nomatch u_dut.shift_amount
gold-nomatch u_dut.shift_low
gold-nomatch u_dut.p_over
gold-nomatch u_dut.i_upper
gold-nomatch u_dut.i_top
gold-nomatch u_dut.i_rest
gold-nomatch u_dut.i_nonzero

# P and its idle readers
gold-nomatch u_dut.pa_mag_q
gold-nomatch u_dut.switch_lo_sum
gold-nomatch u_dut.switch_hi_sum
gold-nomatch u_dut.switch_top

[collect *]
group *

[strategy pdr]
use sby
engine abc scorr; dc2; pdr
