/* ============================================================================
 * tdbs_regs.h : Talavera-DBS register and descriptor map
 * ============================================================================ */

#ifndef TDBS_REGS_H
#define TDBS_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define TDBS_ID                     0x0000
#define TDBS_VERSION                0x0004
#define TDBS_CTRL                   0x0008
#define TDBS_STATUS                 0x000C
#define TDBS_IRQ_STATUS             0x0010
#define TDBS_IRQ_ENABLE             0x0014
#define TDBS_RING_DOORBELL          0x0018
#define TDBS_RING_STATUS            0x001C
#define TDBS_RING_BASE_LO           0x0020
#define TDBS_RING_BASE_HI           0x0024
#define TDBS_RING_SIZE              0x0028
#define TDBS_FATAL_TIMEOUT          0x002C
#define TDBS_FRAME_COUNT            0x0030
#define TDBS_DROP_COUNT             0x0034
#define TDBS_RING_ERROR_INFO        0x0038
#define TDBS_NO_RING_COUNT          0x003C
#define TDBS_FRAME_SIZE             0x0040
#define TDBS_FFT_SCALE              0x0044
#define TDBS_CUBE_BASE0_LO          0x0048
#define TDBS_CUBE_BASE0_HI          0x004C
#define TDBS_CUBE_BASE1_LO          0x0050
#define TDBS_CUBE_BASE1_HI          0x0054
#define TDBS_CMAP_BASE_LO           0x0058
#define TDBS_CMAP_BASE_HI           0x005C
#define TDBS_CHIRP_GAP              0x0060
#define TDBS_MAX_MISSING            0x0064
#define TDBS_DC_CTRL                0x0068
#define TDBS_SAT_CTRL               0x006C
#define TDBS_CFAR_CTRL              0x0070
#define TDBS_CFAR_ALPHA             0x0074
#define TDBS_ALIAS_MARGIN           0x0078
#define TDBS_MOUNT_POS              0x0080
#define TDBS_MOUNT_YAW              0x0084
#define TDBS_CAN_MAX_AGE            0x0088
#define TDBS_EGO_GATE               0x008C
#define TDBS_DBS_TOL                0x0090
#define TDBS_DBS_XTOL               0x0094
#define TDBS_GRID_DECAY             0x0098
#define TDBS_WDOG_PASS1             0x009C
#define TDBS_VEL_SPAN               0x00A0
#define TDBS_RANGE_BIN              0x00A4
#define TDBS_ITFM_CTRL              0x00A8
#define TDBS_WDOG_ACQ               0x00AC
#define TDBS_WDOG_EGO               0x00B0
#define TDBS_WDOG_PASS2             0x00B4
#define TDBS_CAN_SPEED_TS_LO        0x0100
#define TDBS_CAN_SPEED_TS_HI        0x0104
#define TDBS_CAN_SPEED              0x0108
#define TDBS_CAN_YAW_TS_LO          0x010C
#define TDBS_CAN_YAW_TS_HI          0x0110
#define TDBS_CAN_YAW                0x0114

/* Tables: first word and number of 32-bit words */
#define TDBS_RANGE_WINDOW           0x1000
#define TDBS_RANGE_WINDOW_WORDS     512
#define TDBS_DOPPLER_WINDOW         0x1800
#define TDBS_DOPPLER_WINDOW_WORDS   256
#define TDBS_CALIBRATION            0x1C00
#define TDBS_CALIBRATION_WORDS      12

/* ----------------------------------------------------------------------------
 * Reset values
 * ---------------------------------------------------------------------------- */
