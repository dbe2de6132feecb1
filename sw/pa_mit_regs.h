/* ============================================================================
 * pa_mit_regs.h : Pasilla-MIT register map for host software
 * ============================================================================
 */

#ifndef PA_MIT_REGS_H
#define PA_MIT_REGS_H

/* ---- Field helpers ---- */
#define PA_MIT_FIELD_GET(reg, field) (((reg) & field##_MASK) >> field##_SHIFT)
#define PA_MIT_FIELD_SET(field, value) (((unsigned int)(value) << field##_SHIFT) & field##_MASK)

/* ---- Sizes ---- */
#define PA_MIT_PORTS                 2u
#define PA_MIT_STAGES                4u
#define PA_MIT_DELAY_SAMPLES         127u
#define PA_MIT_OUTPUT_DELAY          27u

/* ---- Global registers ---- */
#define PA_MIT_REG_ID                0x0000u
#define PA_MIT_REG_SAMPLE_COUNT      0x0004u
#define PA_MIT_REG_WINDOW            0x0008u
#define PA_MIT_REG_SEQUENCE          0x000Cu
#define PA_MIT_REG_IRQ_STATUS        0x0010u
#define PA_MIT_REG_IRQ_ENABLE        0x0014u

/* ---- Port pages ---- */
#define PA_MIT_PORT_BASE(port)       (0x0100u + 0x0100u * (port))
#define PA_MIT_PORT_APPLY            0x00u
#define PA_MIT_PORT_BUSY             0x04u
#define PA_MIT_PORT_APPLIED_AT       0x08u
#define PA_MIT_PORT_BLANK_LIMIT      0x0Cu
#define PA_MIT_PORT_CLIP_LIMIT       0x10u
#define PA_MIT_PORT_GAIN             0x14u
#define PA_MIT_PORT_ENABLE           0x20u
#define PA_MIT_PORT_BLANK_CTRL       0x24u
#define PA_MIT_PORT_BLANK_LEVEL      0x28u
#define PA_MIT_PORT_BLANK_MEAN       0x2Cu
#define PA_MIT_PORT_BLANK_HOLD       0x30u
#define PA_MIT_PORT_REQUANT_CTRL     0x34u
#define PA_MIT_PORT_REQUANT_GAIN     0x38u
#define PA_MIT_PORT_NOTCH_CTRL(stage) (0x40u + 0x10u * (stage))
#define PA_MIT_PORT_NOTCH_LOCK(stage) (0x44u + 0x10u * (stage))
#define PA_MIT_PORT_NOTCH_Z_RE(stage) (0x48u + 0x10u * (stage))
#define PA_MIT_PORT_NOTCH_Z_IM(stage) (0x4Cu + 0x10u * (stage))
#define PA_MIT_PORT_LIVE_Z_RE(stage) (0x80u + 0x10u * (stage))
#define PA_MIT_PORT_LIVE_Z_IM(stage) (0x84u + 0x10u * (stage))
#define PA_MIT_PORT_LIVE_LOCK(stage) (0x88u + 0x10u * (stage))
#define PA_MIT_PORT_REG(port, offset) (PA_MIT_PORT_BASE(port) + (offset))

