/* ============================================================================
 * pa_regs.h : Pasilla-ACQ register map for host software
 * ============================================================================
 */

#ifndef PA_REGS_H
#define PA_REGS_H

/* ---- Field helpers ---- */
#define PA_FIELD_GET(reg, field) (((reg) & field##_MASK) >> field##_SHIFT)
#define PA_FIELD_SET(field, value) (((unsigned int)(value) << field##_SHIFT) & field##_MASK)

/* ---- Global registers ---- */
#define PA_REG_ID                 0x0000u
#define PA_REG_CMD                0x0004u
#define PA_REG_ABORT              0x0008u
#define PA_REG_STATUS             0x000Cu
#define PA_REG_IRQ_ENABLE         0x0010u
#define PA_REG_IRQ_STATUS         0x0014u
#define PA_REG_ERROR              0x0018u

/* ---- Job staging registers ---- */
#define PA_REG_JOB_MODE           0x0040u
#define PA_REG_JOB_SHIFT          0x0044u
#define PA_REG_JOB_CODE           0x0048u
#define PA_REG_JOB_STEPS          0x004Cu
#define PA_REG_JOB_SEC_CODE       0x0050u
#define PA_REG_JOB_SEC            0x0054u
#define PA_REG_JOB_CARR_START     0x0058u
#define PA_REG_JOB_CARR_STEP      0x005Cu
#define PA_REG_JOB_RATE           0x0060u
#define PA_REG_JOB_CDOPP_START    0x0064u
#define PA_REG_JOB_CDOPP_STEP     0x0068u
#define PA_REG_JOB_LOBE           0x006Cu

/* ---- Report at the head of the result FIFO ---- */
#define PA_REG_RESULT(word)       (0x0080u + 4u * (word))
#define PA_RESULT_WORDS           10u

/* ---- Port registers ---- */
#define PA_PORT_BASE(port)        (0x0100u + 0x80u * (port))
#define PA_PORT_BLANK_CFG         0x00u
#define PA_PORT_BLANK_COUNT       0x04u
#define PA_PORT_BANK0_NTAPS       0x08u
#define PA_PORT_BANK1_NTAPS       0x0Cu
#define PA_PORT_BANK0_TAPS        0x40u
#define PA_PORT_BANK1_TAPS        0x60u
#define PA_PORT_NTAPS(bank)       (PA_PORT_BANK0_NTAPS + 4u * (bank))
#define PA_PORT_TAPS(bank, word)  (PA_PORT_BANK0_TAPS + 0x20u * (bank) + 4u * (word))
#define PA_TAP_WORDS              8u

/* ---- Code buffers, write only, whole words ---- */
#define PA_CODE_BASE(buffer)      (0x1000u + 0x800u * (buffer))
#define PA_CODE_WORD(buffer, w)   (PA_CODE_BASE(buffer) + 4u * (w))
#define PA_CODE_WORDS             320u

/* ---- ID ---- */
#define PA_ID_MAGIC_SHIFT         16
#define PA_ID_MAGIC_MASK          0xFFFF0000u
#define PA_ID_VERSION_SHIFT       8
#define PA_ID_VERSION_MASK        0x0000FF00u
#define PA_ID_VERSION_MAJOR_SHIFT 12
#define PA_ID_VERSION_MAJOR_MASK  0x0000F000u
#define PA_ID_VERSION_MINOR_SHIFT 8
#define PA_ID_VERSION_MINOR_MASK  0x00000F00u
#define PA_ID_BLANKING_SHIFT      2
#define PA_ID_BLANKING_MASK       0x00000004u
#define PA_ID_BOC_DIRECT_SHIFT    1
#define PA_ID_BOC_DIRECT_MASK     0x00000002u
#define PA_ID_PORT1_SHIFT         0
#define PA_ID_PORT1_MASK          0x00000001u
#define PA_ID_MAGIC               0x5041u
#define PA_ID_VERSION_MAJOR       1u
#define PA_ID_VERSION_MINOR       0u
#define PA_ID_VERSION             0x10u

/* ---- CMD ---- */
#define PA_CMD_SUBMIT             0x00000001u
#define PA_CMD_FLUSH              0x00000002u
#define PA_CMD_POP                0x00000004u

