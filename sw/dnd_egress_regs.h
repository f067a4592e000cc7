/* Egress scheduler register map, hand-written from the register map in the egress interface specification. */
#ifndef DND_EGRESS_REGS_H
#define DND_EGRESS_REGS_H

/* Global registers */
#define DND_EG_ID                   0x0000u
#define DND_EG_SIZES                0x0004u
#define DND_EG_IRQ_PORTS            0x0008u

/* Per-port blocks, eight in the map (SIZES gives the live count) */
#define DND_EG_MAX_PORTS            8u
#define DND_EG_MAX_VCS              8u
#define DND_EG_MAX_LIST_DEPTH       64u
#define DND_EG_PORT_BASE            0x0100u
#define DND_EG_PORT_STRIDE          0x0100u
#define DND_EG_PORT(p, offset)      (DND_EG_PORT_BASE + (p) * DND_EG_PORT_STRIDE + (offset))

#define DND_EG_CTRL                 0x00u
#define DND_EG_STATUS               0x04u
#define DND_EG_EDIT_CYCLE           0x08u
#define DND_EG_EDIT_PHASE           0x0Cu
#define DND_EG_EDIT_LENGTH          0x10u
#define DND_EG_EDIT_SHIFT           0x14u
#define DND_EG_CHANGE_SEC_LO        0x18u
#define DND_EG_CHANGE_SEC_HI        0x1Cu
#define DND_EG_CHANGE_NS            0x20u
#define DND_EG_RUN_CYCLE            0x24u
#define DND_EG_RUN_PHASE            0x28u
#define DND_EG_RUN_LENGTH           0x2Cu
#define DND_EG_RUN_SHIFT            0x30u
#define DND_EG_SAFE_MASK            0x34u
#define DND_EG_VC_PRIORITY          0x38u
#define DND_EG_OVERHEAD             0x3Cu
#define DND_EG_BYTE_TIME0           0x40u
#define DND_EG_BYTE_TIME1           0x44u
#define DND_EG_BYTE_TIME2           0x48u
#define DND_EG_BYTE_TIME3           0x4Cu
#define DND_EG_BYTE_TIME(r)         (DND_EG_BYTE_TIME0 + 4u * (r))
#define DND_EG_IRQ_STATUS           0x50u
#define DND_EG_IRQ_ENABLE           0x54u

/* Event counters, cleared by a write */
#define DND_EG_CNT_DROPS            0x60u
#define DND_EG_CNT_OVERRUNS         0x64u
#define DND_EG_CNT_JUMPS            0x68u
#define DND_EG_CNT_SWAPS            0x6Cu
#define DND_EG_CNT_REFUSED          0x70u
#define DND_EG_CNT_SHORT            0x74u
#define DND_EG_CNT_GRANTS0          0x80u
#define DND_EG_CNT_GRANTS(v)        (DND_EG_CNT_GRANTS0 + 4u * (v))

/* List window: entry e of physical bank b of port p */
#define DND_EG_LIST_BASE            0x1000u
#define DND_EG_LIST_PORT_STRIDE     0x0200u
#define DND_EG_LIST_BANK_STRIDE     0x0100u
#define DND_EG_LIST(p, b, e) \
  (DND_EG_LIST_BASE + (p) * DND_EG_LIST_PORT_STRIDE + (b) * DND_EG_LIST_BANK_STRIDE + 4u * (e))

/* Register values */
#define DND_EG_ID_VALUE             0x45470100u
#define DND_EG_NUM_BANKS            2u
#define DND_EG_CYCLE_MIN            1000u
#define DND_EG_CYCLE_MAX            1000000000u
#define DND_EG_MIN_INTERVAL         32u
#define DND_EG_FIT_MARGIN           64u
#define DND_EG_GATE_LATENCY         4u

/* SIZES */
#define DND_EG_SIZES_PORTS_SHIFT    0
#define DND_EG_SIZES_PORTS_MASK     (0xFu << 0)
#define DND_EG_SIZES_VCS_SHIFT      8
#define DND_EG_SIZES_VCS_MASK       (0xFu << 8)
#define DND_EG_SIZES_DEPTH_SHIFT    16
#define DND_EG_SIZES_DEPTH_MASK     (0x7Fu << 16)

/* CTRL; COMMIT and CANCEL are commands and read as zero */
#define DND_EG_CTRL_ENABLE          (1u << 0)
#define DND_EG_CTRL_COMMIT          (1u << 4)
#define DND_EG_CTRL_CANCEL          (1u << 5)

/* STATUS */
#define DND_EG_STATUS_MODE_SHIFT    0
#define DND_EG_STATUS_MODE_MASK     (0x7u << 0)
#define DND_EG_STATUS_RUN_BANK      (1u << 4)
#define DND_EG_STATUS_CHECKING      (1u << 5)
#define DND_EG_STATUS_PENDING       (1u << 6)
#define DND_EG_STATUS_ENTRY_SHIFT   8
#define DND_EG_STATUS_ENTRY_MASK    (0x3Fu << 8)

#define DND_EG_MODE_DISABLED        0u
#define DND_EG_MODE_IDLE            1u
#define DND_EG_MODE_FIRST           2u
#define DND_EG_MODE_RUNNING         3u
#define DND_EG_MODE_SAFE_ANCHOR     4u
#define DND_EG_MODE_SAFE_READY      5u

/* Bank parameters and change time */
#define DND_EG_CYCLE_MASK           0x3FFFFFFFu
#define DND_EG_PHASE_MASK           0x3FFFFFFFu
#define DND_EG_LENGTH_MASK          0x7Fu
#define DND_EG_SHIFT_MASK           0xFu
#define DND_EG_CHANGE_SEC_HI_MASK   0xFFFFu
#define DND_EG_CHANGE_NS_MASK       0x3FFFFFFFu

/* List entries */
#define DND_EG_ENTRY_INTERVAL_SHIFT 0
#define DND_EG_ENTRY_INTERVAL_MASK  (0xFFFFFFu << 0)
#define DND_EG_ENTRY_GATES_SHIFT    24
#define DND_EG_ENTRY_GATES_MASK     (0xFFu << 24)
#define DND_EG_ENTRY(gates, interval) \
  ((((gates) & 0xFFu) << 24) | ((interval) & 0xFFFFFFu))

/* Selector registers */
#define DND_EG_SAFE_MASK_MASK       0xFFu
#define DND_EG_PRIORITY_SHIFT(v)    (4u * (v))
#define DND_EG_PRIORITY_MASK(v)     (0x7u << (4u * (v)))
#define DND_EG_OVERHEAD_MASK        0xFFFFu
#define DND_EG_BYTE_TIME_MASK       0xFFFFu
#define DND_EG_BYTE_TIME_FRAC_BITS  8

/* IRQ_STATUS and IRQ_ENABLE */
#define DND_EG_IRQ_SWAP             (1u << 0)
#define DND_EG_IRQ_REFUSED          (1u << 1)
#define DND_EG_IRQ_DROP             (1u << 2)
#define DND_EG_IRQ_OVERRUN          (1u << 3)
#define DND_EG_IRQ_JUMP             (1u << 4)
#define DND_EG_IRQ_SHORT            (1u << 5)
#define DND_EG_IRQ_ALL              0x3Fu

#endif
