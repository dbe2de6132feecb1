/* ============================================================================
 * pa_trk_regs.h : Pasilla-TRK register map for host software
 * ============================================================================
 */

#ifndef PA_TRK_REGS_H
#define PA_TRK_REGS_H

/* ---- Field helpers ---- */
#define PA_TRK_FIELD_GET(reg, field) (((reg) & field##_MASK) >> field##_SHIFT)
#define PA_TRK_FIELD_SET(field, value) (((unsigned int)(value) << field##_SHIFT) & field##_MASK)

/* ---- Sizes ---- */
#define PA_TRK_CHANNELS              48u
#define PA_TRK_FAMILIES              8u
#define PA_TRK_RECORD_DEPTH          128u
#define PA_TRK_RECORD_WORDS          16u
#define PA_TRK_CFG_WORDS             16u
#define PA_TRK_CODE_WORDS            4096u
#define PA_TRK_BLOCK_PAIRS           256u

/* ---- Global registers ---- */
#define PA_TRK_REG_ID                0x0000u
#define PA_TRK_REG_START             0x0004u
#define PA_TRK_REG_STOP              0x0008u
#define PA_TRK_REG_COMMIT            0x000Cu
#define PA_TRK_REG_POP               0x0010u
#define PA_TRK_REG_STATUS            0x0014u
#define PA_TRK_REG_SAMPLE_COUNT      0x0018u
#define PA_TRK_REG_THRESHOLD         0x001Cu
#define PA_TRK_REG_IRQ_ENABLE        0x0020u
#define PA_TRK_REG_IRQ_STATUS        0x0024u
#define PA_TRK_REG_ERROR             0x0028u

/* ---- Staging registers ---- */
#define PA_TRK_REG_STAGE_CARR        0x0030u
#define PA_TRK_REG_STAGE_RATE        0x0034u
#define PA_TRK_REG_STAGE_CTRL        0x0038u

/* ---- State masks and LOST, channels 0 to 31 in LO and 32 to 47 in HI ---- */
#define PA_TRK_REG_IDLE_LO           0x0040u
#define PA_TRK_REG_IDLE_HI           0x0044u
#define PA_TRK_REG_ARMED_LO          0x0048u
#define PA_TRK_REG_ARMED_HI          0x004Cu
#define PA_TRK_REG_RUNNING_LO        0x0050u
#define PA_TRK_REG_RUNNING_HI        0x0054u
#define PA_TRK_REG_STOPPING_LO       0x0058u
#define PA_TRK_REG_STOPPING_HI       0x005Cu
#define PA_TRK_REG_MISSED_LO         0x0060u
#define PA_TRK_REG_MISSED_HI         0x0064u
#define PA_TRK_REG_LOST_LO           0x0068u
#define PA_TRK_REG_LOST_HI           0x006Cu
#define PA_TRK_MASK_WORD(channel)    ((channel) >> 5)
#define PA_TRK_MASK_BIT(channel)     (1u << ((channel) & 31u))

/* ---- Family table, two words a family ---- */
#define PA_TRK_REG_FAMILY(family, word) (0x0080u + 8u * (family) + 4u * (word))
#define PA_TRK_FAMILY_TAPS           0u
#define PA_TRK_FAMILY_SHAPE          1u

/* ---- Head record window ---- */
#define PA_TRK_REG_RECORD(word)      (0x0100u + 4u * (word))

/* ---- Channel configuration ---- */
#define PA_TRK_REG_CHANNEL(channel, word) (0x1000u + 0x40u * (channel) + 4u * (word))

/* ---- Code RAM ---- */
#define PA_TRK_REG_CODE(word)        (0x4000u + 4u * (word))

/* ---- ID ---- */
#define PA_TRK_ID_MAGIC_SHIFT        16
#define PA_TRK_ID_MAGIC_MASK         0xFFFF0000u
#define PA_TRK_ID_VERSION_MAJOR_SHIFT 12
#define PA_TRK_ID_VERSION_MAJOR_MASK 0x0000F000u
#define PA_TRK_ID_VERSION_MINOR_SHIFT 8
#define PA_TRK_ID_VERSION_MINOR_MASK 0x00000F00u
#define PA_TRK_ID_CHANNELS_SHIFT     0
#define PA_TRK_ID_CHANNELS_MASK      0x000000FFu
#define PA_TRK_ID_MAGIC              0x5054u
#define PA_TRK_ID_VERSION_MAJOR      1u
#define PA_TRK_ID_VERSION_MINOR      0u

/* ---- START, STOP and COMMIT ---- */
#define PA_TRK_CMD_CHANNEL_SHIFT     0
#define PA_TRK_CMD_CHANNEL_MASK      0x0000003Fu

/* ---- STATUS ---- */
#define PA_TRK_STATUS_COUNT_SHIFT    0
#define PA_TRK_STATUS_COUNT_MASK     0x000000FFu

/* ---- THRESHOLD ---- */
#define PA_TRK_THRESHOLD_SHIFT       0
#define PA_TRK_THRESHOLD_MASK        0x000000FFu

