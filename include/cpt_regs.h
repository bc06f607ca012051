/* Catalpa-PTS register map: byte offsets from the block's APB base */
#ifndef CPT_REGS_H
#define CPT_REGS_H

/* Field masks are in place; shift a field right by its _SHIFT after masking. */

/* Identification */
#define CPT_REG_ID                    0x000u
#define CPT_REG_HWCFG                 0x004u

#define CPT_ID_VALUE                  0x43505453u

#define CPT_HWCFG_MINOR_SHIFT         0
#define CPT_HWCFG_MINOR_MASK          0x000000FFu
#define CPT_HWCFG_MAJOR_SHIFT         8
#define CPT_HWCFG_MAJOR_MASK          0x0000FF00u
#define CPT_HWCFG_PATCH_ENABLE        0x00010000u
#define CPT_HWCFG_ECC_ENABLE          0x00020000u
#define CPT_HWCFG_NUM_LANES_SHIFT     18
#define CPT_HWCFG_NUM_LANES_MASK      0x001C0000u
#define CPT_HWCFG_MAJOR_VALUE         1u
#define CPT_HWCFG_MINOR_VALUE         0u

/* Control and status */
#define CPT_REG_CTRL                  0x008u
#define CPT_REG_CMD                   0x00Cu
#define CPT_REG_STATUS                0x010u
#define CPT_REG_IRQ_STATUS            0x014u
#define CPT_REG_IRQ_ENABLE            0x018u
#define CPT_REG_UCODE_IRQ             0x01Cu

#define CPT_CTRL_ABORT                0x00000001u
#define CPT_CTRL_TRACK_ENABLE         0x00000002u

#define CPT_CMD_CODE_MASK             0x0000FFFFu

#define CPT_STATUS_UCODE_SHIFT        0
#define CPT_STATUS_UCODE_MASK         0x0000FFFFu
#define CPT_STATUS_HALTED             0x00010000u
#define CPT_STATUS_WIN_KIND_SHIFT     17
#define CPT_STATUS_WIN_KIND_MASK      0x00060000u
#define CPT_STATUS_WIN_HELD           0x00080000u
#define CPT_STATUS_PC_SHIFT           20
#define CPT_STATUS_PC_MASK            0xFFF00000u

/* Window kinds, as in STATUS.WIN_KIND and the WREQ instruction */
#define CPT_WIN_KIND_TRAINING         0u
#define CPT_WIN_KIND_TRACKING         1u
#define CPT_WIN_KIND_UPDATE           2u
#define CPT_WIN_KIND_NONE             3u

/* Interrupt causes (IRQ_STATUS, IRQ_ENABLE) */
#define CPT_IRQ_JOB_DONE              0x00000001u
#define CPT_IRQ_JOB_FAILED            0x00000002u
#define CPT_IRQ_FATAL                 0x00000004u
#define CPT_IRQ_CHECKER               0x00000008u
#define CPT_IRQ_PATCH_VERIFIED        0x00000010u
#define CPT_IRQ_PATCH_REJECTED        0x00000020u
#define CPT_IRQ_PATCH_SWAPPED         0x00000040u
#define CPT_IRQ_PATCH_FALLBACK        0x00000080u
#define CPT_IRQ_TRACK_SKIP            0x00000100u
#define CPT_IRQ_REF_OWED              0x00000200u
#define CPT_IRQ_CAPTURE_ERR           0x00000400u
#define CPT_IRQ_DFI_ERR               0x00000800u
#define CPT_IRQ_ALL                   0x00000FFFu

/* Interrupt-cause word of the microcode (UCODE_IRQ) */
#define CPT_UCODE_IRQ_DONE            0x00000001u
#define CPT_UCODE_IRQ_FAILED          0x00000002u

/* Job limits, checker timeout and event wait bound */
#define CPT_REG_RETRY_LIMIT           0x020u
#define CPT_REG_ERR_LIMIT             0x024u
#define CPT_REG_CFC_TIMEOUT           0x028u
#define CPT_REG_WAIT_LIMIT            0x02Cu

/* Tracking and window statistics */
#define CPT_REG_TRACK_INTERVAL        0x030u
#define CPT_REG_TRACK_GRANT_BOUND     0x034u
#define CPT_REG_TRACK_PROBE_BURSTS    0x038u
#define CPT_REG_TRACK_HYSTERESIS      0x03Cu
#define CPT_REG_TRACK_SKIP_COUNT      0x040u
#define CPT_REG_WIN_COUNT             0x044u
#define CPT_REG_WIN_LEN_MAX           0x048u
#define CPT_REG_WIN_LEN_LAST          0x04Cu