/* ---- Snapshot pages ---- */
#define PA_MIT_SNAP_BASE(port)       (0x0400u + 0x0100u * (port))
#define PA_MIT_SNAP_OVER             0x00u
#define PA_MIT_SNAP_BLANKED          0x04u
#define PA_MIT_SNAP_PULSES           0x08u
#define PA_MIT_SNAP_FULL_SCALE       0x0Cu
#define PA_MIT_SNAP_IN_POWER_LO      0x10u
#define PA_MIT_SNAP_IN_POWER_HI      0x14u
#define PA_MIT_SNAP_OUT_POWER_LO     0x20u
#define PA_MIT_SNAP_OUT_POWER_HI     0x24u
#define PA_MIT_SNAP_SATURATED        0x28u
#define PA_MIT_SNAP_END_GAIN         0x2Cu
#define PA_MIT_SNAP_Z_RE(stage)      (0x40u + 0x20u * (stage))
#define PA_MIT_SNAP_Z_IM(stage)      (0x44u + 0x20u * (stage))
#define PA_MIT_SNAP_Z_MEAN(stage)    (0x48u + 0x20u * (stage))
#define PA_MIT_SNAP_LOCKED(stage)    (0x4Cu + 0x20u * (stage))
#define PA_MIT_SNAP_REMOVED_LO(stage) (0x50u + 0x20u * (stage))
#define PA_MIT_SNAP_REMOVED_HI(stage) (0x54u + 0x20u * (stage))
#define PA_MIT_SNAP_REG(port, offset) (PA_MIT_SNAP_BASE(port) + (offset))

/* ---- ID ---- */
#define PA_MIT_ID_MAGIC_SHIFT        16
#define PA_MIT_ID_MAGIC_MASK         0xFFFF0000u
#define PA_MIT_ID_VERSION_MAJOR_SHIFT 12
#define PA_MIT_ID_VERSION_MAJOR_MASK 0x0000F000u
#define PA_MIT_ID_VERSION_MINOR_SHIFT 8
#define PA_MIT_ID_VERSION_MINOR_MASK 0x00000F00u
#define PA_MIT_ID_STAGES_SHIFT       4
#define PA_MIT_ID_STAGES_MASK        0x000000F0u
#define PA_MIT_ID_PORTS_SHIFT        0
#define PA_MIT_ID_PORTS_MASK         0x0000000Fu
#define PA_MIT_ID_MAGIC              0x504Du
#define PA_MIT_ID_VERSION_MAJOR      0u
#define PA_MIT_ID_VERSION_MINOR      1u
#define PA_MIT_ID_VALUE              0x504D0142u

/* ---- WINDOW ---- */
#define PA_MIT_WINDOW_SHIFT          0
#define PA_MIT_WINDOW_MASK           0x0000001Fu
#define PA_MIT_WINDOW_MIN            10u
#define PA_MIT_WINDOW_MAX            24u
#define PA_MIT_WINDOW_RESET          16u

/* ---- SEQUENCE ---- */
#define PA_MIT_SEQUENCE_SHIFT        0
#define PA_MIT_SEQUENCE_MASK         0x0000FFFFu

/* ---- IRQ_ENABLE and IRQ_STATUS ---- */
#define PA_MIT_IRQ_WINDOW            0x00000001u
#define PA_MIT_IRQ_RATE              0x00000002u
#define PA_MIT_IRQ_LOCK(port)        (0x00000010u << (4u * (port)))
#define PA_MIT_IRQ_BLANK_HIGH(port)  (0x00000020u << (4u * (port)))
#define PA_MIT_IRQ_BLANK_LONG(port)  (0x00000040u << (4u * (port)))
#define PA_MIT_IRQ_CLIP_HIGH(port)   (0x00000080u << (4u * (port)))
#define PA_MIT_IRQ_ALL               0x00000FF3u

/* ---- APPLY and BUSY ---- */
#define PA_MIT_APPLY_IMMEDIATE       0x00000001u
#define PA_MIT_BUSY                  0x00000001u

/* ---- ENABLE ---- */
#define PA_MIT_ENABLE                0x00000001u

/* ---- BLANK_CTRL ---- */
#define PA_MIT_BLANK_ENABLE_SHIFT    0
#define PA_MIT_BLANK_ENABLE_MASK     0x00000001u
#define PA_MIT_BLANK_ADAPTIVE_SHIFT  1
#define PA_MIT_BLANK_ADAPTIVE_MASK   0x00000002u
#define PA_MIT_BLANK_MEAN_SHIFT_SHIFT 8
#define PA_MIT_BLANK_MEAN_SHIFT_MASK 0x00000F00u
#define PA_MIT_BLANK_PRE_SHIFT       16
#define PA_MIT_BLANK_PRE_MASK        0x007F0000u

