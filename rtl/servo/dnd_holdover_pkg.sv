// Holdover sequencer states and operand codes
package dnd_holdover_pkg;

  localparam int SOURCE_W = 4;

  typedef enum logic [4:0] {
    ENG_IDLE,
    ENG_BLK_ABS,
    ENG_BLK_DIV,
    ENG_BLK_SIGN,
    ENG_RING_READ,
    ENG_RING_WAIT,
    ENG_DROP_KF,
    ENG_DROP_KF_OLD,
    ENG_DROP_F,
    ENG_ADD_KF,
    ENG_ADD_F,
    ENG_FIT_ABS,
    ENG_FIT_DIV,
    ENG_FIT_MEAN,
    ENG_FIT_DOUBLE,
    ENG_FIT_MUL,
    ENG_FIT_T_ABS,
    ENG_FIT_T_DIV,
    ENG_FIT_SLOPE,
    ENG_FRZ_ABS,
    ENG_FRZ_CAP,
    ENG_FRZ_LIMIT,
    ENG_FRZ_SIGN,
    ENG_FRZ_LOAD,
    ENG_FRZ_MUL,
    ENG_FRZ_EST,
    ENG_TICK_ADD,
    ENG_SATURATE
  } engine_e;

  typedef enum logic [SOURCE_W-1:0] {
    SRC_ZERO,
    SRC_ACC,
    SRC_ACC_HALF,
    SRC_MCAND,
    SRC_SUM_F,
    SRC_SUM_KF,
    SRC_MEAN,
    SRC_SLOPE,
    SRC_STEP,
    SRC_EST,
    SRC_BLOCK,
    SRC_F_NEW,
    SRC_F_OLD,
    SRC_CAP
  } source_e;

  typedef enum logic [3:0] {
    DST_NONE,
    DST_ACC,
    DST_MCAND,
    DST_SUM_F,
    DST_SUM_KF,
    DST_MEAN,
    DST_SLOPE,
    DST_SLOPE_HOLD,
    DST_EST,
    DST_F_NEW
  } dest_e;

endpackage