#define TDBS_ID_RESET               0x54444253
#define TDBS_VERSION_RESET          0x00010000
#define TDBS_CTRL_RESET             0x00000000
#define TDBS_STATUS_RESET           0x00000000
#define TDBS_IRQ_STATUS_RESET       0x00000000
#define TDBS_IRQ_ENABLE_RESET       0x00000000
#define TDBS_RING_STATUS_RESET      0x00000000
#define TDBS_RING_BASE_LO_RESET     0x00000000
#define TDBS_RING_BASE_HI_RESET     0x00000000
#define TDBS_RING_SIZE_RESET        0x00000000
#define TDBS_FATAL_TIMEOUT_RESET    0x00100000
#define TDBS_FRAME_COUNT_RESET      0x00000000
#define TDBS_DROP_COUNT_RESET       0x00000000
#define TDBS_RING_ERROR_INFO_RESET  0x00000000
#define TDBS_NO_RING_COUNT_RESET    0x00000000
#define TDBS_FRAME_SIZE_RESET       0x31000200
#define TDBS_FFT_SCALE_RESET        0x00000000
#define TDBS_CUBE_BASE0_LO_RESET    0x00000000
#define TDBS_CUBE_BASE0_HI_RESET    0x00000000
#define TDBS_CUBE_BASE1_LO_RESET    0x00000000
#define TDBS_CUBE_BASE1_HI_RESET    0x00000000
#define TDBS_CMAP_BASE_LO_RESET     0x00000000
#define TDBS_CMAP_BASE_HI_RESET     0x00000000
#define TDBS_CHIRP_GAP_RESET        0x00010000
#define TDBS_MAX_MISSING_RESET      0x00000010
#define TDBS_DC_CTRL_RESET          0x00000000
#define TDBS_SAT_CTRL_RESET         0x00000010
#define TDBS_CFAR_CTRL_RESET        0x00000112
#define TDBS_CFAR_ALPHA_RESET       0x03000300
#define TDBS_ALIAS_MARGIN_RESET     0x00000080
#define TDBS_MOUNT_POS_RESET        0x00000000
#define TDBS_MOUNT_YAW_RESET        0x00000000
#define TDBS_CAN_MAX_AGE_RESET      0x05F5E100
#define TDBS_EGO_GATE_RESET         0x00000080
#define TDBS_DBS_TOL_RESET          0x01000080
#define TDBS_DBS_XTOL_RESET         0x00000148
#define TDBS_GRID_DECAY_RESET       0x00000040
#define TDBS_WDOG_PASS1_RESET       0x00400000
#define TDBS_VEL_SPAN_RESET         0x00207230
#define TDBS_RANGE_BIN_RESET        0x0000199A
#define TDBS_ITFM_CTRL_RESET        0x000B6021
#define TDBS_WDOG_ACQ_RESET         0x00010000
#define TDBS_WDOG_EGO_RESET         0x00020000
#define TDBS_WDOG_PASS2_RESET       0x00200000
#define TDBS_CAN_SPEED_TS_LO_RESET  0x00000000
#define TDBS_CAN_SPEED_TS_HI_RESET  0x00000000
#define TDBS_CAN_SPEED_RESET        0x00000000
#define TDBS_CAN_YAW_TS_LO_RESET    0x00000000
#define TDBS_CAN_YAW_TS_HI_RESET    0x00000000
#define TDBS_CAN_YAW_RESET          0x00000000

/* ----------------------------------------------------------------------------
 * Control and status fields (mask in place)
 * ---------------------------------------------------------------------------- */
#define TDBS_CTRL_ENABLE_SHIFT          0
#define TDBS_CTRL_ENABLE_MASK           0x00000001
#define TDBS_CTRL_COMMIT_SHIFT          1
#define TDBS_CTRL_COMMIT_MASK           0x00000002
#define TDBS_CTRL_SOFT_RESET_SHIFT      2
#define TDBS_CTRL_SOFT_RESET_MASK       0x00000004
#define TDBS_CTRL_RING_SETUP_SHIFT      3
#define TDBS_CTRL_RING_SETUP_MASK       0x00000008

#define TDBS_STATUS_FATAL_SHIFT         0
#define TDBS_STATUS_FATAL_MASK          0x00000001
#define TDBS_STATUS_RING_ERROR_SHIFT    1
#define TDBS_STATUS_RING_ERROR_MASK     0x00000002
#define TDBS_STATUS_COMMIT_PEND_SHIFT   2
#define TDBS_STATUS_COMMIT_PEND_MASK    0x00000004
#define TDBS_STATUS_SOFT_RESET_SHIFT    3
#define TDBS_STATUS_SOFT_RESET_MASK     0x00000008
#define TDBS_STATUS_TABLE_BUSY_SHIFT    4
#define TDBS_STATUS_TABLE_BUSY_MASK     0x00000010
#define TDBS_STATUS_ACQUIRING_SHIFT     5
#define TDBS_STATUS_ACQUIRING_MASK      0x00000020
#define TDBS_STATUS_PROCESSING_SHIFT    6
#define TDBS_STATUS_PROCESSING_MASK     0x00000040
#define TDBS_STATUS_HARD_RESET_SHIFT    7
#define TDBS_STATUS_HARD_RESET_MASK     0x00000080
#define TDBS_STATUS_LIVE_SHIFT          8
#define TDBS_STATUS_LIVE_MASK           0x00000700
#define TDBS_STATUS_RING_READY_SHIFT    11
#define TDBS_STATUS_RING_READY_MASK     0x00000800

