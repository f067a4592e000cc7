// Operand sources, destination and subtract of each holdover engine state
module dnd_holdover_decode
  import dnd_holdover_pkg::*;
(
    input  engine_e state,
    input  logic    block_negative,
    input  logic    sum_f_negative,
    input  logic    acc_negative,
    input  logic    slope_negative,
    input  logic    negate,
    output logic    alu_state,
    output logic    mul_state,
    output source_e src_a,
    output source_e src_b,
    output dest_e   dst,
    output logic    subtract
);

  always_comb begin
    alu_state = 1'b1;
    mul_state = 1'b0;
    src_a     = SRC_ZERO;
    src_b     = SRC_ZERO;
    dst       = DST_NONE;
    subtract  = 1'b0;
    unique case (state)
      ENG_BLK_ABS: begin
        src_b    = SRC_BLOCK;
        dst      = DST_ACC;
        subtract = block_negative;
      end
      ENG_BLK_SIGN: begin
        src_b    = SRC_ACC;
        dst      = DST_F_NEW;
        subtract = block_negative;
      end
      ENG_DROP_KF: begin
        src_a    = SRC_SUM_KF;
        src_b    = SRC_SUM_F;
        dst      = DST_SUM_KF;
        subtract = 1'b1;
      end
      ENG_DROP_KF_OLD: begin
        src_a = SRC_SUM_KF;
        src_b = SRC_F_OLD;
        dst   = DST_SUM_KF;
      end
      ENG_DROP_F: begin
        src_a    = SRC_SUM_F;
        src_b    = SRC_F_OLD;
        dst      = DST_SUM_F;
        subtract = 1'b1;
      end
      ENG_ADD_KF: begin
        src_a     = SRC_SUM_KF;
        src_b     = SRC_MCAND;
        dst       = DST_SUM_KF;
        mul_state = 1'b1;
      end
      ENG_ADD_F: begin
        src_a = SRC_SUM_F;
        src_b = SRC_F_NEW;
        dst   = DST_SUM_F;
      end
      ENG_FIT_ABS: begin
        src_b    = SRC_SUM_F;
        dst      = DST_ACC;
        subtract = sum_f_negative;
      end
      ENG_FIT_MEAN: begin
        src_b    = SRC_ACC;
        dst      = DST_MEAN;
        subtract = sum_f_negative;
      end
      ENG_FIT_DOUBLE: begin
        src_a = SRC_SUM_KF;
        src_b = SRC_SUM_KF;
        dst   = DST_ACC;
      end
      ENG_FIT_MUL: begin
        src_a     = SRC_ACC;
        src_b     = SRC_MCAND;
        dst       = DST_ACC;
        subtract  = 1'b1;
        mul_state = 1'b1;
      end
      ENG_FIT_T_ABS: begin
        src_b    = SRC_ACC;
        dst      = DST_ACC;
        subtract = acc_negative;
      end
      ENG_FIT_SLOPE: begin
        src_b    = SRC_ACC;
        dst      = DST_SLOPE;
        subtract = negate;
      end
      ENG_FRZ_ABS: begin
        src_b    = SRC_SLOPE;
        dst      = DST_ACC;
        subtract = slope_negative;
      end
      ENG_FRZ_CAP: begin
        src_a    = SRC_ACC;
        src_b    = SRC_CAP;
        dst      = DST_MCAND;
        subtract = 1'b1;
      end
      ENG_FRZ_SIGN: begin
        src_b    = SRC_ACC;
        dst      = DST_SLOPE_HOLD;
        subtract = slope_negative;
      end
      ENG_FRZ_MUL: begin
        src_a     = SRC_ACC;
        src_b     = SRC_MCAND;
        dst       = DST_ACC;
        mul_state = 1'b1;
      end
      ENG_FRZ_EST: begin
        src_a = SRC_MEAN;
        src_b = SRC_ACC_HALF;
        dst   = DST_EST;
      end
      ENG_TICK_ADD: begin
        src_a = SRC_EST;
        src_b = SRC_STEP;
        dst   = DST_EST;
      end
      default: alu_state = 1'b0;
    endcase
  end

endmodule
