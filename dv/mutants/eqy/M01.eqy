# M01 widens the P issue of an update from steps 4 to 6 to every step from 4 to the
# select step. The extra products carry the P tag. Digit 3 products land in prod_hi_q
# after P was taken at step 9, and the leftovers of steps 11 and 12 land before the next
# operation's own digit 0. The extra digit 2 product rewrites pa_mag_q in the idle cycle
# after select. Nothing reads pa_mag_q while idle, and every request reloads it from
# p_last_q.
#
# The operand registers of the multiplier differ from step 8 to 13, so neither PDR nor
# the SMT solvers can equate the two 16 x 16 multipliers inside one proof. We rewrite
# both designs in the same way instead, with the unit kept whole inside eq_core:
#
# * product_q reads cut_product_q, the product of the operands masked with live_q, when
#   its operands were issued in a step where the original issues, and the unit's own
#   product otherwise
# * pa_mag_q reads pa_masked, which is pa_mag_q while busy and 0 while idle, while busy,
#   and itself otherwise
#
# Each rewrite picks between two copies of the same value, whatever live_q and busy
# hold, so each design keeps its own behaviour. live_q copies the original issue rule
# from the matched sequencer. mask_a, mask_b and pa_masked are equal in both designs in
# every cycle, so they stay matched, and they cut the proof into three partitions:
# cut_product_q, which both designs form from the same cut points, the sequencer with
# the multiplier pipeline, and the rest of the unit. The comparisons that read pa_mag_q
# while idle (the switch sums and the P terms of the test sums) are left unmatched.
#
# This job passes in about 90 s of wall time. M01.rewrite.eqy checks the rewrite
# against each design, with UNCUT defined in gold so that both registers are read
# directly. That check has not decided for the product, so M01 is not in proved.txt.
[script]
expose -cut w:u_dut.product_q w:u_dut.pa_mag_q
expose w:u_dut.busy_q w:u_dut.step_q w:u_dut.op_q w:u_dut.mul_a_q w:u_dut.mul_b_q
rename -top eq_core
read_verilog -sv <<EOT
module eq_loop_filter (
    input         clk,
    input         rst,
    input         req_valid,
    input  [ 1:0] req_op,
    input         req_track,
    input  [47:0] req_u,
    input  [63:0] req_load,
    input  [287:0] loop_cfg,
    output        resp_valid,
    output [41:0] resp_freq,
    output [63:0] resp_integ,
    output        resp_clamp_hi,
    output        resp_clamp_lo
);
  wire        busy;
  wire [ 3:0] step;
  wire [ 1:0] op;
  wire [15:0] mul_a;
  wire [15:0] mul_b;
  wire [31:0] product_raw;
  wire [31:0] product_used;
  wire [40:0] pa_raw;
  wire [40:0] pa_read;

  eq_core core (
      .clk              (clk),
      .rst              (rst),
      .req_valid        (req_valid),
      .req_op           (req_op),
      .req_track        (req_track),
      .req_u            (req_u),
      .req_load         (req_load),
      .loop_cfg         (loop_cfg),
      .resp_valid       (resp_valid),
      .resp_freq        (resp_freq),
      .resp_integ       (resp_integ),
      .resp_clamp_hi    (resp_clamp_hi),
      .resp_clamp_lo    (resp_clamp_lo),
      .\u_dut.busy_q    (busy),
      .\u_dut.step_q    (step),
      .\u_dut.op_q      (op),
      .\u_dut.mul_a_q   (mul_a),
      .\u_dut.mul_b_q   (mul_b),
      .\u_dut.product_q (product_raw),
      .\u_dut.product_q.i (product_used),
      .\u_dut.pa_mag_q  (pa_raw),
      .\u_dut.pa_mag_q.i (pa_read)
  );

  // Issue rule of the original unit, update 0, switch 2
  wire issue_live = busy ? ((op == 2'd0 && step >= 4'd1 && step <= 4'd6) ||
                            (op == 2'd2 && step <= 4'd5)) :
                           (req_valid && req_op == 2'd2);

  reg live_q;
  reg used_q;
  reg [31:0] cut_product_q;
  wire [15:0] mask_a = live_q ? mul_a : 16'd0;
  wire [15:0] mask_b = live_q ? mul_b : 16'd0;

  always @(posedge clk) begin
    live_q <= issue_live;
    used_q <= live_q;
    cut_product_q <= mask_a * mask_b;
  end

  wire [40:0] pa_masked = busy ? pa_raw : 41'd0;

`ifdef UNCUT
  assign product_used = product_raw;
  assign pa_read = pa_raw;
`else
  assign product_used = used_q ? cut_product_q : product_raw;
  assign pa_read = busy ? pa_masked : pa_raw;
`endif
endmodule
EOT
hierarchy -top eq_loop_filter
proc
flatten
setundef -zero -init
opt_clean

[match *]
# issue and digit logic
gold-nomatch core.u_dut.issue_valid
gold-nomatch core.u_dut.issue_second
gold-nomatch core.u_dut.issue_digit
gold-nomatch core.u_dut.issue_mag
gold-nomatch core.u_dut.digit_in
gold-nomatch core.u_dut.digit_sum
gold-nomatch core.u_dut.mag_carry_q

# multiplier pipeline and tags
gold-nomatch core.u_dut.mul_valid_q
gold-nomatch core.u_dut.mul_second_q
gold-nomatch core.u_dut.mul_digit_q
gold-nomatch core.u_dut.mul_a_q
gold-nomatch core.u_dut.mul_b_q
gold-nomatch mul_a
gold-nomatch mul_b
gold-nomatch core.u_dut.product_q
gold-nomatch core.u_dut.product_q.i
gold-nomatch product_raw
gold-nomatch product_used
gold-nomatch core.u_dut.product_valid_q
gold-nomatch core.u_dut.product_second_q
gold-nomatch core.u_dut.product_digit_q

# product assembly
gold-nomatch core.u_dut.prod_lo_q
gold-nomatch core.u_dut.prod_hi_q
gold-nomatch core.u_dut.prod_mid_q
gold-nomatch core.u_dut.prod_carry_q
gold-nomatch core.u_dut.prod_lo_sum
gold-nomatch core.u_dut.prod

# shift and saturation
gold-nomatch core.u_dut.shift_valid_q
gold-nomatch core.u_dut.shift_second_q
gold-nomatch core.u_dut.shift_integ
gold-nomatch core.u_dut.shift_amount
gold-nomatch core.u_dut.shift_low
gold-nomatch core.u_dut.p_over
gold-nomatch core.u_dut.i_upper
gold-nomatch core.u_dut.i_top
gold-nomatch core.u_dut.i_rest
gold-nomatch core.u_dut.i_nonzero

# P and its idle readers
gold-nomatch core.u_dut.pa_mag_q
gold-nomatch core.u_dut.pa_mag_q.i
gold-nomatch pa_raw
gold-nomatch pa_read
gold-nomatch core.u_dut.switch_lo_sum
gold-nomatch core.u_dut.switch_hi_sum
gold-nomatch core.u_dut.switch_top
gold-nomatch core.u_dut.add_lo_value
gold-nomatch core.u_dut.add_hi_value

[collect *]
# sequencer with the multiplier pipeline, then the rest but cut_product_q
group /(busy|step|op|issue_live|live_q|used_q|mask_a|mask_b|pa_masked|core\.u_dut\.(busy_q|step_q|op_q|select|last_step|mag_q|b_mag_q|b_nonzero_q))/
group /(?!(cut_product_q|busy|step|op|issue_live|live_q|used_q|mask_a|mask_b|pa_masked|core\.u_dut\.(busy_q|step_q|op_q|select|last_step|mag_q|b_mag_q|b_nonzero_q))$).*/

[strategy pdr]
use sby
engine abc scorr; dc2; pdr