#define CPT_COUNT_MASK                0x0000FFFFu

/* DRAM timing, in clk_i cycles */
#define CPT_REG_T_RCD                 0x080u
#define CPT_REG_T_RP                  0x084u
#define CPT_REG_T_RAS                 0x088u
#define CPT_REG_T_RFC                 0x08Cu
#define CPT_REG_T_REFI                0x090u
#define CPT_REG_T_CCD_S               0x094u
#define CPT_REG_T_CCD_L               0x098u
#define CPT_REG_T_WTR_S               0x09Cu
#define CPT_REG_T_WTR_L               0x0A0u
#define CPT_REG_T_RTW                 0x0A4u
#define CPT_REG_T_RTP                 0x0A8u
#define CPT_REG_T_WR                  0x0ACu
#define CPT_REG_T_MOD                 0x0B0u
#define CPT_REG_T_MRD                 0x0B4u
#define CPT_REG_T_WLMRD               0x0B8u
#define CPT_REG_T_WLO                 0x0BCu

/* Training command settings */
#define CPT_REG_SETTLE                0x0C0u
#define CPT_REG_CMD_PHASE             0x0C4u
#define CPT_REG_REF_OWED_LIMIT        0x0C8u
#define CPT_REG_CAPTURE_TIMEOUT       0x0CCu
#define CPT_REG_TRAIN_ROW             0x0D0u
#define CPT_REG_TRAIN_BANK            0x0D4u

#define CPT_TRAIN_BANK_BA_SHIFT       0
#define CPT_TRAIN_BANK_BA_MASK        0x00000003u
#define CPT_TRAIN_BANK_BG_SHIFT       2
#define CPT_TRAIN_BANK_BG_MASK        0x0000000Cu

/* Writable bits of the RW registers */
#define CPT_CTRL_WRITE_MASK               0x00000003u
#define CPT_CTRL_READ_MASK                0x00000002u
#define CPT_CMD_READ_MASK                 0x0000FFFFu
#define CPT_IRQ_ENABLE_READ_MASK          CPT_IRQ_ALL
#define CPT_RETRY_LIMIT_READ_MASK         0x000000FFu
#define CPT_ERR_LIMIT_READ_MASK           0x000000FFu
#define CPT_CFC_TIMEOUT_READ_MASK         0x0000FFFFu
#define CPT_WAIT_LIMIT_READ_MASK          0x00FFFFFFu
#define CPT_TRACK_INTERVAL_READ_MASK      0x00FFFFFFu
#define CPT_TRACK_GRANT_BOUND_READ_MASK   0x0000FFFFu
#define CPT_TRACK_PROBE_BURSTS_READ_MASK  0x000000FFu
#define CPT_TRACK_HYSTERESIS_READ_MASK    0x0000000Fu
#define CPT_T_RCD_READ_MASK               0x000000FFu
#define CPT_T_RP_READ_MASK                0x000000FFu
#define CPT_T_RAS_READ_MASK               0x000000FFu
#define CPT_T_RFC_READ_MASK               0x000003FFu
#define CPT_T_REFI_READ_MASK              0x0000FFFFu
#define CPT_T_CCD_S_READ_MASK             0x0000000Fu
#define CPT_T_CCD_L_READ_MASK             0x0000000Fu
#define CPT_T_WTR_S_READ_MASK             0x0000003Fu
#define CPT_T_WTR_L_READ_MASK             0x0000003Fu
#define CPT_T_RTW_READ_MASK               0x0000003Fu
#define CPT_T_RTP_READ_MASK               0x0000003Fu
#define CPT_T_WR_READ_MASK                0x0000003Fu
#define CPT_T_MOD_READ_MASK               0x0000003Fu
#define CPT_T_MRD_READ_MASK               0x0000003Fu
#define CPT_T_WLMRD_READ_MASK             0x0000003Fu
#define CPT_T_WLO_READ_MASK               0x0000003Fu
#define CPT_SETTLE_READ_MASK              0x0000000Fu
#define CPT_CMD_PHASE_READ_MASK           0x00000003u
#define CPT_REF_OWED_LIMIT_READ_MASK      0x0000000Fu
#define CPT_CAPTURE_TIMEOUT_READ_MASK     0x000000FFu
#define CPT_TRAIN_ROW_READ_MASK           0x0001FFFFu
#define CPT_TRAIN_BANK_READ_MASK          0x0000000Fu
#define CPT_PARAM_READ_MASK               0xFFFFFFFFu

