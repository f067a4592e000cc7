/* Dornoch-DPLL register map, hand-written from the register map in the interface specification. */
#ifndef DND_REGS_H
#define DND_REGS_H

/* Global registers */
#define DND_ID                0x000u
#define DND_BUILD             0x004u
#define DND_COMMAND           0x008u
#define DND_CTRL              0x00Cu
#define DND_STATUS            0x010u
#define DND_IRQ_STATUS        0x014u
#define DND_IRQ_ENABLE        0x018u
#define DND_TIME_FRAC_LO      0x020u
#define DND_TIME_FRAC_HI      0x024u
#define DND_TIME_NS           0x028u
#define DND_TIME_SEC_LO       0x02Cu
#define DND_TIME_SEC_HI       0x030u
#define DND_TIME_INFO         0x034u
#define DND_FREQ_LO           0x038u
#define DND_FREQ_HI           0x03Cu
#define DND_PBO_FRAC          0x040u
#define DND_PBO_NS            0x044u
#define DND_PBO_SEC_LO        0x048u
#define DND_PBO_SEC_HI        0x04Cu
#define DND_STEP_FRAC_LO      0x050u
#define DND_STEP_FRAC_HI      0x054u
#define DND_STEP_NS           0x058u
#define DND_STEP_SEC_LO       0x05Cu
#define DND_STEP_SEC_HI       0x060u
#define DND_FREE_FREQ_LO      0x064u
#define DND_FREE_FREQ_HI      0x068u
#define DND_KP_ACQ            0x070u
#define DND_KI_ACQ            0x074u
#define DND_KP_TRK            0x078u
#define DND_KI_TRK            0x07Cu
#define DND_CLAMP             0x080u
#define DND_LOCK_THR          0x084u
#define DND_LOCK_COUNT        0x088u
#define DND_UNLOCK_THR        0x08Cu
#define DND_UNLOCK_COUNT      0x090u
#define DND_STEP_THR          0x094u
#define DND_GATE_CTRL         0x098u
#define DND_GATE_FLOOR        0x09Cu
#define DND_GATE_TOL          0x0A0u
#define DND_GATE_D_INIT       0x0A4u
#define DND_HOLD_CTRL         0x0A8u
#define DND_HOLD_MAX_DRIFT    0x0ACu
#define DND_SEL_CTRL          0x0B0u
#define DND_SEL_TIMERS        0x0B4u
#define DND_UPD_FRAC          0x0B8u
#define DND_UPD_INT           0x0BCu
#define DND_PPS_WIDTH         0x0C0u
#define DND_TICK_PERIOD       0x0C4u
#define DND_REGEN_RATE        0x0C8u
#define DND_REGEN_CTRL        0x0CCu

/* Global event counters */
#define DND_CNT_EPOCH_DROP    0x100u
#define DND_CNT_OUTLIER       0x104u
#define DND_CNT_REAL_STEP     0x108u
#define DND_CNT_STEP          0x10Cu
#define DND_CNT_SECONDS_STEP  0x110u
#define DND_CNT_SELECT        0x114u
#define DND_CNT_HOLDOVER      0x118u
#define DND_CNT_LOCK_GAINED   0x11Cu
#define DND_CNT_LOCK_LOST     0x120u
#define DND_CNT_CLAMP_HIT     0x124u
#define DND_CNT_TX_SENT       0x128u

/* Per-port blocks, eight in the map in every build (BUILD gives the live count) */
#define DND_NUM_PORTS         8u
#define DND_PORT_BASE         0x400u
#define DND_PORT_STRIDE       0x080u
#define DND_PORT(p, offset)   (DND_PORT_BASE + (p) * DND_PORT_STRIDE + (offset))

#define DND_PORT_CTRL         0x00u
#define DND_RX_LATENCY        0x04u
#define DND_PATH_DELAY        0x08u
#define DND_PORT_STATUS       0x0Cu
#define DND_CNT_FRAMING       0x10u
#define DND_CNT_ERROR_FLAG    0x14u
#define DND_CNT_BAD_CHECK     0x18u
#define DND_CNT_RATE          0x1Cu
#define DND_CNT_DUPLICATE     0x20u
#define DND_CNT_STALE         0x24u
#define DND_CNT_FAR_AHEAD     0x28u
#define DND_CNT_RESYNC        0x2Cu
#define DND_CNT_FIFO_FULL     0x30u
#define DND_CNT_ACCEPTED      0x34u
#define DND_CNT_TX_COMMIT     0x38u
#define DND_CNT_TX_REFUSE     0x3Cu
#define DND_CNT_FAILURES      0x40u