#define TDBS_IRQ_FRAME_SHIFT            0
#define TDBS_IRQ_FRAME_MASK             0x00000001
#define TDBS_IRQ_DROP_SHIFT             1
#define TDBS_IRQ_DROP_MASK              0x00000002
#define TDBS_IRQ_DESC_ERROR_SHIFT       2
#define TDBS_IRQ_DESC_ERROR_MASK        0x00000004
#define TDBS_IRQ_RING_ERROR_SHIFT       3
#define TDBS_IRQ_RING_ERROR_MASK        0x00000008
#define TDBS_IRQ_FATAL_SHIFT            4
#define TDBS_IRQ_FATAL_MASK             0x00000010
#define TDBS_IRQ_TABLE_BUSY_SHIFT       5
#define TDBS_IRQ_TABLE_BUSY_MASK        0x00000020
#define TDBS_IRQ_ALL_MASK               0x0000003F

#define TDBS_RING_STATUS_HEAD_SHIFT     0
#define TDBS_RING_STATUS_HEAD_MASK      0x000000FF
#define TDBS_RING_STATUS_TAIL_SHIFT     8
#define TDBS_RING_STATUS_TAIL_MASK      0x0000FF00
#define TDBS_RING_STATUS_COUNT_SHIFT    16
#define TDBS_RING_STATUS_COUNT_MASK     0x01FF0000
#define TDBS_RING_DOORBELL_N_SHIFT      0
#define TDBS_RING_DOORBELL_N_MASK       0x000001FF
#define TDBS_RING_SIZE_MAX              256
#define TDBS_RING_BASE_ALIGN            128
#define TDBS_RING_ERROR_INFO_INDEX_SHIFT 0
#define TDBS_RING_ERROR_INFO_INDEX_MASK 0x000000FF
#define TDBS_RING_ERROR_INFO_RECORD_SHIFT 8
#define TDBS_RING_ERROR_INFO_RECORD_MASK 0x00000100
#define TDBS_FATAL_TIMEOUT_MASK         0x00FFFFFF
#define TDBS_NO_RING_COUNT_MASK         0x0000FFFF

/* ----------------------------------------------------------------------------
 * Staged fields (mask in place)
 * ---------------------------------------------------------------------------- */