/* Reset values of the RW registers */
#define CPT_CTRL_RESET                    0u
#define CPT_CMD_RESET                     0u
#define CPT_IRQ_ENABLE_RESET              0u
#define CPT_RETRY_LIMIT_RESET             3u
#define CPT_ERR_LIMIT_RESET               4u
#define CPT_CFC_TIMEOUT_RESET             256u
#define CPT_WAIT_LIMIT_RESET              262144u
#define CPT_TRACK_INTERVAL_RESET          40000u
#define CPT_TRACK_GRANT_BOUND_RESET       64u
#define CPT_TRACK_PROBE_BURSTS_RESET      4u
#define CPT_TRACK_HYSTERESIS_RESET        2u
#define CPT_T_RCD_RESET                   6u
#define CPT_T_RP_RESET                    6u
#define CPT_T_RAS_RESET                   13u
#define CPT_T_RFC_RESET                   140u
#define CPT_T_REFI_RESET                  3120u
#define CPT_T_CCD_S_RESET                 1u
#define CPT_T_CCD_L_RESET                 2u
#define CPT_T_WTR_S_RESET                 1u
#define CPT_T_WTR_L_RESET                 3u
#define CPT_T_RTW_RESET                   4u
#define CPT_T_RTP_RESET                   3u
#define CPT_T_WR_RESET                    6u
#define CPT_T_MOD_RESET                   6u
#define CPT_T_MRD_RESET                   2u
#define CPT_T_WLMRD_RESET                 10u
#define CPT_T_WLO_RESET                   3u
#define CPT_SETTLE_RESET                  4u
#define CPT_CMD_PHASE_RESET               0u
#define CPT_REF_OWED_LIMIT_RESET          6u
#define CPT_CAPTURE_TIMEOUT_RESET         32u
#define CPT_TRAIN_ROW_RESET               0u
#define CPT_TRAIN_BANK_RESET              0u
#define CPT_PARAM_RESET                   0u

/* Firmware parameters */
#define CPT_NUM_PARAMS                16u
#define CPT_REG_PARAM(i)              (0x100u + 4u * (unsigned)(i))

/* Error counters and log */
#define CPT_REG_ERR_COUNT(c)          (0x200u + 4u * (unsigned)(c))
#define CPT_REG_ERR_FIRST             0x240u
#define CPT_REG_ERR_LAST              0x244u

#define CPT_ERR_CLASS_SHIFT           0
#define CPT_ERR_CLASS_MASK            0x0000000Fu
#define CPT_ERR_PC_SHIFT              16
#define CPT_ERR_PC_MASK               0x0FFF0000u
#define CPT_ERR_LOGGED                0x80000000u

/* Error classes */
#define CPT_ERR_NONE                  0u
#define CPT_ERR_SIGNATURE             1u
#define CPT_ERR_ENTER_EXIT            2u
#define CPT_ERR_BLOCK_LEN             3u
#define CPT_ERR_TIMEOUT               4u
#define CPT_ERR_STACK                 5u
#define CPT_ERR_PARITY                6u
#define CPT_ERR_ILLEGAL               7u
#define CPT_ERR_WINDOW                8u
#define CPT_ERR_CAPTURE               9u
#define CPT_ERR_DFI                   10u
#define CPT_ERR_REFRESH               11u
#define CPT_ERR_ABORT                 12u
#define CPT_ERR_FIRST_CLASS           CPT_ERR_SIGNATURE
#define CPT_ERR_LAST_CLASS            CPT_ERR_ABORT

/* Live PHY codes, read only */
#define CPT_MAX_LANES                 5u
#define CPT_LANE_BITS                 8u
#define CPT_MAX_BITS                  (CPT_MAX_LANES * CPT_LANE_BITS)
#define CPT_REG_RD_DQ(b)              (0x400u + 4u * (unsigned)(b))
#define CPT_REG_WR_DQ(b)              (0x4A0u + 4u * (unsigned)(b))
#define CPT_REG_WR_DQS(l)             (0x540u + 4u * (unsigned)(l))
#define CPT_REG_RD_GATE(l)            (0x560u + 4u * (unsigned)(l))
#define CPT_REG_RD_VREF(l)            (0x580u + 4u * (unsigned)(l))
#define CPT_CODE_MASK                 0x0000003Fu