/* Register values */
#define DND_ID_VALUE          0x444E4401u
#define DND_FREQ_NOM_LO       0xAAAAAAABu
#define DND_FREQ_NOM_HI       0x1AAu

/* BUILD */
#define DND_BUILD_DRIFT_EN           (1u << 0)
#define DND_BUILD_REGEN_EN           (1u << 1)
#define DND_BUILD_NUM_PORTS_SHIFT    8
#define DND_BUILD_NUM_PORTS_MASK     (0xFu << 8)

/* COMMAND */
#define DND_COMMAND_COUNTER_CLEAR    (1u << 0)
#define DND_COMMAND_PBO_CLEAR        (1u << 1)

/* CTRL */
#define DND_CTRL_SERVO_ENABLE        (1u << 0)
#define DND_CTRL_REVERTIVE           (1u << 1)

/* STATUS */
#define DND_STATUS_MODE_SHIFT        0
#define DND_STATUS_MODE_MASK         (0x3u << 0)
#define DND_STATUS_SRC_VALID         (1u << 4)
#define DND_STATUS_SRC_PORT_SHIFT    8
#define DND_STATUS_SRC_PORT_MASK     (0x7u << 8)
#define DND_STATUS_OWN_QUALITY_SHIFT 12
#define DND_STATUS_OWN_QUALITY_MASK  (0xFu << 12)
#define DND_STATUS_HOLD_FILL_SHIFT   16
#define DND_STATUS_HOLD_FILL_MASK    (0x3Fu << 16)
#define DND_STATUS_STEP_BUSY         (1u << 24)

#define DND_MODE_FREE_RUN            0u
#define DND_MODE_ACQUIRE             1u
#define DND_MODE_TRACK               2u
#define DND_MODE_HOLDOVER            3u

/* IRQ_STATUS and IRQ_ENABLE */
#define DND_IRQ_SELECT_CHANGE        (1u << 0)
#define DND_IRQ_STEP                 (1u << 1)
#define DND_IRQ_HOLDOVER_ENTRY       (1u << 2)
#define DND_IRQ_LOCK_GAINED          (1u << 3)
#define DND_IRQ_LOCK_LOST            (1u << 4)
#define DND_IRQ_REAL_STEP            (1u << 5)
#define DND_IRQ_SECONDS_STEP         (1u << 6)
#define DND_IRQ_PORT_FAILED          (1u << 7)
#define DND_IRQ_TX_REFUSED           (1u << 8)
#define DND_IRQ_BABBLING             (1u << 9)
#define DND_IRQ_SW_STEP_DONE         (1u << 10)
#define DND_IRQ_ALL                  0x7FFu

/* TIME_INFO */
#define DND_TIME_INFO_CYCLE_SHIFT    0
#define DND_TIME_INFO_CYCLE_MASK     (0xFFFFu << 0)
#define DND_TIME_INFO_EPOCH_SHIFT    16
#define DND_TIME_INFO_EPOCH_MASK     (0x3u << 16)
#define DND_TIME_INFO_VALID          (1u << 31)

/* Upper words of multi-word values. The ns fields of time and step are 32 bits with
   bits 31:30 reading zero. */
#define DND_TIME_FRAC_HI_MASK        0xFFu
#define DND_TIME_NS_MASK             0xFFFFFFFFu
#define DND_TIME_SEC_HI_MASK         0xFFFFu
#define DND_FREQ_HI_MASK             0x3FFu
#define DND_PBO_FRAC_MASK            0xFFFFu
#define DND_PBO_NS_MASK              0x3FFFFFFFu
#define DND_STEP_FRAC_HI_MASK        0xFFu
#define DND_STEP_NS_MASK             0xFFFFFFFFu
#define DND_STEP_SEC_HI_MASK         0xFFFFu

/* KP_ACQ, KI_ACQ, KP_TRK, KI_TRK */
#define DND_GAIN_MANT_SHIFT          0
#define DND_GAIN_MANT_MASK           (0xFFFFu << 0)
#define DND_GAIN_SHIFT_SHIFT         16
#define DND_GAIN_SHIFT_MASK          (0x3Fu << 16)

