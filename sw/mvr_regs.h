/* Mildura-VR registers and memory layouts */

#ifndef MVR_REGS_H
#define MVR_REGS_H

#include <stdint.h>

/* Field access by NAME_SHIFT and in-place NAME_MASK */
#define MVR_GET(value, field) \
    (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define MVR_SET(field, value) \
    (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Register offsets (bytes on the APB port) */
#define MVR_REG_ID            0x000u
#define MVR_REG_BUILD         0x004u
#define MVR_REG_BUILD_DIM     0x008u
#define MVR_REG_CTRL          0x010u
#define MVR_REG_STATUS        0x014u
#define MVR_REG_RING_BASE_LO  0x020u
#define MVR_REG_RING_BASE_HI  0x024u
#define MVR_REG_RING_SIZE     0x028u
#define MVR_REG_RING_HEAD     0x02Cu
#define MVR_REG_RING_TAIL     0x030u
#define MVR_REG_REC_BASE_LO   0x034u
#define MVR_REG_REC_BASE_HI   0x038u
#define MVR_REG_WIN_BASE_LO   0x040u
#define MVR_REG_WIN_BASE_HI   0x044u
#define MVR_REG_WIN_LIMIT_LO  0x048u
#define MVR_REG_WIN_LIMIT_HI  0x04Cu
#define MVR_REG_ABORT_POLICY  0x050u
#define MVR_REG_WDOG_LIMIT    0x054u
#define MVR_REG_RSP_TIMEOUT   0x058u
#define MVR_REG_SCRUB_IVAL    0x05Cu
#define MVR_REG_IRQ_STATUS    0x060u
#define MVR_REG_IRQ_ENABLE    0x064u
#define MVR_REG_FATAL         0x068u
#define MVR_REG_JOBS_DONE     0x06Cu
#define MVR_REG_ELOG_COUNT    0x070u
#define MVR_REG_ELOG_INFO     0x074u
#define MVR_REG_ELOG_INDEX    0x078u
#define MVR_REG_ELOG_POP      0x07Cu
#define MVR_REG_ELOG_LOST     0x080u
#define MVR_REG_STOP_COUNT    0x084u

#define MVR_ID_VALUE          0x4D565201u
#define MVR_VERSION           0x0100u

/* BUILD */
#define MVR_BUILD_NPIPE_SHIFT            0
#define MVR_BUILD_NPIPE_MASK             0x000000FFu
#define MVR_BUILD_STRIP_W_SHIFT          8
#define MVR_BUILD_STRIP_W_MASK           0x0000FF00u
#define MVR_BUILD_REC_DEPTH_SHIFT        16
#define MVR_BUILD_REC_DEPTH_MASK         0x00FF0000u
#define MVR_BUILD_VOX_OUTSTANDING_SHIFT  24
#define MVR_BUILD_VOX_OUTSTANDING_MASK   0xFF000000u

/* BUILD_DIM */
#define MVR_BUILD_DIM_MAX_DIM_SHIFT      0
#define MVR_BUILD_DIM_MAX_DIM_MASK       0x0000FFFFu
#define MVR_BUILD_DIM_VERSION_SHIFT      16
#define MVR_BUILD_DIM_VERSION_MASK       0xFFFF0000u

/* CTRL */
#define MVR_CTRL_ENABLE                  0x00000001u
#define MVR_CTRL_ABORT                   0x00000002u

/* STATUS */
#define MVR_STATUS_IDLE                  0x00000001u
#define MVR_STATUS_CHECK_BUSY            0x00000002u
#define MVR_STATUS_LOAD_BUSY             0x00000004u
#define MVR_STATUS_RENDER_BUSY           0x00000008u
#define MVR_STATUS_WARP_BUSY             0x00000010u
#define MVR_STATUS_FATAL                 0x00000020u
#define MVR_STATUS_RECQ_COUNT_SHIFT      8
#define MVR_STATUS_RECQ_COUNT_MASK       0x00000F00u

/* Address registers: low words drop the alignment bits, high words hold 39:32 */
#define MVR_RING_BASE_LO_MASK            0xFFFFFF00u
#define MVR_REC_BASE_LO_MASK             0xFFFFFFE0u
#define MVR_WIN_LO_MASK                  0xFFFFFFF0u
#define MVR_ADDR_HI_MASK                 0x000000FFu

/* Ring pointers */
#define MVR_RING_SIZE_MASK               0x0000FFFFu
#define MVR_RING_INDEX_MASK              0x0000FFFFu
#define MVR_RING_SLOT_BYTES              256u

/* ABORT_POLICY */
#define MVR_POLICY_ABORT_ECC             0x00000001u
#define MVR_POLICY_ABORT_AXI             0x00000002u

/* Reset values of the timer registers */
#define MVR_WDOG_LIMIT_RESET             0x01000000u
#define MVR_RSP_TIMEOUT_RESET            0x00100000u
#define MVR_SCRUB_IVAL_RESET             0x00000400u
#define MVR_SCRUB_IVAL_MASK              0x0000FFFFu

/* Interrupt bits (IRQ_STATUS and IRQ_ENABLE) */
#define MVR_IRQ_JOB_DONE                 (1u << 0)
#define MVR_IRQ_JOB_ERROR                (1u << 1)
#define MVR_IRQ_JOB_ABORT                (1u << 2)
#define MVR_IRQ_JOB_REJECT               (1u << 3)
#define MVR_IRQ_ECC_CORR                 (1u << 4)
#define MVR_IRQ_ECC_UNCORR               (1u << 5)
#define MVR_IRQ_AXI_ERROR                (1u << 6)
#define MVR_IRQ_FATAL                    (1u << 7)
#define MVR_IRQ_ELOG_OVF                 (1u << 8)
#define MVR_IRQ_ALL                      0x000001FFu

/* FATAL sources */
#define MVR_FATAL_SOURCE_SHIFT           0
#define MVR_FATAL_SOURCE_MASK            0x0000000Fu
#define MVR_FATAL_NONE                   0u
#define MVR_FATAL_TMO_VOX0               1u
#define MVR_FATAL_TMO_VOX1               2u
#define MVR_FATAL_TMO_SHARED             3u
#define MVR_FATAL_WDOG_CHECK             4u
#define MVR_FATAL_WDOG_LOAD              5u
#define MVR_FATAL_WDOG_WARP              6u
#define MVR_FATAL_WDOG_DRAIN             7u

/* Error log */
#define MVR_ELOG_DEPTH                   16u
#define MVR_ELOG_INFO_JOB_ID_SHIFT       0
#define MVR_ELOG_INFO_JOB_ID_MASK        0x0000FFFFu
#define MVR_ELOG_INFO_ARRAY_SHIFT        16
#define MVR_ELOG_INFO_ARRAY_MASK         0x000F0000u
#define MVR_ELOG_INFO_KIND_SHIFT         20
#define MVR_ELOG_INFO_KIND_MASK          0x00300000u

#define MVR_ELOG_KIND_CORRECTED          1u
#define MVR_ELOG_KIND_UNCORRECTED        2u
#define MVR_ELOG_KIND_AXI_ERROR          3u

/* Array identifiers in the error log */
#define MVR_ARR_COLOR_LUT                0u
#define MVR_ARR_GM_LUT                   1u
#define MVR_ARR_REFL_LUT                 2u
#define MVR_ARR_ACCUM                    3u
#define MVR_ARR_SLICE                    4u
#define MVR_ARR_PLANE                    5u
#define MVR_ARR_BEAM                     6u
#define MVR_ARR_STAGING                  7u
#define MVR_ARR_ROB                      8u
#define MVR_ARR_TILE                     9u
#define MVR_ARR_RECQ                     10u
#define MVR_ARR_LUT_DMA                  11u
#define MVR_ARR_AXI_VOX0                 12u
#define MVR_ARR_AXI_VOX1                 13u
#define MVR_ARR_AXI_SHARED               14u
#define MVR_ARR_BITMAP                   15u

/* Completion status codes */
#define MVR_ST_OK                        0x00u
#define MVR_ST_ERROR                     0x01u
#define MVR_ST_ABORTED                   0x02u
#define MVR_ST_WATCHDOG                  0x03u
#define MVR_ST_INTEGRITY                 0x04u
#define MVR_ST_REJ_DIMS                  0x10u
#define MVR_ST_REJ_FORMAT                0x11u
#define MVR_ST_REJ_SS                    0x12u
#define MVR_ST_REJ_ALIGN                 0x13u
#define MVR_ST_REJ_RANGE                 0x14u
#define MVR_ST_REJ_VIEW                  0x15u
#define MVR_ST_REJ_FIT                   0x16u
#define MVR_ST_REJ_RESERVED              0x17u
#define MVR_ST_REJ_DESC_ERR              0x18u
#define MVR_ST_REJ_OVERLAP               0x19u

#define MVR_ST_IS_REJECT(status)         (((status) & 0xF0u) == 0x10u)

/* Descriptor size and word indices */
#define MVR_DESC_BYTES                   256u
#define MVR_DESC_WORDS                   64u

#define MVR_DW_CTRL                      0
#define MVR_DW_LUT                       1
#define MVR_DW_DIM_XY                    2
#define MVR_DW_DIM_Z                     3
#define MVR_DW_WINDOW                    4
#define MVR_DW_WIN_SHIFT                 5
#define MVR_DW_VOL_LO                    6
#define MVR_DW_VOL_HI                    7
#define MVR_DW_MAP_LO                    8
#define MVR_DW_MAP_HI                    9
#define MVR_DW_LUTA_LO                   10
#define MVR_DW_LUTA_HI                   11
#define MVR_DW_BP_LO                     12
#define MVR_DW_BP_HI                     13
#define MVR_DW_BP_PITCH                  14
#define MVR_DW_BP_SIZE                   15
#define MVR_DW_IMG_LO                    16
#define MVR_DW_IMG_HI                    17
#define MVR_DW_IMG_DIM                   18
#define MVR_DW_IMG_PITCH                 19
#define MVR_DW_MATRIX                    20
#define MVR_DW_LIGHT_K                   32
#define MVR_DW_LIGHT_S                   33
#define MVR_DW_SPEC_RGB                  34
#define MVR_DW_CROP_X                    36
#define MVR_DW_CROP_Y                    37
#define MVR_DW_CROP_Z                    38
#define MVR_DW_CUT_AB                    40
#define MVR_DW_CUT_C                     41
#define MVR_DW_CUT_NEAR                  42
#define MVR_DW_CUT_FAR                   43

/* Matrix entry r (0 image x, 1 image y, 2 depth), c (0 x, 1 y, 2 z, 3 translation) */
#define MVR_DW_MATRIX_RC(r, c)           (MVR_DW_MATRIX + 4 * (r) + (c))

/* Word 0 */
#define MVR_D0_JOB_ID_SHIFT              0
#define MVR_D0_JOB_ID_MASK               0x0000FFFFu
#define MVR_D0_FORMAT_SHIFT              16
#define MVR_D0_FORMAT_MASK               0x00030000u
#define MVR_D0_MODE_SHIFT                18
#define MVR_D0_MODE_MASK                 0x000C0000u
#define MVR_D0_SS_SHIFT                  20
#define MVR_D0_SS_MASK                   0x00300000u
#define MVR_D0_RELOAD_SHIFT              22
#define MVR_D0_RELOAD_MASK               0x00400000u
#define MVR_D0_SKIP_EN_SHIFT             23
#define MVR_D0_SKIP_EN_MASK              0x00800000u
#define MVR_D0_TERM_SKIP_SHIFT           24
#define MVR_D0_TERM_SKIP_MASK            0x01000000u
#define MVR_D0_CROP_SHIFT                25
#define MVR_D0_CROP_MASK                 0x06000000u
#define MVR_D0_CUT_SHIFT                 27
#define MVR_D0_CUT_MASK                  0x18000000u
#define MVR_D0_SUPER_SHIFT               29
#define MVR_D0_SUPER_MASK                0x20000000u
#define MVR_D0_RESERVED_MASK             0xC0000000u

#define MVR_FMT_U8                       0u
#define MVR_FMT_U12                      1u
#define MVR_FMT_U16                      2u

#define MVR_MODE_COMPOSITE               0u
#define MVR_MODE_MIP                     1u
#define MVR_MODE_MINIP                   2u

#define MVR_CROP_OFF                     0u
#define MVR_CROP_INSIDE                  1u
#define MVR_CROP_OUTSIDE                 2u

#define MVR_CUT_OFF                      0u
#define MVR_CUT_BETWEEN                  1u
#define MVR_CUT_OUTSIDE                  2u

/* Word 1 */
#define MVR_D1_LUT_SET_SHIFT             0
#define MVR_D1_LUT_SET_MASK              0x000000FFu
#define MVR_D1_THRESHOLD_SHIFT           8
#define MVR_D1_THRESHOLD_MASK            0x000FFF00u
#define MVR_D1_GM_SHIFT_SHIFT            20
#define MVR_D1_GM_SHIFT_MASK             0x00F00000u
#define MVR_D1_RESERVED_MASK             0xFF000000u

/* Words 2 and 3 */
#define MVR_D2_NX_SHIFT                  0
#define MVR_D2_NX_MASK                   0x00000FFFu
#define MVR_D2_NY_SHIFT                  16
#define MVR_D2_NY_MASK                   0x0FFF0000u
#define MVR_D3_NZ_SHIFT                  0
#define MVR_D3_NZ_MASK                   0x00000FFFu

/* Words 4 and 5 */
#define MVR_D4_WIN_LO_SHIFT              0
#define MVR_D4_WIN_LO_MASK               0x0000FFFFu
#define MVR_D4_WIN_SCALE_SHIFT           16
#define MVR_D4_WIN_SCALE_MASK            0xFFFF0000u
#define MVR_D5_WIN_SHIFT_SHIFT           0
#define MVR_D5_WIN_SHIFT_MASK            0x0000001Fu

/* Address high words hold bits 39:32 */
#define MVR_D_ADDR_HI_MASK               0x000000FFu

/* Word 18 */
#define MVR_D18_WIDTH_SHIFT              0
#define MVR_D18_WIDTH_MASK               0x0000FFFFu
#define MVR_D18_HEIGHT_SHIFT             16
#define MVR_D18_HEIGHT_MASK              0xFFFF0000u

/* Lighting words 32 to 34 */
#define MVR_D32_KE_SHIFT                 0
#define MVR_D32_KE_MASK                  0x00000FFFu
#define MVR_D32_KD_SHIFT                 16
#define MVR_D32_KD_MASK                  0x0FFF0000u
#define MVR_D33_KS_SHIFT                 0
#define MVR_D33_KS_MASK                  0x00000FFFu
#define MVR_D34_SPEC_R_SHIFT             0
#define MVR_D34_SPEC_R_MASK              0x000000FFu
#define MVR_D34_SPEC_G_SHIFT             8
#define MVR_D34_SPEC_G_MASK              0x0000FF00u
#define MVR_D34_SPEC_B_SHIFT             16
#define MVR_D34_SPEC_B_MASK              0x00FF0000u

/* Crop words 36 to 38 (signed Q12.4) and cut words 40, 41 (signed Q1.14) */
#define MVR_D_CROP_LO_SHIFT              0
#define MVR_D_CROP_LO_MASK               0x0000FFFFu
#define MVR_D_CROP_HI_SHIFT              16
#define MVR_D_CROP_HI_MASK               0xFFFF0000u
#define MVR_D40_CUT_A_SHIFT              0
#define MVR_D40_CUT_A_MASK               0x0000FFFFu
#define MVR_D40_CUT_B_SHIFT              16
#define MVR_D40_CUT_B_MASK               0xFFFF0000u
#define MVR_D41_CUT_C_SHIFT              0
#define MVR_D41_CUT_C_MASK               0x0000FFFFu

/* Limits and alignment */
#define MVR_SUPER_DIM_MAX                2048u
#define MVR_MATRIX_ABS_LIMIT             128
#define MVR_ALIGN_VOL_U8                 64u
#define MVR_ALIGN_VOL_WIDE               128u
#define MVR_ALIGN_BUFFER                 16u

/* LUT image */
#define MVR_COLOR_LUT_ENTRIES            4096u
#define MVR_GM_LUT_ENTRIES               256u
#define MVR_CUBE_FACE_N                  17u
#define MVR_REFL_LUT_ENTRIES             (6u * MVR_CUBE_FACE_N * MVR_CUBE_FACE_N)
#define MVR_LUT_COLOR_OFFSET             0u
#define MVR_LUT_GM_OFFSET                (MVR_COLOR_LUT_ENTRIES * 8u)
#define MVR_LUT_REFL_OFFSET              (MVR_LUT_GM_OFFSET + MVR_GM_LUT_ENTRIES * 8u)
#define MVR_LUT_IMAGE_BYTES              (MVR_LUT_REFL_OFFSET + 7168u)
#define MVR_REFL_INDEX(face, i, j) \
    ((face) * MVR_CUBE_FACE_N * MVR_CUBE_FACE_N + (i) * MVR_CUBE_FACE_N + (j))

/* Colour and GM entries are 64-bit words with the fields in bits 35:0 */
#define MVR_COLOR_ENTRY(r, g, b, alpha)                                 \
    ((uint64_t)((r) & 0xFFu) | ((uint64_t)((g) & 0xFFu) << 8) |         \
     ((uint64_t)((b) & 0xFFu) << 16) | ((uint64_t)((alpha) & 0xFFFu) << 24))
#define MVR_GM_ENTRY(gd, gs, ga)                                        \
    ((uint64_t)((gd) & 0xFFFu) | ((uint64_t)((gs) & 0xFFFu) << 12) |    \
     ((uint64_t)((ga) & 0xFFFu) << 24))
#define MVR_REFL_ENTRY(id, is) \
    ((uint32_t)((id) & 0xFFFu) | ((uint32_t)((is) & 0xFFFu) << 16))

/* Volume bricks */
#define MVR_BRICK_EDGE                   4u
#define MVR_BRICK_VOXELS                 64u
#define MVR_BRICK_SLOT(bx, by, bz) \
    (((bx) & ~7u) | (((bx) + (by) + (bz)) & 7u))
#define MVR_BRICK_PORT(slot)             ((slot) & 1u)

/* Base-plane pixel: R, G, B, A as unsigned 12.4 */
#define MVR_BP_PIXEL_BYTES               8u
#define MVR_ACC_ONE                      0xFFF0u
#define MVR_IMG_PIXEL_BYTES              4u

/* Completion record (32 bytes, little-endian) */
#define MVR_REC_BYTES                    32u

typedef struct {
    uint32_t id_status;     /* job_id 15:0, status 23:16, flags 31:24 */
    uint32_t corrected;
    uint32_t uncorrected;
    uint32_t crc;
    uint32_t cycles_lo;
    uint32_t cycles_hi;
    uint32_t bp_size;       /* bp_width 15:0, bp_height 31:16 */
    uint32_t reserved;
} mvr_record_t;

/* Fail the build if the record is not exactly 32 bytes */
typedef char mvr_record_size_check[(sizeof(mvr_record_t) == MVR_REC_BYTES) ? 1 : -1];

#define MVR_REC_JOB_ID_SHIFT             0
#define MVR_REC_JOB_ID_MASK              0x0000FFFFu
#define MVR_REC_STATUS_SHIFT             16
#define MVR_REC_STATUS_MASK              0x00FF0000u
#define MVR_REC_FLAGS_SHIFT              24
#define MVR_REC_FLAGS_MASK               0xFF000000u
#define MVR_REC_BP_WIDTH_SHIFT           0
#define MVR_REC_BP_WIDTH_MASK            0x0000FFFFu
#define MVR_REC_BP_HEIGHT_SHIFT          16
#define MVR_REC_BP_HEIGHT_MASK           0xFFFF0000u

#define MVR_REC_FLAG_LUT_LOADED          0x01u
#define MVR_REC_FLAG_POISON_USED         0x02u

#define MVR_REC_JOB_ID(rec)    MVR_GET((rec)->id_status, MVR_REC_JOB_ID)
#define MVR_REC_STATUS(rec)    MVR_GET((rec)->id_status, MVR_REC_STATUS)
#define MVR_REC_FLAGS(rec)     MVR_GET((rec)->id_status, MVR_REC_FLAGS)
#define MVR_REC_BP_WIDTH(rec)  MVR_GET((rec)->bp_size, MVR_REC_BP_WIDTH)
#define MVR_REC_BP_HEIGHT(rec) MVR_GET((rec)->bp_size, MVR_REC_BP_HEIGHT)
#define MVR_REC_CYCLES(rec) \
    (((uint64_t)(rec)->cycles_hi << 32) | (uint64_t)(rec)->cycles_lo)

#endif /* MVR_REGS_H */
