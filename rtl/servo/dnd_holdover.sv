// Holdover frequency memory. While the loop tracks we average its integrator over blocks
// of W/32 update ticks, keep the last 32 block means in a ring with running sums, and
// refit a least-squares line after every block. On a freeze we start from the fitted
// line at the current update and add the slope on every tick. A small sequencer does all
// wide arithmetic one 32-bit limb per cycle, with shift-add multiplies and a radix-2
// divider.
module dnd_holdover #(
    parameter bit DRIFT_EN = 1'b1
) (
    input logic                clk,
    input logic                rst,
          dnd_tick_if.user     ticks,
          dnd_hold_if.holdover hold,
          dnd_csr_if.holdover  csr
);

  import dnd_pkg::*;
  import dnd_holdover_pkg::*;

  localparam int LIMB_W = 32;
  localparam int LIMBS = 3;
  localparam int WIDE_W = LIMBS * LIMB_W;
  localparam int LIMB_IDX_W = 2;
  localparam int DIV_W = 80;
  localparam int DIVISOR_W = 24;
  localparam int DIV_COUNT_W = $clog2(DIV_W + 1);
  localparam int COUNT_W = 16;
  localparam int RING_DEPTH = 32;
  localparam int RING_ADDR_W = 5;
  localparam int FILL_W = HOLD_FILL_W;
  localparam int BLOCK_LOG2_W = 4;
  localparam int BLOCK_TICK_W = 15;
  localparam int MULT_W = 21;
  localparam int MULT_COUNT_W = 5;
  localparam int INDEX_BITS = 5;
  localparam int DISTANCE_BITS = 21;
  localparam int WINDOW_MIN_LOG2 = 5;
  localparam int WINDOW_MAX_LOG2 = 20;
  localparam int DRIFT_FRAC_SHIFT = 16;
  localparam int DEN_W = 13;

  // Least-squares denominator n(n^2 - 1)/6, a constant table indexed by the fill. We size
  // it to every fill code to keep the index in range. Codes above the ring depth never
  // occur and read zero.
  localparam int DEN_ENTRIES = 2 ** FILL_W;

  typedef logic [DEN_ENTRIES-1:0][DEN_W-1:0] den_table_t;

  function automatic den_table_t fit_den_table();
    den_table_t table_out;
    table_out = '0;
    for (int n = 0; n <= RING_DEPTH; n++) begin
      table_out[n] = DEN_W'((n * (n * n - 1)) / 6);
    end
    return table_out;
  endfunction

  localparam den_table_t FIT_DEN = fit_den_table();

  // Configuration
  logic        [BLOCK_LOG2_W-1:0]             block_log2_q;
  logic        [      WIDE_W-1:0]             cap;

  // Recording
  logic                                       accept;
  logic        [BLOCK_TICK_W-1:0]             tick_count;
  logic                                       closing;
  logic                                       block_valid;
  logic        [      WIDE_W-1:0]             block_sum;
  logic        [     COUNT_W-1:0]             block_count;
  logic signed [     INTEG_W-1:0]             block_sample;
  logic                                       block_pending_q;

  // Freeze and extrapolation state
  logic                                       frozen_q;
  logic                                       freeze_pending_q;
  logic                                       est_ready_q;
  logic                                       tick_pending_q;
  logic                                       tick_clamp_hi_q;
  logic                                       tick_clamp_lo_q;
  logic        [BLOCK_TICK_W-1:0]             freeze_ticks_q;
  logic signed [     INTEG_W-1:0]             freeze_sample_q;

  // Ring and sums
  logic        [      FILL_W-1:0]             fill_q;
  logic                                       ring_full;
  logic        [ RING_ADDR_W-1:0]             write_ptr_q;
  logic                                       ring_we;
  logic                                       ring_re;
  logic        [     INTEG_W-1:0]             ring_rdata;

  // Wide registers
  logic        [      WIDE_W-1:0]             acc_q;
  logic        [      WIDE_W-1:0]             mcand_q;
  logic        [      WIDE_W-1:0]             sum_f_q;
  logic        [      WIDE_W-1:0]             sum_kf_q;
  logic        [      WIDE_W-1:0]             mean_q;
  logic        [      WIDE_W-1:0]             slope_q;
  logic        [      WIDE_W-1:0]             slope_hold_q;
  logic        [      WIDE_W-1:0]             est_q;
  logic        [      WIDE_W-1:0]             f_new_q;
  logic        [      WIDE_W-1:0]             f_old_q;
  logic        [      MULT_W-1:0]             mult_q;
  logic        [MULT_COUNT_W-1:0]             mult_left_q;
  logic                                       negate_q;

  // Sequencer
  engine_e                                    state_q;
  logic        [  LIMB_IDX_W-1:0]             limb_q;
  logic                                       alu_state;
  logic                                       mul_state;
  logic                                       op_last;
  source_e                                    src_a;
  source_e                                    src_b;
  dest_e                                      dst;
  logic                                       subtract;
  logic        [      LIMB_W-1:0]             operand_a_q;
  logic        [      LIMB_W-1:0]             operand_b_q;
  logic                                       carry_q;
  logic        [        LIMB_W:0]             limb_sum;
  logic        [  LIMB_IDX_W-1:0]             write_limb;
  logic        [ 2**SOURCE_W-1:0][WIDE_W-1:0] source_bus;
  logic        [      WIDE_W-1:0]             a_value;
  logic        [      WIDE_W-1:0]             b_value;
  logic        [      LIMB_W-1:0]             a_limb;
  logic        [      LIMB_W-1:0]             b_limb;

  // Divider
  logic                                       div_started_q;
  logic                                       div_start;
  logic                                       div_busy;
  logic                                       div_done;
  logic        [   DIVISOR_W-1:0]             div_divisor;
  logic        [ DIV_COUNT_W-1:0]             div_low_bit;
  logic        [       DIV_W-1:0]             div_quotient;

  // Estimate saturation
  logic                                       est_in_range;
  logic        [      WIDE_W-1:0]             est_saturated;
  logic                                       step_blocked;

  assign cap = WIDE_W'({csr.hold_cfg.max_drift, DRIFT_FRAC_SHIFT'(0)});

  always_ff @(posedge clk) begin
    if (int'(csr.hold_cfg.window_log2) < WINDOW_MIN_LOG2) begin
      block_log2_q <= '0;
    end else if (int'(csr.hold_cfg.window_log2) > WINDOW_MAX_LOG2) begin
      block_log2_q <= BLOCK_LOG2_W'(WINDOW_MAX_LOG2 - WINDOW_MIN_LOG2);
    end else begin
      block_log2_q <= BLOCK_LOG2_W'(csr.hold_cfg.window_log2 - WINDOW_MIN_LOG2);
    end
  end

  // Block accumulator
  assign accept = hold.record && !frozen_q && !hold.freeze && !hold.clear;

  dnd_holdover_block #(
      .LIMB_W      (LIMB_W),
      .COUNT_W     (COUNT_W),
      .BLOCK_TICK_W(BLOCK_TICK_W),
      .BLOCK_LOG2_W(BLOCK_LOG2_W)
  ) u_block (
      .clk         (clk),
      .rst         (rst),
      .clear       (hold.clear),
      .sample_valid(hold.sample_valid && accept),
      .sample      (hold.sample),
      .tick        (ticks.upd_tick && accept),
      .block_log2  (block_log2_q),
      .tick_count  (tick_count),
      .closing     (closing),
      .block_valid (block_valid),
      .block_sum   (block_sum),
      .block_count (block_count),
      .block_sample(block_sample)
  );

  // Ring of block means
  assign ring_we   = (state_q == ENG_ADD_F) && (limb_q == '0);
  assign ring_re   = (state_q == ENG_RING_READ);
  assign ring_full = (fill_q == FILL_W'(RING_DEPTH));

  dnd_ram_1r1w #(
      .WIDTH(INTEG_W),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk  (clk),
      .we   (ring_we),
      .waddr(write_ptr_q),
      .wdata(f_new_q[INTEG_W-1:0]),
      .re   (ring_re),
      .raddr(write_ptr_q),
      .rdata(ring_rdata)
  );

  // Operation decode
  dnd_holdover_decode u_decode (
      .state         (state_q),
      .block_negative(block_sum[WIDE_W-1]),
      .sum_f_negative(sum_f_q[WIDE_W-1]),
      .acc_negative  (acc_q[WIDE_W-1]),
      .slope_negative(slope_q[WIDE_W-1]),
      .negate        (negate_q),
      .alu_state     (alu_state),
      .mul_state     (mul_state),
      .src_a         (src_a),
      .src_b         (src_b),
      .dst           (dst),
      .subtract      (subtract)
  );

  // Operand limbs
  assign step_blocked = slope_hold_q[WIDE_W-1] ? tick_clamp_lo_q : tick_clamp_hi_q;

  always_comb begin
    source_bus               = '0;
    source_bus[SRC_ACC]      = acc_q;
    source_bus[SRC_ACC_HALF] = {acc_q[WIDE_W-1], acc_q[WIDE_W-1:1]};
    source_bus[SRC_MCAND]    = mult_q[0] ? mcand_q : '0;
    source_bus[SRC_SUM_F]    = sum_f_q;
    source_bus[SRC_SUM_KF]   = sum_kf_q;
    source_bus[SRC_MEAN]     = mean_q;
    source_bus[SRC_SLOPE]    = slope_q;
    source_bus[SRC_STEP]     = step_blocked ? '0 : slope_hold_q;
    source_bus[SRC_EST]      = est_q;
    source_bus[SRC_BLOCK]    = block_sum;
    source_bus[SRC_F_NEW]    = f_new_q;
    source_bus[SRC_F_OLD]    = f_old_q;
    source_bus[SRC_CAP]      = cap;
  end

  assign op_last = (limb_q == LIMB_IDX_W'(LIMBS));
  assign write_limb = limb_q - 1'b1;
  assign limb_sum = {1'b0, operand_a_q} + {1'b0, operand_b_q} +
      (LIMB_W + 1)'((limb_q == LIMB_IDX_W'(1)) ? subtract : carry_q);

  assign a_value = source_bus[src_a];
  assign b_value = source_bus[src_b];

  // Limb select, with the idle index past the last limb reading zero
  always_comb begin
    unique case (limb_q)
      LIMB_IDX_W'(0): begin
        a_limb = a_value[0*LIMB_W+:LIMB_W];
        b_limb = b_value[0*LIMB_W+:LIMB_W];
      end
      LIMB_IDX_W'(1): begin
        a_limb = a_value[1*LIMB_W+:LIMB_W];
        b_limb = b_value[1*LIMB_W+:LIMB_W];
      end
      LIMB_IDX_W'(2): begin
        a_limb = a_value[2*LIMB_W+:LIMB_W];
        b_limb = b_value[2*LIMB_W+:LIMB_W];
      end
      default: begin
        a_limb = '0;
        b_limb = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!op_last) begin
      operand_a_q <= a_limb;
      operand_b_q <= b_limb ^ {LIMB_W{subtract}};
    end
    carry_q <= limb_sum[LIMB_W];
  end

  // Divider
  always_comb begin
    div_divisor = DIVISOR_W'(fill_q);
    div_low_bit = '0;
    if (state_q == ENG_BLK_DIV) begin
      div_divisor = DIVISOR_W'(block_count);
    end else if (state_q == ENG_FIT_T_DIV) begin
      div_divisor = DIVISOR_W'(FIT_DEN[fill_q]);
      div_low_bit = DIV_COUNT_W'(block_log2_q);
    end
  end

  assign div_start = ((state_q == ENG_BLK_DIV) || (state_q == ENG_FIT_DIV) ||
                      (state_q == ENG_FIT_T_DIV)) && !div_started_q && !div_busy;

  dnd_divider #(
      .DIVIDEND_W(DIV_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_divider (
      .clk     (clk),
      .rst     (rst),
      .abort   (hold.clear),
      .start   (div_start),
      .dividend(acc_q[DIV_W-1:0]),
      .divisor (div_divisor),
      .low_bit (div_low_bit),
      .busy    (div_busy),
      .done    (div_done),
      .quotient(div_quotient)
  );

  // Estimate saturation to the integrator range
  assign est_in_range = (est_q[WIDE_W-1:INTEG_W-1] == '0) || (est_q[WIDE_W-1:INTEG_W-1] == '1);
  assign est_saturated = est_in_range ? est_q :
      est_q[WIDE_W-1] ? {{(WIDE_W - INTEG_W + 1) {1'b1}}, {(INTEG_W - 1) {1'b0}}} :
                        {{(WIDE_W - INTEG_W + 1) {1'b0}}, {(INTEG_W - 1) {1'b1}}};

  // Freeze, tick and fill control
  always_ff @(posedge clk) begin
    if (rst || hold.clear) begin
      frozen_q         <= 1'b0;
      freeze_pending_q <= 1'b0;
      tick_pending_q   <= 1'b0;
      block_pending_q  <= 1'b0;
    end else begin
      if (hold.freeze && !frozen_q) begin
        frozen_q         <= 1'b1;
        freeze_pending_q <= 1'b1;
      end else if (state_q == ENG_IDLE && !block_pending_q && !closing) begin
        freeze_pending_q <= 1'b0;
      end

      if (ticks.upd_tick && frozen_q) begin
        tick_pending_q <= 1'b1;
      end else if (state_q == ENG_IDLE && est_ready_q && !freeze_pending_q && !block_pending_q) begin
        tick_pending_q <= 1'b0;
      end

      if (block_valid) begin
        block_pending_q <= 1'b1;
      end else if (state_q == ENG_IDLE) begin
        block_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold.freeze && !frozen_q) begin
      freeze_ticks_q  <= tick_count;
      freeze_sample_q <= hold.sample;
    end
    if (ticks.upd_tick && frozen_q) begin
      tick_clamp_hi_q <= hold.clamp_hi;
      tick_clamp_lo_q <= hold.clamp_lo;
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (rst || hold.clear) begin
      state_q        <= ENG_IDLE;
      limb_q         <= '0;
      div_started_q  <= 1'b0;
      fill_q         <= '0;
      write_ptr_q    <= '0;
      sum_f_q        <= '0;
      sum_kf_q       <= '0;
      est_ready_q    <= 1'b0;
      hold.est_valid <= 1'b0;
    end else begin
      hold.est_valid <= 1'b0;

      // Limb-serial add
      if (alu_state) begin
        limb_q <= op_last ? '0 : limb_q + 1'b1;
        if (limb_q != '0) begin
          unique case (dst)
            DST_ACC:        acc_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_MCAND:      mcand_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_SUM_F:      sum_f_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_SUM_KF:     sum_kf_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_MEAN:       mean_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_SLOPE:      slope_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_SLOPE_HOLD: slope_hold_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_EST:        est_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            DST_F_NEW:      f_new_q[write_limb*LIMB_W+:LIMB_W] <= limb_sum[LIMB_W-1:0];
            default:        ;
          endcase
        end
      end

      // Shift-add multiply, one multiplier bit per add
      if (mul_state && op_last) begin
        mcand_q     <= {mcand_q[WIDE_W-2:0], 1'b0};
        mult_q      <= mult_q >> 1;
        mult_left_q <= mult_left_q - 1'b1;
      end

      unique case (state_q)
        ENG_IDLE: begin
          if (block_pending_q) begin
            if (block_count == '0) begin
              f_new_q <= WIDE_W'(block_sample);
              state_q <= ENG_RING_READ;
            end else begin
              state_q <= ENG_BLK_ABS;
            end
          end else if (freeze_pending_q && !closing) begin
            est_ready_q <= 1'b0;
            if (fill_q < FILL_W'(2)) begin
              est_q        <= WIDE_W'(freeze_sample_q);
              slope_hold_q <= '0;
              state_q      <= ENG_SATURATE;
            end else if (!DRIFT_EN) begin
              est_q        <= mean_q;
              slope_hold_q <= '0;
              state_q      <= ENG_SATURATE;
            end else begin
              state_q <= ENG_FRZ_ABS;
            end
          end else if (tick_pending_q && est_ready_q) begin
            state_q <= ENG_TICK_ADD;
          end
        end

        // Block mean
        ENG_BLK_ABS: begin
          if (op_last) begin
            state_q <= ENG_BLK_DIV;
          end
        end
        ENG_BLK_DIV: begin
          div_started_q <= 1'b1;
          if (div_done) begin
            acc_q         <= WIDE_W'(div_quotient);
            div_started_q <= 1'b0;
            state_q       <= ENG_BLK_SIGN;
          end
        end
        ENG_BLK_SIGN: begin
          if (op_last) begin
            state_q <= ENG_RING_READ;
          end
        end

        // Oldest block leaves a full ring
        ENG_RING_READ: begin
          mcand_q     <= f_new_q;
          mult_q      <= MULT_W'(ring_full ? FILL_W'(RING_DEPTH - 1) : fill_q);
          mult_left_q <= MULT_COUNT_W'(INDEX_BITS);
          if (ring_full) begin
            state_q <= ENG_RING_WAIT;
          end else begin
            state_q <= DRIFT_EN ? ENG_ADD_KF : ENG_ADD_F;
          end
        end
        ENG_RING_WAIT: begin
          f_old_q <= WIDE_W'($signed(ring_rdata));
          state_q <= DRIFT_EN ? ENG_DROP_KF : ENG_DROP_F;
        end
        ENG_DROP_KF: begin
          if (op_last) begin
            state_q <= ENG_DROP_KF_OLD;
          end
        end
        ENG_DROP_KF_OLD: begin
          if (op_last) begin
            state_q <= ENG_DROP_F;
          end
        end
        ENG_DROP_F: begin
          if (op_last) begin
            state_q <= DRIFT_EN ? ENG_ADD_KF : ENG_ADD_F;
          end
        end

        // New block enters
        ENG_ADD_KF: begin
          if (op_last && mult_left_q == MULT_COUNT_W'(1)) begin
            state_q <= ENG_ADD_F;
          end
        end
        ENG_ADD_F: begin
          if (op_last) begin
            if (!ring_full) begin
              fill_q <= fill_q + 1'b1;
            end
            write_ptr_q <= write_ptr_q + 1'b1;
            state_q     <= ENG_FIT_ABS;
          end
        end

        // Window mean
        ENG_FIT_ABS: begin
          if (op_last) begin
            state_q <= ENG_FIT_DIV;
          end
        end
        ENG_FIT_DIV: begin
          div_started_q <= 1'b1;
          if (div_done) begin
            acc_q         <= WIDE_W'(div_quotient);
            div_started_q <= 1'b0;
            state_q       <= ENG_FIT_MEAN;
          end
        end
        ENG_FIT_MEAN: begin
          if (op_last) begin
            state_q <= (DRIFT_EN && fill_q >= FILL_W'(2)) ? ENG_FIT_DOUBLE : ENG_IDLE;
          end
        end

        // Slope
        ENG_FIT_DOUBLE: begin
          if (op_last) begin
            mcand_q     <= sum_f_q;
            mult_q      <= MULT_W'(fill_q - 1'b1);
            mult_left_q <= MULT_COUNT_W'(INDEX_BITS);
            state_q     <= ENG_FIT_MUL;
          end
        end
        ENG_FIT_MUL: begin
          if (op_last && mult_left_q == MULT_COUNT_W'(1)) begin
            state_q <= ENG_FIT_T_ABS;
          end
        end
        ENG_FIT_T_ABS: begin
          if (limb_q == '0) begin
            negate_q <= acc_q[WIDE_W-1];
          end
          if (op_last) begin
            state_q <= ENG_FIT_T_DIV;
          end
        end
        ENG_FIT_T_DIV: begin
          div_started_q <= 1'b1;
          if (div_done) begin
            acc_q         <= WIDE_W'(div_quotient);
            div_started_q <= 1'b0;
            state_q       <= ENG_FIT_SLOPE;
          end
        end
        ENG_FIT_SLOPE: begin
          if (op_last) begin
            state_q <= ENG_IDLE;
          end
        end

        // First estimate
        ENG_FRZ_ABS: begin
          if (op_last) begin
            state_q <= ENG_FRZ_CAP;
          end
        end
        ENG_FRZ_CAP: begin
          if (op_last) begin
            state_q <= ENG_FRZ_LIMIT;
          end
        end
        ENG_FRZ_LIMIT: begin
          if (!mcand_q[WIDE_W-1]) begin
            acc_q <= cap;
          end
          state_q <= ENG_FRZ_SIGN;
        end
        ENG_FRZ_SIGN: begin
          if (op_last) begin
            state_q <= ENG_FRZ_LOAD;
          end
        end
        ENG_FRZ_LOAD: begin
          mcand_q <= slope_hold_q;
          acc_q <= '0;
          mult_q <= MULT_W'({fill_q, BLOCK_TICK_W'(0)} >> (BLOCK_LOG2_W'(BLOCK_TICK_W) - block_log2_q)) +
              MULT_W'({freeze_ticks_q, 1'b0});
          mult_left_q <= MULT_COUNT_W'(DISTANCE_BITS);
          state_q <= ENG_FRZ_MUL;
        end
        ENG_FRZ_MUL: begin
          if (op_last && mult_left_q == MULT_COUNT_W'(1)) begin
            state_q <= ENG_FRZ_EST;
          end
        end
        ENG_FRZ_EST: begin
          if (op_last) begin
            state_q <= ENG_SATURATE;
          end
        end

        // Extrapolation
        ENG_TICK_ADD: begin
          if (op_last) begin
            state_q <= ENG_SATURATE;
          end
        end
        ENG_SATURATE: begin
          est_q          <= est_saturated;
          hold.est       <= est_saturated[INTEG_W-1:0];
          hold.est_valid <= 1'b1;
          est_ready_q    <= 1'b1;
          state_q        <= ENG_IDLE;
        end
        default: state_q <= ENG_IDLE;
      endcase
    end
  end

  assign hold.fill = fill_q;

endmodule