/* ---- BLANK_LEVEL ---- */
#define PA_MIT_BLANK_THRESHOLD_SHIFT 0
#define PA_MIT_BLANK_THRESHOLD_MASK  0x000003FFu
#define PA_MIT_BLANK_FACTOR_SHIFT    16
#define PA_MIT_BLANK_FACTOR_MASK     0x00FF0000u

/* ---- BLANK_MEAN ---- */
#define PA_MIT_BLANK_MEAN_START_SHIFT 0
#define PA_MIT_BLANK_MEAN_START_MASK 0x000003FFu

/* ---- BLANK_HOLD ---- */
#define PA_MIT_BLANK_HOLD_SHIFT      0
#define PA_MIT_BLANK_HOLD_MASK       0x00000FFFu
#define PA_MIT_BLANK_RUN_LIMIT_SHIFT 16
#define PA_MIT_BLANK_RUN_LIMIT_MASK  0xFFFF0000u

/* ---- REQUANT_CTRL ---- */
#define PA_MIT_REQUANT_MODE_SHIFT    0
#define PA_MIT_REQUANT_MODE_MASK     0x00000003u
#define PA_MIT_REQUANT_PERIOD_SHIFT  8
#define PA_MIT_REQUANT_PERIOD_MASK   0x00000F00u
#define PA_MIT_REQUANT_STEP_SHIFT    16
#define PA_MIT_REQUANT_STEP_MASK     0x000F0000u
#define PA_MIT_REQUANT_TARGET_SHIFT  24
#define PA_MIT_REQUANT_TARGET_MASK   0xFF000000u

#define PA_MIT_GAIN_RUN              0u
#define PA_MIT_GAIN_HOLD             1u
#define PA_MIT_GAIN_SET              2u

/* ---- REQUANT_GAIN, GAIN and END_GAIN, signed octaves ---- */
#define PA_MIT_GAIN_SHIFT            0
#define PA_MIT_GAIN_MASK             0x00001FFFu
#define PA_MIT_GAIN_FRAC             8
#define PA_MIT_GAIN_MIN              (-2048)
#define PA_MIT_GAIN_MAX              1023

/* ---- NOTCH_CTRL ---- */
#define PA_MIT_NOTCH_MODE_SHIFT      0
#define PA_MIT_NOTCH_MODE_MASK       0x00000003u
#define PA_MIT_NOTCH_FREEZE_SHIFT    4
#define PA_MIT_NOTCH_FREEZE_MASK     0x00000010u
#define PA_MIT_NOTCH_POLE_SHIFT      8
#define PA_MIT_NOTCH_POLE_MASK       0x00000700u
#define PA_MIT_NOTCH_STEP_SHIFT      16
#define PA_MIT_NOTCH_STEP_MASK       0x000F0000u

#define PA_MIT_NOTCH_OFF             0u
#define PA_MIT_NOTCH_MONITOR         1u
#define PA_MIT_NOTCH_AUTO            2u
#define PA_MIT_NOTCH_ON              3u
#define PA_MIT_POLE_MIN              2u
#define PA_MIT_POLE_MAX              7u

/* ---- NOTCH_LOCK ---- */
#define PA_MIT_LOCK_ON_SHIFT         0
#define PA_MIT_LOCK_ON_MASK          0x0000FFFFu
#define PA_MIT_LOCK_OFF_SHIFT        16
#define PA_MIT_LOCK_OFF_MASK         0xFFFF0000u

/* ---- z words, signed with 16 fraction bits ---- */
#define PA_MIT_Z_SHIFT               0
#define PA_MIT_Z_MASK                0x0003FFFFu
#define PA_MIT_Z_FRAC                16

/* ---- Blanker field ranges ---- */
#define PA_MIT_MEAN_SHIFT_MAX        12u

#endif /* PA_MIT_REGS_H */