#define TDBS_FRAME_SIZE_N_S_SHIFT       0
#define TDBS_FRAME_SIZE_N_S_MASK        0x000003FF
#define TDBS_FRAME_SIZE_N_L_SHIFT       16
#define TDBS_FRAME_SIZE_N_L_MASK        0x01FF0000
#define TDBS_FRAME_SIZE_N_TX_SHIFT      28
#define TDBS_FRAME_SIZE_N_TX_MASK       0x30000000
#define TDBS_FFT_SCALE_RFFT_SHIFT       0
#define TDBS_FFT_SCALE_RFFT_MASK        0x000001FF
#define TDBS_FFT_SCALE_DFFT_SHIFT       16
#define TDBS_FFT_SCALE_DFFT_MASK        0x00FF0000
#define TDBS_BASE_HI_MASK               0x000000FF
#define TDBS_BUFFER_ALIGN               256
#define TDBS_CHIRP_GAP_MASK             0x00FFFFFF
#define TDBS_CHIRP_GAP_MIN              16
#define TDBS_MAX_MISSING_MASK           0x000003FF
#define TDBS_DC_CTRL_SHIFT_SHIFT        0
#define TDBS_DC_CTRL_SHIFT_MASK         0x0000000F
#define TDBS_SAT_CTRL_THRESH_SHIFT      0
#define TDBS_SAT_CTRL_THRESH_MASK       0x000003FF
#define TDBS_SAT_CTRL_WEIGHT_SHIFT      16
#define TDBS_SAT_CTRL_WEIGHT_MASK       0xFFFF0000
#define TDBS_SAT_CTRL_WEIGHT_MAX        0x8000
#define TDBS_CFAR_CTRL_RANK_SHIFT       0
#define TDBS_CFAR_CTRL_RANK_MASK        0x0000001F
#define TDBS_CFAR_CTRL_GUARD_SHIFT      8
#define TDBS_CFAR_CTRL_GUARD_MASK       0x00000300
#define TDBS_CFAR_ALPHA_OS_SHIFT        0
#define TDBS_CFAR_ALPHA_OS_MASK         0x0000FFFF
#define TDBS_CFAR_ALPHA_CA_SHIFT        16
#define TDBS_CFAR_ALPHA_CA_MASK         0xFFFF0000
#define TDBS_ALIAS_MARGIN_MASK          0x0000FFFF
#define TDBS_MOUNT_POS_X_SHIFT          0
#define TDBS_MOUNT_POS_X_MASK           0x0000FFFF
#define TDBS_MOUNT_POS_Y_SHIFT          16
#define TDBS_MOUNT_POS_Y_MASK           0xFFFF0000
#define TDBS_MOUNT_YAW_MASK             0x0000FFFF
#define TDBS_EGO_GATE_MASK              0x0000FFFF
#define TDBS_DBS_TOL_VTOL_SHIFT         0
#define TDBS_DBS_TOL_VTOL_MASK          0x0000FFFF
#define TDBS_DBS_TOL_ATOL_SHIFT         16
#define TDBS_DBS_TOL_ATOL_MASK          0xFFFF0000
#define TDBS_DBS_XTOL_MASK              0x0000FFFF
#define TDBS_GRID_DECAY_MASK            0x0000FFFF
#define TDBS_WDOG_PASS1_MASK            0x00FFFFFF
#define TDBS_WDOG_ACQ_MASK              0x00FFFFFF
#define TDBS_WDOG_EGO_MASK              0x00FFFFFF
#define TDBS_WDOG_PASS2_MASK            0x00FFFFFF
#define TDBS_VEL_SPAN_MASK              0x00FFFFFF
#define TDBS_RANGE_BIN_MASK             0x0000FFFF
#define TDBS_ITFM_CTRL_ENABLE_SHIFT     0
#define TDBS_ITFM_CTRL_ENABLE_MASK      0x00000001
#define TDBS_ITFM_CTRL_DILATE_SHIFT     4
#define TDBS_ITFM_CTRL_DILATE_MASK      0x00000030
#define TDBS_ITFM_CTRL_FACTOR_SHIFT     8
#define TDBS_ITFM_CTRL_FACTOR_MASK      0x0000FF00
#define TDBS_ITFM_CTRL_WHOLE_SHIFT      16
#define TDBS_ITFM_CTRL_WHOLE_MASK       0x000F0000

/* ----------------------------------------------------------------------------
 * Drop reasons and record stages
 * ---------------------------------------------------------------------------- */
#define TDBS_DROP_NONE                  0
#define TDBS_DROP_BAD_CONFIG            1
#define TDBS_DROP_INPUT_OVERFLOW        2
#define TDBS_DROP_BUSY                  3
#define TDBS_DROP_NO_DESCRIPTOR         4
#define TDBS_DROP_MISSING               5
#define TDBS_DROP_AXI_ERROR             6
#define TDBS_DROP_DESC_ERROR            7
#define TDBS_DROP_WATCHDOG              8

#define TDBS_STAGE_ACQUISITION          0
#define TDBS_STAGE_PASS1                1
#define TDBS_STAGE_EGO                  2
#define TDBS_STAGE_PASS2                3

/* ----------------------------------------------------------------------------
 * Quality word bits
 * ---------------------------------------------------------------------------- */
#define TDBS_Q_CRC                      0
#define TDBS_Q_SHORT_LONG               1
#define TDBS_Q_MISSING                  2
#define TDBS_Q_DUPLICATE                3
#define TDBS_Q_SATURATION               4
#define TDBS_Q_INTERFERENCE             5
#define TDBS_Q_RFFT_SAT                 6
#define TDBS_Q_DFFT_SAT                 7
#define TDBS_Q_DET_CAPPED               8
#define TDBS_Q_LIST_CAPPED              9
#define TDBS_Q_EGO_NOT_GOOD             10
#define TDBS_Q_SPEED_RANGE              11
#define TDBS_Q_CAN_STALE                12
#define TDBS_Q_GRID_RESTART             13

/* ----------------------------------------------------------------------------
 * Descriptor and record byte offsets
 * ---------------------------------------------------------------------------- */
