# M01 widens the P issue of an update from steps 4 to 6 to every step from 4 on (&& made
# ||), so an update also issues P digits at steps 7 to 12. A switch issues as before. The
# extra products carry the P tag, so b_mag_q and the integrator never see them. Step 7
# (digit 3, operand 0) reaches prod_hi_q as step 9 shifts P. Steps 8 to 10 form P again,
# and the shift stage writes it to pa_mag_q in the idle cycle after select. Steps 11 and 12
# land in that idle cycle and the one after, ahead of the next operation's own digit 0 at
# step 2 of a switch or step 3 of an update. Every update writes pa_mag_q at step 9 and
# reads it at steps 10 and 11, every switch writes it at steps 5 and 8 and reads it at
# steps 6, 7, 9 and 10, and a load never reads it.
#
# The operand registers of the multiplier differ after each extra issue, so neither PDR
# nor the SMT solvers can equate the two 16 x 16 multipliers inside one proof. We rewrite
# both designs in the same way instead, with the unit kept whole inside eq_core:
#
# * product_q reads cut_product_q, the product of the operands masked with live_q, when
#   its operands were issued where the original issues (the request cycle of a switch and
#   its steps 1 to 5, steps 1 to 6 of an update), and the unit's own product otherwise
# * pa_mag_q reads pa_masked, which is pa_mag_q from step 10 of an update and from step 6
#   of a switch, and 0 otherwise
#
# The product rewrite picks between two copies of the same value, whatever live_q holds,
# and pa_window covers every step at which the unit reads pa_mag_q, so each design keeps
# its own behaviour. live_q copies the original issue rule from the matched sequencer and
# request. mask_a, mask_b and pa_masked are equal in both designs in every cycle, so they
# stay matched, and they cut the proof into three partitions: cut_product_q, which both
# designs form from the same cut points, the sequencer with the multiplier pipeline, and
# the rest of the unit. This job passes in about 35 s. M01.rewrite.eqy checks the rewrite
# against each design, with UNCUT defined in gold so that both registers are read
# directly. That check has not been run on this loop filter, so M01 is not in proved.txt.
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
  wire issue_live = (!busy && req_valid && req_op == 2'd2) ||
                    (busy && op == 2'd0 && step >= 4'd1 && step <= 4'd6) ||
                    (busy && op == 2'd2 && step <= 4'd5);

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

  // P as read, from step 10 of an update and step 6 of a switch
  wire pa_window = busy && ((op == 2'd2) ? step >= 4'd6 : step >= 4'd10);
  wire [40:0] pa_masked = pa_window ? pa_raw : 41'd0;

`ifdef UNCUT
  assign product_used = product_raw;
  assign pa_read = pa_raw;
`else
  assign product_used = used_q ? cut_product_q : product_raw;
  assign pa_read = pa_masked;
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

# P before it is masked
gold-nomatch core.u_dut.pa_mag_q
gold-nomatch pa_raw

[collect *]
# sequencer with the multiplier pipeline, then the rest but cut_product_q
group /(busy|step|op|issue_live|live_q|used_q|mask_a|mask_b|pa_window|pa_masked|pa_read|core\.u_dut\.(busy_q|step_q|op_q|select|last_step|mag_q|b_mag_q|b_nonzero_q|pa_mag_q\.i))/
group /(?!(cut_product_q|busy|step|op|issue_live|live_q|used_q|mask_a|mask_b|pa_window|pa_masked|pa_read|core\.u_dut\.(busy_q|step_q|op_q|select|last_step|mag_q|b_mag_q|b_nonzero_q|pa_mag_q\.i))$).*/

[strategy pdr]
use sby
engine abc scorr; dc2; pdr