/* Patch manager window */
#define CPT_PATCH_BASE                0x1000u
#define CPT_PATCH_END                 0x1FFFu
#define CPT_PATCH_CTRL                0x1000u
#define CPT_PATCH_STATUS              0x1004u
#define CPT_PATCH_VERSION             0x1008u
#define CPT_PATCH_ROM_ID              0x100Cu
#define CPT_PATCH_WORDS               0x1010u
#define CPT_PATCH_CRC                 0x1014u
#define CPT_PATCH_ACTIVE_VERSION      0x1018u
#define CPT_PATCH_CRC_SEEN            0x101Cu
#define CPT_PATCH_CAM_ENTRIES         16u
#define CPT_PATCH_CAM_LO(i)           (0x1100u + 8u * (unsigned)(i))
#define CPT_PATCH_CAM_HI(i)           (0x1104u + 8u * (unsigned)(i))
#define CPT_PATCH_IMAGE_WORDS         512u
#define CPT_PATCH_IMAGE(k)            (0x1800u + 4u * (unsigned)(k))

#define CPT_PATCH_CTRL_ACTIVATE       0x00000001u
#define CPT_PATCH_CTRL_CANCEL         0x00000002u
#define CPT_PATCH_CTRL_REDIRECT_OFF   0x00000004u

#define CPT_PATCH_STATUS_STATE_SHIFT      0
#define CPT_PATCH_STATUS_STATE_MASK       0x0000000Fu
#define CPT_PATCH_STATUS_REJECT_SHIFT     4
#define CPT_PATCH_STATUS_REJECT_MASK      0x000000F0u
#define CPT_PATCH_STATUS_ACTIVE_BANK      0x00000100u
#define CPT_PATCH_STATUS_REDIRECT_ENABLED 0x00000200u
#define CPT_PATCH_STATUS_FALLBACK         0x00000400u
#define CPT_PATCH_STATUS_SHADOW_LOCKED    0x00000800u

/* Patch states */
#define CPT_PATCH_STATE_IDLE          0u
#define CPT_PATCH_STATE_VERIFYING     1u
#define CPT_PATCH_STATE_PENDING       2u
#define CPT_PATCH_STATE_ACTIVE        3u
#define CPT_PATCH_STATE_REJECTED      4u
#define CPT_PATCH_STATE_FALLBACK      5u

/* Reject causes, checked in the order size, ROM identifier, version, offset,
   duplicate address, protected range, CRC */
#define CPT_PATCH_REJECT_NONE         0u
#define CPT_PATCH_REJECT_CRC          1u
#define CPT_PATCH_REJECT_ROM_ID       2u
#define CPT_PATCH_REJECT_VERSION      3u
#define CPT_PATCH_REJECT_OFFSET       4u
#define CPT_PATCH_REJECT_DUPLICATE    5u
#define CPT_PATCH_REJECT_PROTECTED    6u
#define CPT_PATCH_REJECT_SIZE         7u

#define CPT_PATCH_WORDS_MIN           1u
#define CPT_PATCH_WORDS_MAX           512u

#define CPT_CAM_LO_VALID              0x00000001u
#define CPT_CAM_LO_ROM_ADDRESS_SHIFT  1
#define CPT_CAM_LO_ROM_ADDRESS_MASK   0x00000FFEu
#define CPT_CAM_LO_OVERLAY_SHIFT      12
#define CPT_CAM_LO_OVERLAY_MASK       0x001FF000u
#define CPT_CAM_HI_BLOCK_OFFSET_SHIFT 0
#define CPT_CAM_HI_BLOCK_OFFSET_MASK  0x000000FFu
#define CPT_CAM_HI_SIGNATURE_SHIFT    8
#define CPT_CAM_HI_SIGNATURE_MASK     0x00FFFF00u
#define CPT_CAM_LO_READ_MASK          0x001FFFFFu
#define CPT_CAM_HI_READ_MASK          0x00FFFFFFu

/* Result window */
#define CPT_RESULT_BASE               0x2000u
#define CPT_RESULT_WORDS              256u
#define CPT_RESULT(w)                 (0x2000u + 4u * (unsigned)(w))