/* ---- ABORT ---- */
#define PA_ABORT_SEQ_SHIFT        0
#define PA_ABORT_SEQ_MASK         0x00000007u

/* ---- STATUS ---- */
#define PA_STATUS_QUEUED_SHIFT    0
#define PA_STATUS_QUEUED_MASK     0x00000007u
#define PA_STATUS_RESULTS_SHIFT   4
#define PA_STATUS_RESULTS_MASK    0x000000F0u
#define PA_STATUS_RUNNING_SHIFT   8
#define PA_STATUS_RUNNING_MASK    0x00000100u
#define PA_STATUS_RUN_SEQ_SHIFT   9
#define PA_STATUS_RUN_SEQ_MASK    0x00000E00u
#define PA_STATUS_HELD_SHIFT      12
#define PA_STATUS_HELD_MASK       0x00001000u
#define PA_STATUS_RUN_PORT_SHIFT  13
#define PA_STATUS_RUN_PORT_MASK   0x00002000u
#define PA_STATUS_RESERVED_SHIFT  16
#define PA_STATUS_RESERVED_MASK   0x000F0000u
#define PA_STATUS_BUSY_SHIFT      20
#define PA_STATUS_BUSY_MASK       0x00100000u

/* ---- IRQ_ENABLE and IRQ_STATUS ---- */
#define PA_IRQ_RESULT             0x00000001u
#define PA_IRQ_JOB_DONE           0x00000002u
#define PA_IRQ_ERROR              0x00000004u

/* ---- ERROR ---- */
#define PA_ERROR_CODE_SHIFT       0
#define PA_ERROR_CODE_MASK        0x0000000Fu

#define PA_ERR_NONE               0u
#define PA_ERR_QUEUE_FULL         1u
#define PA_ERR_RANGE              2u
#define PA_ERR_ABSENT             3u
#define PA_ERR_CODE_BUSY          4u
#define PA_ERR_BANK_BUSY          5u
#define PA_ERR_POP_EMPTY          6u
#define PA_ERR_ABORT_SEQ          7u
#define PA_ERR_ADDRESS            8u

/* ---- JOB_MODE ---- */
#define PA_JOB_TAG_SHIFT          0
#define PA_JOB_TAG_MASK           0x000000FFu
#define PA_JOB_PORT_SHIFT         8
#define PA_JOB_PORT_MASK          0x00000100u
#define PA_JOB_MODE_SHIFT         9
#define PA_JOB_MODE_MASK          0x00000600u
#define PA_JOB_CODE_BUF_SHIFT     11
#define PA_JOB_CODE_BUF_MASK      0x00000800u
#define PA_JOB_PERIODS_SHIFT      12
#define PA_JOB_PERIODS_MASK       0x00003000u
#define PA_JOB_NPART_SHIFT        14
#define PA_JOB_NPART_MASK         0x0007C000u
#define PA_JOB_K_SHIFT            19
#define PA_JOB_K_MASK             0x01F80000u
#define PA_JOB_TAP_BANK_SHIFT     25
#define PA_JOB_TAP_BANK_MASK      0x02000000u
#define PA_JOB_PRESUM_SHIFT       26
#define PA_JOB_PRESUM_MASK        0x0C000000u

#define PA_MODE_BPSK10            0u
#define PA_MODE_BPSK1             1u
#define PA_MODE_BOC_DIRECT        2u
#define PA_MODE_BOC_SIDEBAND      3u

/* ---- JOB_SHIFT ---- */
#define PA_JOB_OUT_SHIFT_SHIFT    0
#define PA_JOB_OUT_SHIFT_MASK     0x0000001Fu
#define PA_JOB_DUMP_SHIFT_SHIFT   8
#define PA_JOB_DUMP_SHIFT_MASK    0x00000F00u
#define PA_JOB_MAG_SHIFT_SHIFT    12
#define PA_JOB_MAG_SHIFT_MASK     0x0000F000u
#define PA_JOB_EXCL_SHIFT         16
#define PA_JOB_EXCL_MASK          0x000F0000u

/* ---- JOB_CODE ---- */
#define PA_JOB_CODE_LEN_SHIFT     0
#define PA_JOB_CODE_LEN_MASK      0x00003FFFu
#define PA_JOB_START_CHIP_SHIFT   16
#define PA_JOB_START_CHIP_MASK    0x3FFF0000u