/* Plain value registers */
#define DND_CLAMP_MASK               0x1FFFFFFFu
#define DND_LOCK_COUNT_MASK          0xFFFFu
#define DND_UNLOCK_COUNT_MASK        0xFFFFu
#define DND_HOLD_WINDOW_LOG2_MASK    0x1Fu
#define DND_UPD_FRAC_MASK            0xFFFFu
#define DND_UPD_INT_MASK             0x3FFFFFFFu
/* UPD_INT holds 0 (no update tick) or DND_UPD_INT_MIN to DND_UPD_INT_MAX cycles (65,536 to
   1 updates per second); a write that would leave any other value gets SLVERR and changes
   nothing, the staged UPD_FRAC included */
#define DND_UPD_INT_MIN              9155u
#define DND_UPD_INT_MAX              600000000u
#define DND_PPS_WIDTH_MASK           0xFFFFFFu
#define DND_TICK_PERIOD_MASK         0x3FFFFFFFu
#define DND_REGEN_RATE_MASK          0x1Fu

/* GATE_CTRL */
#define DND_GATE_K_SHIFT             0
#define DND_GATE_K_MASK              (0xFFu << 0)
#define DND_GATE_WARMUP_SHIFT        8
#define DND_GATE_WARMUP_MASK         (0xFFu << 8)
#define DND_GATE_RUN_LEN_SHIFT       16
#define DND_GATE_RUN_LEN_MASK        (0xFu << 16)

/* SEL_CTRL */
#define DND_SEL_QUALIFY_SHIFT        0
#define DND_SEL_QUALIFY_MASK         (0xFFu << 0)
#define DND_SEL_LOSS_SHIFT           8
#define DND_SEL_LOSS_MASK            (0xFFu << 8)
#define DND_SEL_ACCEPT_QUAL_SHIFT    16
#define DND_SEL_ACCEPT_QUAL_MASK     (0xFu << 16)
#define DND_SEL_HYSTERESIS_SHIFT     20
#define DND_SEL_HYSTERESIS_MASK      (0xFu << 20)

/* SEL_TIMERS */
#define DND_SEL_HOLD_OFF_SHIFT       0
#define DND_SEL_HOLD_OFF_MASK        (0xFFFFu << 0)
#define DND_SEL_WAIT_RESTORE_SHIFT   16
#define DND_SEL_WAIT_RESTORE_MASK    (0xFFFFu << 16)

/* REGEN_CTRL */
#define DND_REGEN_TX_ENABLE_SHIFT    0
#define DND_REGEN_TX_ENABLE_MASK     (0xFFu << 0)
#define DND_REGEN_CHANNEL_SHIFT      8
#define DND_REGEN_CHANNEL_MASK       (0xFFu << 8)
#define DND_REGEN_LEAD_SHIFT         16
#define DND_REGEN_LEAD_MASK          (0x7Fu << 16)
#define DND_REGEN_IDENTITY_SHIFT     24
#define DND_REGEN_IDENTITY_MASK      (0xFu << 24)

/* PORT_CTRL */
#define DND_PORT_ENABLE              (1u << 0)
#define DND_PORT_CHANNEL_SHIFT       8
#define DND_PORT_CHANNEL_MASK        (0xFFu << 8)
#define DND_PORT_PRIORITY_SHIFT      16
#define DND_PORT_PRIORITY_MASK       (0xFu << 16)
#define DND_PORT_BUCKET_DEPTH_SHIFT  20
#define DND_PORT_BUCKET_DEPTH_MASK   (0xFu << 20)
#define DND_PORT_BABBLE_CLEAR_SHIFT  24
#define DND_PORT_BABBLE_CLEAR_MASK   (0xFFu << 24)

/* PORT_STATUS */
#define DND_PORT_STATE_SHIFT         0
#define DND_PORT_STATE_MASK          (0x7u << 0)
#define DND_PORT_STATUS_BABBLING     (1u << 4)
#define DND_PORT_STATUS_FAILED       (1u << 5)
#define DND_PORT_QUALITY_SHIFT       8
#define DND_PORT_QUALITY_MASK        (0xFu << 8)

#define DND_PORT_DISABLED            0u
#define DND_PORT_QUALIFYING          1u
#define DND_PORT_STANDBY             2u
#define DND_PORT_SELECTED            3u
#define DND_PORT_FAILED              4u
#define DND_PORT_HOLD_OFF            5u

#endif