/* Result word indices */
#define CPT_RESULT_LEVELING(l)        (0x00u + (unsigned)(l))
#define CPT_RESULT_GATE(l)            (0x08u + (unsigned)(l))
#define CPT_RESULT_READ_VREF(l)       (0x10u + (unsigned)(l))
#define CPT_RESULT_WRITE_VREF(l)      (0x18u + (unsigned)(l))
#define CPT_RESULT_WRITE_VREF_CHOSEN  0x1Du
#define CPT_RESULT_MR6                0x1Eu
#define CPT_RESULT_READ_EYE(b)        (0x20u + (unsigned)(b))
#define CPT_RESULT_WRITE_EYE(b)       (0x48u + (unsigned)(b))
#define CPT_RESULT_VREF_SCAN(k)       (0x70u + (unsigned)(k))
#define CPT_RESULT_VREF_SCAN_REPEAT   0x80u
#define CPT_RESULT_PROGRESS           0xF0u

#define CPT_RESULT_CODE_SHIFT         26
#define CPT_RESULT_CODE_MASK          0xFC000000u

/* Firmware commands (CMD) */
#define CPT_CMD_WRITE_LEVELING        1u
#define CPT_CMD_READ_GATE             2u
#define CPT_CMD_READ_EYE              3u
#define CPT_CMD_WRITE_EYE             4u
#define CPT_CMD_FULL_TRAINING         5u
#define CPT_CMD_TRACKING              6u
#define CPT_CMD_APPLY_SETTINGS        7u

/* Parameter numbers */
#define CPT_PARAM_MR(n)               ((unsigned)(n))
#define CPT_PARAM_LANE_MASK           7u
#define CPT_PARAM_BURSTS              8u
#define CPT_PARAM_TAPS                9u
#define CPT_PARAM_WRITE_BANK          10u
#define CPT_PARAM_READ_VREF           11u
#define CPT_PARAM_WRITE_VREF          12u
#define CPT_PARAM_GATE_MARGIN         13u
#define CPT_PARAM_APPLY_LANE(l)       (11u + (unsigned)(l))

#define CPT_TAPS_START_SHIFT          0
#define CPT_TAPS_START_MASK           0x0000003Fu
#define CPT_TAPS_END_SHIFT            8
#define CPT_TAPS_END_MASK             0x00003F00u
#define CPT_VREF_FIRST_SHIFT          0
#define CPT_VREF_FIRST_MASK           0x0000003Fu
#define CPT_VREF_STEP_SHIFT           8
#define CPT_VREF_STEP_MASK            0x00003F00u
#define CPT_WRITE_VREF_RANGE          0x00004000u
#define CPT_WRITE_VREF_PRBS15         0x00010000u
#define CPT_APPLY_WR_DQS_SHIFT        0
#define CPT_APPLY_WR_DQS_MASK         0x0000003Fu
#define CPT_APPLY_RD_GATE_SHIFT       8
#define CPT_APPLY_RD_GATE_MASK        0x00003F00u
#define CPT_APPLY_RD_VREF_SHIFT       16
#define CPT_APPLY_RD_VREF_MASK        0x003F0000u
#define CPT_APPLY_VALID               0x80000000u

/* Microcode status word (STATUS[15:0]) */
#define CPT_JOB_CODE_SHIFT            0
#define CPT_JOB_CODE_MASK             0x000000FFu
#define CPT_JOB_STATE_SHIFT           8
#define CPT_JOB_STATE_MASK            0x00000F00u
#define CPT_JOB_REASON_SHIFT          12
#define CPT_JOB_REASON_MASK           0x0000F000u

#define CPT_JOB_STATE_RUNNING         1u
#define CPT_JOB_STATE_DONE            2u
#define CPT_JOB_STATE_FAILED          3u

#define CPT_JOB_REASON_NO_GRANT       1u
#define CPT_JOB_REASON_NOT_FOUND      2u
#define CPT_JOB_REASON_UNSUPPORTED    3u
#define CPT_JOB_REASON_RETRY_LIMIT    4u
#define CPT_JOB_REASON_ABORTED        5u
#define CPT_JOB_REASON_ERROR_LIMIT    6u

/* Progress record (result word CPT_RESULT_PROGRESS) */
#define CPT_PROGRESS_JOB_SHIFT        0
#define CPT_PROGRESS_JOB_MASK         0x000000FFu
#define CPT_PROGRESS_STEP_SHIFT       8
#define CPT_PROGRESS_STEP_MASK        0x0000FF00u
#define CPT_PROGRESS_STAGE_SHIFT      16
#define CPT_PROGRESS_STAGE_MASK       0x00FF0000u
#define CPT_PROGRESS_STOP_SHIFT       24
#define CPT_PROGRESS_STOP_MASK        0xFF000000u

#endif