#define TDBS_DESC_BYTES                 128
#define TDBS_DESC_WORD0                 0
#define TDBS_DESC_OWN_MASK              0x00000001
#define TDBS_DESC_DONE_MASK             0x00000002
#define TDBS_DESC_DROPPED_MASK          0x00000004
#define TDBS_DESC_IMAGE_ADDR            8
#define TDBS_DESC_GRID_ADDR             16
#define TDBS_DESC_LIST_ADDR             24
#define TDBS_DESC_LIST_CAP              32
#define TDBS_DESC_LIST_CAP_MASK         0x0000FFFF
#define TDBS_DESC_RECORD                64

#define TDBS_REC_SEQ                    64
#define TDBS_REC_STATUS                 68
#define TDBS_REC_STATUS_REASON_SHIFT    0
#define TDBS_REC_STATUS_REASON_MASK     0x0000000F
#define TDBS_REC_STATUS_STAGE_SHIFT     4
#define TDBS_REC_STATUS_STAGE_MASK      0x00000030
#define TDBS_REC_STATUS_DROPPED_SHIFT   6
#define TDBS_REC_STATUS_DROPPED_MASK    0x00000040
#define TDBS_REC_STATUS_START_KEPT_SHIFT 7
#define TDBS_REC_STATUS_START_KEPT_MASK 0x00000080
#define TDBS_REC_STATUS_QUALITY_SHIFT   16
#define TDBS_REC_STATUS_QUALITY_MASK    0xFFFF0000
#define TDBS_REC_T_START                72
#define TDBS_REC_T_LAST                 80
#define TDBS_REC_COUNTS                 88
#define TDBS_REC_LIST_COUNT_SHIFT       0
#define TDBS_REC_LIST_COUNT_MASK        0x0000FFFF
#define TDBS_REC_DET_COUNT_SHIFT        16
#define TDBS_REC_DET_COUNT_MASK         0x07FF0000
#define TDBS_REC_EGO_SPEED              92
#define TDBS_REC_EGO_SPEED_MASK         0x00FFFFFF
#define TDBS_REC_EGO                    96
#define TDBS_REC_EGO_HEADING_SHIFT      0
#define TDBS_REC_EGO_HEADING_MASK       0x0000FFFF
#define TDBS_REC_EGO_HEALTH_SHIFT       16
#define TDBS_REC_EGO_HEALTH_MASK        0xFFFF0000
#define TDBS_REC_CHIRPS0                100
#define TDBS_REC_MISSING_SHIFT          0
#define TDBS_REC_MISSING_MASK           0x000003FF
#define TDBS_REC_CRC_SHIFT              10
#define TDBS_REC_CRC_MASK               0x000FFC00
#define TDBS_REC_SHORT_LONG_SHIFT       20
#define TDBS_REC_SHORT_LONG_MASK        0x3FF00000
#define TDBS_REC_CHIRPS1                104
#define TDBS_REC_DUPLICATE_SHIFT        0
#define TDBS_REC_DUPLICATE_MASK         0x000003FF
#define TDBS_REC_SAT_RX_SHIFT           10
#define TDBS_REC_SAT_RX_MASK            0x000FFC00
#define TDBS_REC_FFT_SAT                108
#define TDBS_REC_RFFT_SAT_SHIFT         0
#define TDBS_REC_RFFT_SAT_MASK          0x0000FFFF
#define TDBS_REC_DFFT_SAT_SHIFT         16
#define TDBS_REC_DFFT_SAT_MASK          0xFFFF0000

/* ----------------------------------------------------------------------------
 * Target-list entry byte offsets
 * ---------------------------------------------------------------------------- */
#define TDBS_LIST_ENTRY_BYTES           16
#define TDBS_LIST_RANGE                 0
#define TDBS_LIST_DOPPLER               2
#define TDBS_LIST_VR                    4
#define TDBS_LIST_AZIMUTH               6
#define TDBS_LIST_POWER                 8
#define TDBS_LIST_SINE                  10
#define TDBS_LIST_FLAGS                 12
#define TDBS_LIST_SEQ                   14
#define TDBS_LIST_FLAG_MOVER            0x01
#define TDBS_LIST_FLAG_UNCLASSIFIED     0x02
#define TDBS_LIST_FLAG_ALIAS_CONF       0x04
#define TDBS_LIST_FLAG_DBS_AZIMUTH      0x08
#define TDBS_LIST_FLAG_ALIAS_PLUS       0x10
#define TDBS_LIST_FLAG_ALIAS_MINUS      0x20

#endif /* TDBS_REGS_H */