/* ---- IRQ_ENABLE and IRQ_STATUS ---- */
#define PA_TRK_IRQ_RECORDS           0x00000001u
#define PA_TRK_IRQ_OVERFLOW          0x00000002u
#define PA_TRK_IRQ_MISSED            0x00000004u
#define PA_TRK_IRQ_RATE              0x00000008u
#define PA_TRK_IRQ_ERROR             0x00000010u
#define PA_TRK_IRQ_ALL               0x0000001Fu

/* ---- ERROR ---- */
#define PA_TRK_ERROR_CODE_SHIFT      0
#define PA_TRK_ERROR_CODE_MASK       0x0000000Fu

#define PA_TRK_ERR_NONE              0u
#define PA_TRK_ERR_ADDRESS           1u
#define PA_TRK_ERR_CHANNEL           2u
#define PA_TRK_ERR_STATE             3u
#define PA_TRK_ERR_CONFIG            4u
#define PA_TRK_ERR_RANGE             5u
#define PA_TRK_ERR_BUSY              6u
#define PA_TRK_ERR_EMPTY             7u

/* ---- STAGE_CTRL and channel word INTERVAL ---- */
#define PA_TRK_N_SHIFT               0
#define PA_TRK_N_MASK                0x0000003Fu
#define PA_TRK_SHIFT_SHIFT           8
#define PA_TRK_SHIFT_MASK            0x00001F00u
#define PA_TRK_TAG_SHIFT             16
#define PA_TRK_TAG_MASK              0x000F0000u

/* ---- Family word 0, TAPS ---- */
#define PA_TRK_TAPS_A_SHIFT          0
#define PA_TRK_TAPS_A_MASK           0x00003FFFu
#define PA_TRK_TAPS_B_SHIFT          16
#define PA_TRK_TAPS_B_MASK           0x3FFF0000u

/* ---- Family word 1, STAGES and SHORT_A ---- */
#define PA_TRK_STAGES_SHIFT          0
#define PA_TRK_STAGES_MASK           0x0000000Fu
#define PA_TRK_SHORT_A_SHIFT         16
#define PA_TRK_SHORT_A_MASK          0x3FFF0000u

/* ---- Channel configuration words ---- */
#define PA_TRK_CFG_CTRL              0u
#define PA_TRK_CFG_INTERVAL          1u
#define PA_TRK_CFG_START             2u
#define PA_TRK_CFG_EPOCH             3u
#define PA_TRK_CFG_CODE_FRAC         4u
#define PA_TRK_CFG_CARR_FRAC         5u
#define PA_TRK_CFG_CARR_WORD         6u
#define PA_TRK_CFG_CODE_RATE         7u
#define PA_TRK_CFG_DATA              8u
#define PA_TRK_CFG_PILOT             12u
#define PA_TRK_CFG_COMP_CODE         0u
#define PA_TRK_CFG_COMP_INIT         1u
#define PA_TRK_CFG_COMP_SEC          2u
#define PA_TRK_CFG_COMP_SPACING      3u

/* ---- CTRL ---- */
#define PA_TRK_CTRL_PORT_SHIFT       0
#define PA_TRK_CTRL_PORT_MASK        0x00000001u
#define PA_TRK_CTRL_DATA_EN_SHIFT    1
#define PA_TRK_CTRL_DATA_EN_MASK     0x00000002u
#define PA_TRK_CTRL_PILOT_EN_SHIFT   2
#define PA_TRK_CTRL_PILOT_EN_MASK    0x00000004u
#define PA_TRK_CTRL_BOC_SHIFT        3
#define PA_TRK_CTRL_BOC_MASK         0x00000008u
#define PA_TRK_CTRL_COMBINE_SHIFT    4
#define PA_TRK_CTRL_COMBINE_MASK     0x00000010u
#define PA_TRK_CTRL_ROTATION_SHIFT   8
#define PA_TRK_CTRL_ROTATION_MASK    0x00000300u
#define PA_TRK_CTRL_CODE_LEN_SHIFT   16
#define PA_TRK_CTRL_CODE_LEN_MASK    0x3FFF0000u

/* ---- EPOCH ---- */
#define PA_TRK_EPOCH_SHIFT           0
#define PA_TRK_EPOCH_MASK            0x0000FFFFu

/* ---- Component word CODE ---- */
#define PA_TRK_CODE_MEMORY_SHIFT     0
#define PA_TRK_CODE_MEMORY_MASK      0x00000001u
#define PA_TRK_CODE_FAMILY_SHIFT     4
#define PA_TRK_CODE_FAMILY_MASK      0x00000070u
#define PA_TRK_CODE_BASE_SHIFT       16
#define PA_TRK_CODE_BASE_MASK        0x0FFF0000u

/* ---- Component word INIT ---- */
#define PA_TRK_INIT_A_SHIFT          0
#define PA_TRK_INIT_A_MASK           0x00003FFFu
#define PA_TRK_INIT_B_SHIFT          16
#define PA_TRK_INIT_B_MASK           0x3FFF0000u

