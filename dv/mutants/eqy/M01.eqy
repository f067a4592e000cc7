# M01 widens the second-product issue of an update to every step from 4 to the select
# step. The extra products enter the multiplier pipeline with the P tag and land in the
# product and P registers after the P of the update has been taken, and a new request
# reloads P before it reads it. The sequencer, the multiplier pipeline with its tags and
# the product and P registers are left unmatched. Every other register is a cut point,
# free in each cycle.
#
# A start-state difference in the sequencer shows at a port within 16 cycles, the length
# of a full step count, so the induction depth is 18. It is not run by make mutants.
[match *]
gold-nomatch u_dut.busy_q
gold-nomatch u_dut.step_q
gold-nomatch u_dut.op_q
gold-nomatch u_dut.mag_carry_q
gold-nomatch u_dut.mul_valid_q
gold-nomatch u_dut.mul_second_q
gold-nomatch u_dut.mul_digit_q
gold-nomatch u_dut.mul_a_q
gold-nomatch u_dut.mul_b_q
gold-nomatch u_dut.product_q
gold-nomatch u_dut.product_valid_q
gold-nomatch u_dut.product_second_q
gold-nomatch u_dut.product_digit_q
gold-nomatch u_dut.prod_lo_q
gold-nomatch u_dut.prod_hi_q
gold-nomatch u_dut.prod_mid_q
gold-nomatch u_dut.prod_carry_q
gold-nomatch u_dut.shift_valid_q
gold-nomatch u_dut.shift_second_q
gold-nomatch u_dut.pa_mag_q

[collect *]
group *

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 18