/* ---- JOB_STEPS ---- */
#define PA_JOB_START_SAMPLE_SHIFT 0
#define PA_JOB_START_SAMPLE_MASK  0x00000007u
#define PA_JOB_CODE_STEPS_SHIFT   8
#define PA_JOB_CODE_STEPS_MASK    0x0000FF00u
#define PA_JOB_DOPP_STEPS_SHIFT   16
#define PA_JOB_DOPP_STEPS_MASK    0x00FF0000u

/* ---- JOB_SEC ---- */
#define PA_JOB_SEC_LEN_SHIFT      0
#define PA_JOB_SEC_LEN_MASK       0x0000001Fu
#define PA_JOB_SEC_START_SHIFT    8
#define PA_JOB_SEC_START_MASK     0x00001F00u

/* ---- Job field ranges ---- */
#define PA_NPART_MIN              8u
#define PA_NPART_MAX              16u
#define PA_OUT_SHIFT_MAX          23u
#define PA_CODE_LEN_MIN           16u
#define PA_CODE_LEN_MAX           10230u
#define PA_RATE_MIN               0x00000001u
#define PA_RATE_MAX               0x41000000u
#define PA_CDOPP_START_LIMIT      0x00100000
#define PA_CDOPP_STEP_LIMIT       0x00001000

/* ---- BLANK_CFG ---- */
#define PA_BLANK_THRESHOLD_SHIFT  0
#define PA_BLANK_THRESHOLD_MASK   0x0000001Fu
#define PA_BLANK_HOLD_SHIFT       8
#define PA_BLANK_HOLD_MASK        0x0000FF00u
#define PA_BLANK_ENABLE_SHIFT     31
#define PA_BLANK_ENABLE_MASK      0x80000000u

/* ---- BANKn_NTAPS ---- */
#define PA_NTAPS_SHIFT            0
#define PA_NTAPS_MASK             0x0000001Fu

/* ---- RESULT0 ---- */
#define PA_RESULT_TAG_SHIFT       0
#define PA_RESULT_TAG_MASK        0x000000FFu
#define PA_RESULT_SEQ_SHIFT       8
#define PA_RESULT_SEQ_MASK        0x00000700u
#define PA_RESULT_PORT_SHIFT      11
#define PA_RESULT_PORT_MASK       0x00000800u
#define PA_RESULT_LAST_SHIFT      12
#define PA_RESULT_LAST_MASK       0x00001000u
#define PA_RESULT_ABORTED_SHIFT   13
#define PA_RESULT_ABORTED_MASK    0x00002000u
#define PA_RESULT_OVERRUN_SHIFT   14
#define PA_RESULT_OVERRUN_MASK    0x00004000u
#define PA_RESULT_ACC_SAT_SHIFT   15
#define PA_RESULT_ACC_SAT_MASK    0x00008000u
#define PA_RESULT_DUMP_CLIP_SHIFT 16
#define PA_RESULT_DUMP_CLIP_MASK  0x00010000u
#define PA_RESULT_NC_SAT_SHIFT    17
#define PA_RESULT_NC_SAT_MASK     0x00020000u
#define PA_RESULT_NPEAKS_SHIFT    18
#define PA_RESULT_NPEAKS_MASK     0x001C0000u

/* ---- RESULT1 to RESULT3 ---- */
#define PA_RESULT_PASS_SHIFT      0
#define PA_RESULT_PASS_MASK       0x0000FFFFu
#define PA_RESULT_START_HI_SHIFT  0
#define PA_RESULT_START_HI_MASK   0x0000FFFFu

/* ---- RESULT4 to RESULT7, one peak each ---- */
#define PA_RESULT_PEAK(k)         (4u + (k))
#define PA_PEAK_VALUE_SHIFT       0
#define PA_PEAK_VALUE_MASK        0x0000FFFFu
#define PA_PEAK_HYP_SHIFT         16
#define PA_PEAK_HYP_MASK          0x03FF0000u
#define PA_PEAK_BIN_SHIFT         26
#define PA_PEAK_BIN_MASK          0x3C000000u

/* ---- RESULT8 and RESULT9 ---- */
#define PA_RESULT_NOISE           8u
#define PA_RESULT_BLANKED         9u

#endif /* PA_REGS_H */