/* ---- Component word SEC ---- */
#define PA_TRK_SEC_BASE_SHIFT        0
#define PA_TRK_SEC_BASE_MASK         0x00000FFFu
#define PA_TRK_SEC_LEN_SHIFT         16
#define PA_TRK_SEC_LEN_MASK          0x00FF0000u
#define PA_TRK_SEC_START_SHIFT       24
#define PA_TRK_SEC_START_MASK        0x7F000000u

/* ---- Component word SPACING ---- */
#define PA_TRK_SPACING_SHIFT         0
#define PA_TRK_SPACING_MASK          0x0000FFFFu

/* ---- Channel limits ---- */
#define PA_TRK_CODE_LEN_MIN          1023u
#define PA_TRK_CODE_LEN_MAX          10230u
#define PA_TRK_N_MIN                 1u
#define PA_TRK_N_MAX                 32u
#define PA_TRK_CODE_RATE_LIMIT       0x80000000u
#define PA_TRK_SPACING_MAX           0x8000u
#define PA_TRK_SEC_LEN_MAX           128u
#define PA_TRK_STAGES_MIN            1u
#define PA_TRK_STAGES_MAX            14u

/* ---- Record words ---- */
#define PA_TRK_REC_HEAD              0u
#define PA_TRK_REC_FLAGS             1u
#define PA_TRK_REC_X                 2u
#define PA_TRK_REC_SAMPLE            3u
#define PA_TRK_REC_CODE_FRAC         4u
#define PA_TRK_REC_CARR_CYCLES       5u
#define PA_TRK_REC_CARR_FRAC         6u
#define PA_TRK_REC_DATA(tap)         (7u + (tap))
#define PA_TRK_REC_PILOT(tap)        (10u + (tap))
#define PA_TRK_REC_COMB(tap)         (13u + (tap))
#define PA_TRK_TAP_EARLY             0u
#define PA_TRK_TAP_PROMPT            1u
#define PA_TRK_TAP_LATE              2u

/* ---- Record word HEAD ---- */
#define PA_TRK_HEAD_CHANNEL_SHIFT    0
#define PA_TRK_HEAD_CHANNEL_MASK     0x0000003Fu
#define PA_TRK_HEAD_TAG_SHIFT        8
#define PA_TRK_HEAD_TAG_MASK         0x00000F00u
#define PA_TRK_HEAD_SEQ_SHIFT        16
#define PA_TRK_HEAD_SEQ_MASK         0xFFFF0000u

/* ---- Record word FLAGS ---- */
#define PA_TRK_FLAG_ACC_SAT          0x00000001u
#define PA_TRK_FLAG_OUT_SAT          0x00000002u
#define PA_TRK_FLAG_COMB_SAT         0x00000004u
#define PA_TRK_FLAG_SIGN             0x00000008u
#define PA_TRK_FLAG_COMBINE          0x00000010u
#define PA_TRK_FLAG_DATA_EN          0x00000020u
#define PA_TRK_FLAG_PILOT_EN         0x00000040u
#define PA_TRK_FLAGS_EPOCH_SHIFT     16
#define PA_TRK_FLAGS_EPOCH_MASK      0xFFFF0000u

/* ---- Record sum words, I in the low half and Q in the high half ---- */
#define PA_TRK_SUM_I_SHIFT           0
#define PA_TRK_SUM_I_MASK            0x0000FFFFu
#define PA_TRK_SUM_Q_SHIFT           16
#define PA_TRK_SUM_Q_MASK            0xFFFF0000u

/* ---- Code family settings ---- */
/* INIT_B depends on the PRN and component and is not listed. */
#define PA_TRK_GPS_CA_STAGES         10u
#define PA_TRK_GPS_CA_TAPS_A         0x0204u
#define PA_TRK_GPS_CA_TAPS_B         0x03A6u
#define PA_TRK_GPS_CA_SHORT_A        0u
#define PA_TRK_GPS_CA_INIT_A         0x03FFu
#define PA_TRK_GPS_CA_CODE_LEN       1023u

#define PA_TRK_GPS_L5_STAGES         13u
#define PA_TRK_GPS_L5_TAPS_A         0x1B00u
#define PA_TRK_GPS_L5_TAPS_B         0x18EDu
#define PA_TRK_GPS_L5_SHORT_A        8190u
#define PA_TRK_GPS_L5_INIT_A         0x1FFFu
#define PA_TRK_GPS_L5_CODE_LEN       10230u

#define PA_TRK_GAL_E5A_STAGES        14u
#define PA_TRK_GAL_E5A_TAPS_A        0x20A1u
#define PA_TRK_GAL_E5A_TAPS_B        0x28D8u
#define PA_TRK_GAL_E5A_SHORT_A       0u
#define PA_TRK_GAL_E5A_INIT_A        0x3FFFu
#define PA_TRK_GAL_E5A_CODE_LEN      10230u

#endif /* PA_TRK_REGS_H */
