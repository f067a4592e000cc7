// Proportional-integral loop filter in position form, F = F_nom + (I >>> 32) + P. One
// 16 x 16 multiplier forms every 48 x 16 product in three digit passes, and an update's Ki
// product is followed through the pipeline by its Kp product. A gain switch is an update of
// the last input with a zero Ki, so it forms P with the new Kp and leaves I as it is. The
// word and both clamp tests come from adding I and P into three preset sums, in 32-bit
// segments with registered carries.
module dnd_loop_filter (
    input logic              clk,
    input logic              rst,
          dnd_loop_if.filter loop,
          dnd_csr_if.filter  csr
);

  import dnd_pkg::*;

  localparam int DIGIT_W = 16;
  localparam int DIGITS = 3;
  localparam int DIGIT_IDX_W = 2;
  localparam int SEG_W = 32;
  localparam int PROD_W = 2 * DIGIT_W;
  localparam int FULL_W = 64;
  localparam int SHIFT_W = 6;
  localparam int SHIFT_SUM_W = SHIFT_W + 1;
  localparam int P_LIMIT_LOG2 = 40;
  localparam int P_W = P_LIMIT_LOG2 + 1;
  localparam int SUM_W = 44;
  localparam int TOP_W = SUM_W - SEG_W;
  localparam int FREQ_TOP_W = FREQ_W - SEG_W;
  localparam int STEP_W = 4;

  // Update steps, also taken by a switch
  localparam logic [STEP_W-1:0] STEP_FIRST = 4'd1;
  localparam logic [STEP_W-1:0] UPD_KP_ISSUE = 4'd4;
  localparam logic [STEP_W-1:0] UPD_INTEG_LO = 4'd7;
  localparam logic [STEP_W-1:0] UPD_INTEG_HI = 4'd8;
  localparam logic [STEP_W-1:0] UPD_ADD_INTEG = 4'd9;
  localparam logic [STEP_W-1:0] UPD_ADD_PROP = 4'd10;
  localparam logic [STEP_W-1:0] UPD_PROP_TOP = 4'd11;
  localparam logic [STEP_W-1:0] UPD_SELECT = 4'd12;

  // Load steps
  localparam logic [STEP_W-1:0] LD_LIMIT = 4'd1;
  localparam logic [STEP_W-1:0] LD_ADD_INTEG = 4'd2;
  localparam logic [STEP_W-1:0] LD_INTEG_TOP = 4'd3;
  localparam logic [STEP_W-1:0] LD_SELECT = 4'd4;

  typedef enum logic [1:0] {
    ADD_NONE,
    ADD_INTEG,
    ADD_PROP
  } add_source_e;

  localparam logic [P_W-1:0] P_LIMIT = P_W'(1) << P_LIMIT_LOG2;
  localparam logic [FULL_W-1:0] INTEG_POS_LIMIT = {1'b0, {(FULL_W - 1) {1'b1}}};
  localparam logic [FULL_W-1:0] INTEG_NEG_LIMIT = {1'b1, {(FULL_W - 1) {1'b0}}};
  localparam logic [FULL_W-1:0] ALL_ONES = {FULL_W{1'b1}};
  localparam logic [FULL_W-1:0] LOW_ONE = FULL_W'(1);

  // Loop state
  logic                                       busy_q;
  logic        [     STEP_W-1:0]              step_q;
  loop_op_e                                   op_q;
  logic        [     DIGITS-1:0][DIGIT_W-1:0] mag_q;
  logic signed [    INTEG_W-1:0]              integ_q;
  logic        [     STEP_W-1:0]              last_step;
  logic                                       select;

  // Request
  logic        [        U_W-1:0]              input_q;
  logic                                       negative_q;
  gain_t                                      integ_gain_q;
  gain_t                                      prop_gain_q;
  gain_t                                      kp_request;
  gain_t                                      ki_request;
  logic        [    CLAMP_W-1:0]              clamp_q;
  logic        [    CLAMP_W-1:0]              clamp_limited;
  logic signed [    INTEG_W-1:0]              load_q;

  // Magnitude digits of an update
  logic                                       mag_carry_q;
  logic        [      DIGIT_W:0]              digit_sum;
  logic        [    DIGIT_W-1:0]              digit_in;

  // Multiplier issue and its tags
  logic                                       issue_valid;
  logic                                       issue_second;
  logic        [DIGIT_IDX_W-1:0]              issue_digit;
  logic        [    DIGIT_W-1:0]              issue_mag;
  logic        [    DIGIT_W-1:0]              mul_a_q;
  logic        [    DIGIT_W-1:0]              mul_b_q;
  logic                                       mul_valid_q;
  logic                                       mul_second_q;
  logic        [DIGIT_IDX_W-1:0]              mul_digit_q;
  logic        [     PROD_W-1:0]              product_q;
  logic                                       product_valid_q;
  logic                                       product_second_q;
  logic        [DIGIT_IDX_W-1:0]              product_digit_q;

  // Product assembly, pp0 + pp1·2^16 + pp2·2^32
  logic        [      SEG_W-1:0]              prod_lo_q;
  logic        [      SEG_W-1:0]              prod_hi_q;
  logic        [    DIGIT_W-1:0]              prod_mid_q;
  logic                                       prod_carry_q;
  logic        [        SEG_W:0]              prod_lo_sum;
  logic        [     FULL_W-1:0]              prod;
  logic                                       shift_valid_q;
  logic                                       shift_second_q;

  // Shift and saturation
  logic                                       shift_integ;
  logic        [    SHIFT_W-1:0]              shift_amount;
  logic        [SHIFT_SUM_W-1:0]              shift_low;
  logic                                       p_over;
  logic                                       i_upper;
  logic                                       i_top;
  logic                                       i_rest;
  logic                                       i_nonzero;
  logic        [        P_W-1:0]              pa_mag_q;
  logic        [     FULL_W-1:0]              b_mag_q;
  logic                                       b_nonzero_q;

  // Integrator
  logic        [      SEG_W-1:0]              int_lo_q;
  logic                                       int_carry_q;
  logic        [        SEG_W:0]              int_lo_sum;
  logic        [      SEG_W-1:0]              int_hi_sum;
  logic                                       di_negative;
  logic                                       int_overflow;
  logic signed [    INTEG_W-1:0]              integ_new_q;
  logic                                       load_hi;
  logic                                       load_lo;
  logic                                       load_hi_q;
  logic                                       load_lo_q;

  // Word and clamp tests
  add_source_e                                add_lo_source;
  add_source_e                                add_hi_source;
  logic        [      SEG_W-1:0]              add_lo_value;
  logic                                       add_lo_carry_in;
  logic        [      TOP_W-1:0]              add_hi_value;
  logic        [     FREQ_W-1:0]              total_freq_q;
  logic        [      SUM_W-1:0]              total_over_q;
  logic        [      SUM_W-1:0]              total_under_q;
  logic                                       freq_carry_q;
  logic                                       over_carry_q;
  logic                                       under_carry_q;
  logic        [        SEG_W:0]              freq_lo_sum;
  logic        [        SEG_W:0]              over_lo_sum;
  logic        [        SEG_W:0]              under_lo_sum;
  logic        [     FREQ_W-1:0]              clamp_up_word_q;
  logic        [     FREQ_W-1:0]              clamp_down_word_q;
  logic                                       clamp_up_carry_q;
  logic                                       clamp_down_carry_q;
  logic        [        SEG_W:0]              clamp_up_sum;
  logic        [        SEG_W:0]              clamp_down_sum;
  logic                                       hit_hi;
  logic                                       hit_lo;

  // Gains of the requested set
  assign kp_request = loop.req_track ? csr.loop_cfg.kp_trk : csr.loop_cfg.kp_acq;
  assign ki_request = loop.req_track ? csr.loop_cfg.ki_trk : csr.loop_cfg.ki_acq;

  assign clamp_limited = (csr.loop_cfg.clamp > CLAMP_MAX) ? CLAMP_MAX : csr.loop_cfg.clamp;

  assign last_step = (op_q == LOOP_LOAD) ? LD_SELECT : UPD_SELECT;

  assign select = busy_q && (step_q == last_step);

  // Sequencer
  always_ff @(posedge clk) begin
    if (rst) begin
      busy_q          <= 1'b0;
      step_q          <= '0;
      op_q            <= LOOP_UPDATE;
      integ_q         <= '0;
      loop.resp_valid <= 1'b0;
    end else begin
      loop.resp_valid <= 1'b0;
      if (!busy_q) begin
        if (loop.req_valid) begin
          busy_q <= 1'b1;
          op_q   <= (loop.req_op == LOOP_LOAD) ? LOOP_LOAD : LOOP_UPDATE;
          step_q <= STEP_FIRST;
        end
      end else if (select) begin
        busy_q          <= 1'b0;
        step_q          <= '0;
        loop.resp_valid <= 1'b1;
        integ_q         <= integ_new_q;
        if (op_q == LOOP_UPDATE && b_nonzero_q && ((hit_hi && !negative_q) ||
                                                   (hit_lo && negative_q))) begin
          integ_q <= integ_q;
        end
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Request capture. A switch takes the sign of the last input and a zero Ki, so its dI is 0.
  always_ff @(posedge clk) begin
    if (!busy_q && loop.req_valid) begin
      load_q      <= loop.req_load;
      clamp_q     <= clamp_limited;
      prop_gain_q <= kp_request;
      if (loop.req_op == LOOP_SWITCH) begin
        negative_q   <= input_q[U_W-1];
        integ_gain_q <= '0;
      end else begin
        negative_q   <= loop.req_u[U_W-1];
        integ_gain_q <= ki_request;
      end
    end
  end

  // Last input, 0 after reset and after a load
  always_ff @(posedge clk) begin
    if (rst) begin
      input_q <= '0;
    end else if (!busy_q && loop.req_valid) begin
      if (loop.req_op == LOOP_LOAD) begin
        input_q <= '0;
      end else if (loop.req_op != LOOP_SWITCH) begin
        input_q <= loop.req_u;
      end
    end
  end

  // Magnitude of u, one digit per step
  always_comb begin
    unique case (issue_digit)
      DIGIT_IDX_W'(0): digit_in = input_q[0*DIGIT_W+:DIGIT_W];
      DIGIT_IDX_W'(1): digit_in = input_q[1*DIGIT_W+:DIGIT_W];
      DIGIT_IDX_W'(2): digit_in = input_q[2*DIGIT_W+:DIGIT_W];
      default:         digit_in = '0;
    endcase
  end

  assign digit_sum = {1'b0, negative_q ? ~digit_in : digit_in} +
      (DIGIT_W + 1)'((step_q == STEP_FIRST) ? negative_q : mag_carry_q);

  // Multiplier issue, Ki product then P
  always_comb begin
    issue_valid  = 1'b0;
    issue_second = 1'b0;
    issue_digit  = '0;
    if (busy_q && op_q == LOOP_UPDATE) begin
      if (step_q >= STEP_FIRST && step_q < UPD_KP_ISSUE) begin
        issue_valid = 1'b1;
        issue_digit = DIGIT_IDX_W'(step_q - STEP_FIRST);
      end else if (step_q >= UPD_KP_ISSUE && step_q < UPD_INTEG_LO) begin
        issue_valid  = 1'b1;
        issue_second = 1'b1;
        issue_digit  = DIGIT_IDX_W'(step_q - UPD_KP_ISSUE);
      end
    end
  end

  always_comb begin
    unique case (issue_digit)
      DIGIT_IDX_W'(0): issue_mag = mag_q[0];
      DIGIT_IDX_W'(1): issue_mag = mag_q[1];
      DIGIT_IDX_W'(2): issue_mag = mag_q[2];
      default:         issue_mag = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    mul_a_q     <= issue_second ? prop_gain_q.mant : integ_gain_q.mant;
    mul_b_q     <= issue_second ? issue_mag : digit_sum[DIGIT_W-1:0];
    mag_carry_q <= digit_sum[DIGIT_W];
    product_q   <= mul_a_q * mul_b_q;
  end

  // Tags follow each digit through the multiplier
  always_ff @(posedge clk) begin
    if (rst) begin
      mul_valid_q     <= 1'b0;
      product_valid_q <= 1'b0;
      shift_valid_q   <= 1'b0;
    end else begin
      mul_valid_q     <= issue_valid;
      product_valid_q <= mul_valid_q;
      shift_valid_q   <= product_valid_q && (product_digit_q == DIGIT_IDX_W'(DIGITS - 1));
    end
  end

  always_ff @(posedge clk) begin
    mul_second_q     <= issue_second;
    mul_digit_q      <= issue_digit;
    product_second_q <= mul_second_q;
    product_digit_q  <= mul_digit_q;
    shift_second_q   <= product_second_q;
  end

  // Digits of |u| for the Kp pass
  always_ff @(posedge clk) begin
    if (busy_q && op_q == LOOP_UPDATE && issue_valid && !issue_second) begin
      unique case (issue_digit)
        DIGIT_IDX_W'(0): mag_q[0] <= digit_sum[DIGIT_W-1:0];
        DIGIT_IDX_W'(1): mag_q[1] <= digit_sum[DIGIT_W-1:0];
        default:         mag_q[2] <= digit_sum[DIGIT_W-1:0];
      endcase
    end
  end

  // Product assembly
  assign prod_lo_sum = {1'b0, prod_lo_q} + {1'b0, product_q[DIGIT_W-1:0], DIGIT_W'(0)};
  assign prod = {prod_hi_q, prod_lo_q};

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      unique case (product_digit_q)
        DIGIT_IDX_W'(0): prod_lo_q <= product_q;
        DIGIT_IDX_W'(1): begin
          prod_lo_q    <= prod_lo_sum[SEG_W-1:0];
          prod_carry_q <= prod_lo_sum[SEG_W];
          prod_mid_q   <= product_q[PROD_W-1:DIGIT_W];
        end
        default: prod_hi_q <= product_q + SEG_W'(prod_mid_q) + SEG_W'(prod_carry_q);
      endcase
    end
  end

  // Shift and saturation in one step. The overflow tests look at the unshifted product
  // through masks taken from the shift amount, so they run beside the shifter.
  assign shift_integ = (op_q == LOOP_UPDATE) && !shift_second_q;
  assign shift_amount = shift_second_q ? prop_gain_q.shift : integ_gain_q.shift;
  assign shift_low = (shift_amount >= SHIFT_W'(SEG_W)) ?
      SHIFT_SUM_W'(shift_amount - SHIFT_W'(SEG_W)) : '0;
  assign p_over = |(prod & (ALL_ONES << (SHIFT_SUM_W'(P_LIMIT_LOG2) + SHIFT_SUM_W'(shift_amount))));
  assign i_upper = |(prod & (ALL_ONES << (SHIFT_SUM_W'(SEG_W) + SHIFT_SUM_W'(shift_amount))));
  assign i_top = |(prod & (LOW_ONE << (SHIFT_SUM_W'(SEG_W - 1) + SHIFT_SUM_W'(shift_amount))));
  assign i_rest = |(prod & (ALL_ONES << shift_low) &
                    ~(ALL_ONES << (SHIFT_SUM_W'(SEG_W - 1) + SHIFT_SUM_W'(shift_amount))));
  assign i_nonzero = |(prod & (ALL_ONES << shift_low));

  always_ff @(posedge clk) begin
    if (shift_valid_q) begin
      if (shift_integ) begin
        if (i_upper || (i_top && (!negative_q || i_rest))) begin
          b_mag_q <= negative_q ? INTEG_NEG_LIMIT : INTEG_POS_LIMIT;
        end else begin
          b_mag_q <= FULL_W'({prod, SEG_W'(0)} >> shift_amount);
        end
        b_nonzero_q <= i_nonzero;
      end else begin
        pa_mag_q <= p_over ? P_LIMIT : P_W'(prod >> shift_amount);
      end
    end
  end

  // Update integrator, I + dI
  assign int_lo_sum = {1'b0, integ_q[SEG_W-1:0]} +
      {1'b0, negative_q ? ~b_mag_q[SEG_W-1:0] : b_mag_q[SEG_W-1:0]} + (SEG_W + 1)'(negative_q);
  assign int_hi_sum = integ_q[INTEG_W-1:SEG_W] +
      (negative_q ? ~b_mag_q[FULL_W-1:SEG_W] : b_mag_q[FULL_W-1:SEG_W]) + SEG_W'(int_carry_q);
  assign di_negative = negative_q && b_nonzero_q;
  assign int_overflow = (integ_q[INTEG_W-1] == di_negative) &&
      (int_hi_sum[SEG_W-1] != integ_q[INTEG_W-1]);

  // Load limited to the clamp
  assign load_hi = ($signed(
      load_q[INTEG_W-1:SEG_W]
  ) > $signed(
      {3'b000, clamp_q}
  )) || ((load_q[INTEG_W-1:SEG_W] == SEG_W'(clamp_q)) && (load_q[SEG_W-1:0] != '0));
  assign load_lo = $signed(load_q[INTEG_W-1:SEG_W]) < -$signed({3'b000, clamp_q});

  always_ff @(posedge clk) begin
    if (busy_q) begin
      unique case (op_q)
        LOOP_LOAD: begin
          if (step_q == LD_LIMIT) begin
            load_hi_q <= load_hi;
            load_lo_q <= load_lo;
            if (load_hi) begin
              integ_new_q <= {SEG_W'(clamp_q), SEG_W'(0)};
            end else if (load_lo) begin
              integ_new_q <= {-SEG_W'(clamp_q), SEG_W'(0)};
            end else begin
              integ_new_q <= load_q;
            end
          end
        end
        default: begin
          if (step_q == UPD_INTEG_LO) begin
            int_lo_q    <= int_lo_sum[SEG_W-1:0];
            int_carry_q <= int_lo_sum[SEG_W];
          end
          if (step_q == UPD_INTEG_HI) begin
            if (int_overflow) begin
              integ_new_q <= di_negative ? INTEG_NEG_LIMIT : INTEG_POS_LIMIT;
            end else begin
              integ_new_q <= {int_hi_sum, int_lo_q};
            end
          end
        end
      endcase
    end
  end

  // Word and clamp test sums
  always_comb begin
    add_lo_source = ADD_NONE;
    add_hi_source = ADD_NONE;
    if (busy_q) begin
      unique case (op_q)
        LOOP_LOAD: begin
          if (step_q == LD_ADD_INTEG) begin
            add_lo_source = ADD_INTEG;
          end
          if (step_q == LD_INTEG_TOP) begin
            add_hi_source = ADD_INTEG;
          end
        end
        default: begin
          if (step_q == UPD_ADD_INTEG) begin
            add_lo_source = ADD_INTEG;
          end
          if (step_q == UPD_ADD_PROP) begin
            add_hi_source = ADD_INTEG;
            add_lo_source = ADD_PROP;
          end
          if (step_q == UPD_PROP_TOP) begin
            add_hi_source = ADD_PROP;
          end
        end
      endcase
    end
  end

  always_comb begin
    add_lo_value    = integ_new_q[INTEG_W-1:SEG_W];
    add_lo_carry_in = 1'b0;
    if (add_lo_source == ADD_PROP) begin
      add_lo_value    = negative_q ? ~pa_mag_q[SEG_W-1:0] : pa_mag_q[SEG_W-1:0];
      add_lo_carry_in = negative_q;
    end
    add_hi_value = {TOP_W{integ_new_q[INTEG_W-1]}};
    if (add_hi_source == ADD_PROP) begin
      add_hi_value = negative_q ? ~TOP_W'(pa_mag_q[P_W-1:SEG_W]) : TOP_W'(pa_mag_q[P_W-1:SEG_W]);
    end
  end

  assign freq_lo_sum = {1'b0, total_freq_q[SEG_W-1:0]} + {1'b0, add_lo_value} +
      (SEG_W + 1)'(add_lo_carry_in);
  assign over_lo_sum = {1'b0, total_over_q[SEG_W-1:0]} + {1'b0, add_lo_value} +
      (SEG_W + 1)'(add_lo_carry_in);
  assign under_lo_sum = {1'b0, total_under_q[SEG_W-1:0]} + {1'b0, add_lo_value} +
      (SEG_W + 1)'(add_lo_carry_in);

  always_ff @(posedge clk) begin
    if (!busy_q && loop.req_valid) begin
      total_freq_q  <= FREQ_NOM;
      total_over_q  <= ~SUM_W'(clamp_limited);
      total_under_q <= SUM_W'(clamp_limited);
    end else begin
      if (add_lo_source != ADD_NONE) begin
        total_freq_q[SEG_W-1:0]  <= freq_lo_sum[SEG_W-1:0];
        total_over_q[SEG_W-1:0]  <= over_lo_sum[SEG_W-1:0];
        total_under_q[SEG_W-1:0] <= under_lo_sum[SEG_W-1:0];
        freq_carry_q             <= freq_lo_sum[SEG_W];
        over_carry_q             <= over_lo_sum[SEG_W];
        under_carry_q            <= under_lo_sum[SEG_W];
      end
      if (add_hi_source != ADD_NONE) begin
        total_freq_q[FREQ_W-1:SEG_W] <= total_freq_q[FREQ_W-1:SEG_W] +
            add_hi_value[FREQ_TOP_W-1:0] + FREQ_TOP_W'(freq_carry_q);
        total_over_q[SUM_W-1:SEG_W] <= total_over_q[SUM_W-1:SEG_W] + add_hi_value +
            TOP_W'(over_carry_q);
        total_under_q[SUM_W-1:SEG_W] <= total_under_q[SUM_W-1:SEG_W] + add_hi_value +
            TOP_W'(under_carry_q);
      end
    end
  end

  // Clamped words, ready two cycles after the request
  assign clamp_up_sum   = {1'b0, FREQ_NOM[SEG_W-1:0]} + {1'b0, SEG_W'(clamp_q)};
  assign clamp_down_sum = {1'b0, FREQ_NOM[SEG_W-1:0]} + {1'b0, ~SEG_W'(clamp_q)} + (SEG_W + 1)'(1);

  always_ff @(posedge clk) begin
    clamp_up_word_q[SEG_W-1:0] <= clamp_up_sum[SEG_W-1:0];
    clamp_down_word_q[SEG_W-1:0] <= clamp_down_sum[SEG_W-1:0];
    clamp_up_carry_q <= clamp_up_sum[SEG_W];
    clamp_down_carry_q <= clamp_down_sum[SEG_W];
    clamp_up_word_q[FREQ_W-1:SEG_W] <= FREQ_NOM[FREQ_W-1:SEG_W] + FREQ_TOP_W'(clamp_up_carry_q);
    clamp_down_word_q[FREQ_W-1:SEG_W] <= FREQ_NOM[FREQ_W-1:SEG_W] + {FREQ_TOP_W{1'b1}} +
        FREQ_TOP_W'(clamp_down_carry_q);
  end

  // Response
  assign hit_hi = !total_over_q[SUM_W-1];
  assign hit_lo = total_under_q[SUM_W-1] && !hit_hi;

  always_ff @(posedge clk) begin
    if (rst) begin
      loop.resp_clamp_hi <= 1'b0;
      loop.resp_clamp_lo <= 1'b0;
      loop.resp_freq     <= FREQ_NOM;
    end else if (select) begin
      if (op_q == LOOP_LOAD) begin
        loop.resp_clamp_hi <= load_hi_q;
        loop.resp_clamp_lo <= load_lo_q;
      end else begin
        loop.resp_clamp_hi <= hit_hi;
        loop.resp_clamp_lo <= hit_lo;
      end
      loop.resp_freq <= hit_hi ? clamp_up_word_q : hit_lo ? clamp_down_word_q : total_freq_q;
    end
  end

  assign loop.resp_integ = integ_q;

endmodule
