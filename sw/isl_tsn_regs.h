/* =============================================================================
 * isl_tsn_regs.h : Islander-TSN registers, records and completions
 * ============================================================================= */

#ifndef ISL_TSN_REGS_H
#define ISL_TSN_REGS_H

#include <stdint.h>

/* Offsets are octets from the base of the AXI4-Lite register space. */

/* -----------------------------------------------------------------------------
 * Windows
 * ----------------------------------------------------------------------------- */
#define ISL_WIN_GLOBAL                  0x00000u
#define ISL_WIN_TIME                    0x01000u
#define ISL_WIN_DMA                     0x02000u
#define ISL_SPACE_SIZE                  0x100000u

/* AXI responses */
#define ISL_RESP_OKAY                   0x0u
#define ISL_RESP_SLVERR                 0x2u

/* =============================================================================
 * Global registers
 * ============================================================================= */
#define ISL_ID                          0x00000u
#define ISL_VERSION                     0x00004u
#define ISL_STATUS                      0x00008u
#define ISL_FIFO_OVERFLOW               0x0000Cu
#define ISL_CAPTURE_CTRL                0x00010u
#define ISL_CLOSE_TIMEOUT               0x00014u
#define ISL_ROLE_STATUS                 0x00018u
#define ISL_IRQ_STATUS                  0x00020u
#define ISL_IRQ_ENABLE                  0x00024u
#define ISL_APPLY_CMD                   0x00040u
#define ISL_APPLY_STATUS                0x00044u
#define ISL_APPLY_NS                    0x00048u
#define ISL_APPLY_SEC_LO                0x0004Cu
#define ISL_APPLY_SEC_HI                0x00050u
#define ISL_APPLY_KEY_LO                0x00058u
#define ISL_APPLY_KEY_HI                0x0005Cu

/* Reset values */
#define ISL_ID_VALUE                    0x49534C54u
#define ISL_VERSION_RESET               0x00010000u
#define ISL_FIFO_OVERFLOW_RESET         0x00000000u
#define ISL_CAPTURE_CTRL_RESET          0x00000000u
#define ISL_CLOSE_TIMEOUT_RESET         0x0005F5E1u
#define ISL_IRQ_STATUS_RESET            0x00000000u
#define ISL_IRQ_ENABLE_RESET            0x00000000u
#define ISL_APPLY_STATUS_RESET          0x00000000u

/* VERSION */
#define ISL_VERSION_MINOR_SHIFT         0u
#define ISL_VERSION_MINOR_MASK          0x0000FFFFu
#define ISL_VERSION_MAJOR_SHIFT         16u
#define ISL_VERSION_MAJOR_MASK          0xFFFF0000u

/* STATUS, bit p or 4 + p for port p */
#define ISL_STATUS_PORT_UP_SHIFT        0u
#define ISL_STATUS_PORT_UP_MASK         0x0000000Fu
#define ISL_STATUS_PORT_LOCKED_SHIFT    4u
#define ISL_STATUS_PORT_LOCKED_MASK     0x000000F0u

/* FIFO_OVERFLOW, W1C, bit p for port p */
#define ISL_FIFO_OVERFLOW_MASK          0x0000000Fu

/* CAPTURE_CTRL */
#define ISL_CAPTURE_CTRL_EN             0x00000001u
#define ISL_CAPTURE_CTRL_MODE_SHIFT     4u
#define ISL_CAPTURE_CTRL_MODE_MASK      0x00000030u
#define ISL_CAPTURE_MODE_CONTINUOUS     0u
#define ISL_CAPTURE_MODE_TRIGGERED      1u
#define ISL_CAPTURE_MODE_FILTERED       2u

/* IRQ_STATUS and IRQ_ENABLE */
#define ISL_IRQ_TIME                    0x00000001u
#define ISL_IRQ_DMA                     0x00000002u
#define ISL_IRQ_OVERFLOW                0x00000004u
#define ISL_IRQ_APPLY_DONE              0x00000008u
#define ISL_IRQ_ALL                     0x0000000Fu

/* APPLY_CMD */
#define ISL_APPLY_CMD_GO                0x00000001u
#define ISL_APPLY_CMD_AT_TIME           0x00000002u

/* APPLY_STATUS */
#define ISL_APPLY_STATUS_BUSY           0x00000001u
#define ISL_APPLY_STATUS_PENDING        0x00000002u
#define ISL_APPLY_STATUS_REFUSED        0x00000004u

/* APPLY_SEC_HI */
#define ISL_APPLY_SEC_HI_MASK           0x0000FFFFu

/* Settling time after an activation, ns */
#define ISL_APPLY_SETTLE_NS             262144u

/* =============================================================================
 * Port registers, shadow and applied view
 * ============================================================================= */
#define ISL_PORTS                       4u
#define ISL_PORT_BASE(p)                (0x00100u + 0x40u * (uint32_t)(p))
#define ISL_PORT_APPLIED_BASE(p)        (0x00900u + 0x40u * (uint32_t)(p))
#define ISL_PORT_APPLIED_DELTA          0x00800u

/* Offsets inside a port group */
#define ISL_PORT_CTRL_OFF               0x00u
#define ISL_PORT_MAX_LEN_OFF            0x04u
#define ISL_PORT_LATCOMP_OFF            0x08u
#define ISL_PORT_SNAP_LEN_OFF           0x0Cu
#define ISL_PORT_FILTER_MASK_OFF        0x10u
#define ISL_PORT_FILTER_CMP_OFF         0x14u
#define ISL_PORT_CODE_OFF(k)            (0x20u + 4u * (uint32_t)(k))

#define ISL_PORT_CTRL(p)                (ISL_PORT_BASE(p) + ISL_PORT_CTRL_OFF)
#define ISL_PORT_MAX_LEN(p)             (ISL_PORT_BASE(p) + ISL_PORT_MAX_LEN_OFF)
#define ISL_PORT_LATCOMP(p)             (ISL_PORT_BASE(p) + ISL_PORT_LATCOMP_OFF)
#define ISL_PORT_SNAP_LEN(p)            (ISL_PORT_BASE(p) + ISL_PORT_SNAP_LEN_OFF)
#define ISL_PORT_FILTER_MASK(p)         (ISL_PORT_BASE(p) + ISL_PORT_FILTER_MASK_OFF)
#define ISL_PORT_FILTER_CMP(p)          (ISL_PORT_BASE(p) + ISL_PORT_FILTER_CMP_OFF)
#define ISL_PORT_CODE(p, k)             (ISL_PORT_BASE(p) + ISL_PORT_CODE_OFF(k))

/* Reset values */
#define ISL_PORT_CTRL_RESET             0x00000000u
#define ISL_PORT_MAX_LEN_RESET          0x00002400u
#define ISL_PORT_LATCOMP_RESET          0x00000000u
#define ISL_PORT_SNAP_LEN_RESET         0x00000080u
#define ISL_PORT_FILTER_MASK_RESET      0x00000000u
#define ISL_PORT_FILTER_CMP_RESET       0x00000000u
#define ISL_PORT_CODE0_RESET            0x7F4CE6D5u
#define ISL_PORT_CODE1_RESET            0x9E5261B3u
#define ISL_PORT_CODE2_RESET            0xE619072Au
#define ISL_PORT_CODE3_RESET            0x00B37F4Cu

/* PORT_CTRL */
#define ISL_PORT_CTRL_ENABLE            0x00000001u
#define ISL_PORT_CTRL_PREEMPT           0x00000002u
#define ISL_PORT_CTRL_FILTER_EN         0x00000004u
#define ISL_PORT_CTRL_ROLE_SHIFT        4u
#define ISL_PORT_CTRL_ROLE_MASK         0x00000030u
#define ISL_PORT_CTRL_PAIR              0x00000040u
#define ISL_ROLE_INDEPENDENT            0u
#define ISL_ROLE_INGRESS                1u
#define ISL_ROLE_EGRESS                 2u

/* ROLE_STATUS, bit n for tap pair n */
#define ISL_ROLE_PAIR_VALID(n)          (0x1u << (uint32_t)(n))
#define ISL_ROLE_PAIR_CONFLICT(n)       (0x4u << (uint32_t)(n))

/* MAX_LEN and SNAP_LEN */
#define ISL_PORT_LEN_MASK               0x00003FFFu

/* LATCOMP, unsigned 16.16 ns */
#define ISL_PORT_LATCOMP_FRAC_BITS      16u

/* FILTER_MASK, one error class a bit */
#define ISL_FILT_CHK_BAD                0x01u
#define ISL_FILT_CODE_ERR               0x02u
#define ISL_FILT_GIANT                  0x04u
#define ISL_FILT_RUNT                   0x08u
#define ISL_FILT_FRAG_BREAK             0x10u
#define ISL_FILT_BAD_PRE                0x20u
#define ISL_FILT_TRUNC                  0x40u
#define ISL_FILT_BAD_SMD                0x80u

/* Code table entries, entry 4k+i in bits [8i+7:8i] of CODE_k */
#define ISL_CT_SMD_E                    0u
#define ISL_CT_SMD_S(n)                 (1u + (uint32_t)(n))
#define ISL_CT_SMD_C(n)                 (5u + (uint32_t)(n))
#define ISL_CT_SMD_V                    9u
#define ISL_CT_SMD_R                    10u
#define ISL_CT_FRAG(n)                  (11u + (uint32_t)(n))
#define ISL_CT_ENTRIES                  16u

/* =============================================================================
 * Counters, read only
 * ============================================================================= */
#define ISL_BLD_CNT(p, k)               (0x00400u + 0x20u * (uint32_t)(p) + 4u * (uint32_t)(k))
#define ISL_BLD_CNT_RECORDS             0u
#define ISL_BLD_CNT_DROPS               1u
#define ISL_BLD_CNT_DROP_OCTETS         2u
#define ISL_BLD_CNT_FILTERED            3u
#define ISL_BLD_CNT_TRUNCATED           4u
#define ISL_MERGE_LATE                  0x00480u
#define ISL_PK_RECORDS                  0x004C0u
#define ISL_PK_DROPS                    0x004C4u
#define ISL_PK_DROP_OCTETS              0x004C8u
#define ISL_PK_MARKERS                  0x004CCu

/* =============================================================================
 * Time base registers
 * ============================================================================= */
#define ISL_TB_CTRL                     0x01000u
#define ISL_TB_STATUS                   0x01004u
#define ISL_TB_COMMAND                  0x01008u
#define ISL_TB_TIME_NS                  0x01010u
#define ISL_TB_TIME_SEC_LO              0x01014u
#define ISL_TB_TIME_SEC_HI              0x01018u
#define ISL_TB_TIME_FRAC                0x0101Cu
#define ISL_TB_TIME_MONO_LO             0x01020u
#define ISL_TB_TIME_MONO_HI             0x01024u
#define ISL_TB_TIME_EPOCH               0x01028u
#define ISL_TB_SET_NS                   0x01030u
#define ISL_TB_SET_SEC_LO               0x01034u
#define ISL_TB_SET_SEC_HI               0x01038u
#define ISL_TB_INC_FRAC                 0x01040u
#define ISL_TB_INC_NS                   0x01044u
#define ISL_TB_STEP_NS                  0x01050u
#define ISL_TB_STEP_SEC_LO              0x01054u
#define ISL_TB_STEP_SEC_HI              0x01058u
#define ISL_TB_STEP_OFFSET_LO           0x0105Cu
#define ISL_TB_STEP_OFFSET_HI           0x01060u
#define ISL_TB_SLEW_DELTA               0x01070u
#define ISL_TB_SLEW_CYCLES              0x01074u
#define ISL_TB_SLEW_REMAIN              0x01078u
#define ISL_TB_PPS_OFFSET               0x01080u
#define ISL_TB_PPS_WIDTH                0x01084u
#define ISL_TB_PPS_IN_NS                0x01090u
#define ISL_TB_PPS_IN_SEC_LO            0x01094u
#define ISL_TB_PPS_IN_SEC_HI            0x01098u
#define ISL_TB_PPS_IN_COUNT             0x0109Cu
#define ISL_TB_OFFSET_LO                0x010A0u
#define ISL_TB_OFFSET_HI                0x010A4u
#define ISL_TB_SRV_STATUS(p)            (0x01100u + 0x10u * (uint32_t)(p))
#define ISL_TB_SRV_PHASE(p)             (0x01104u + 0x10u * (uint32_t)(p))
#define ISL_TB_SRV_RATE(p)              (0x01108u + 0x10u * (uint32_t)(p))
#define ISL_TB_SRV_ERROR(p)             (0x0110Cu + 0x10u * (uint32_t)(p))

/* Reset values, registers not listed reset to 0 */
#define ISL_TB_INC_FRAC_RESET           0x8F5C28F6u
#define ISL_TB_INC_NS_RESET             0x00000002u
#define ISL_TB_PPS_WIDTH_RESET          0x05F5E100u

/* Field masks */
#define ISL_TB_NS_MASK                  0x3FFFFFFFu
#define ISL_TB_SEC_HI_MASK              0x0000FFFFu
#define ISL_TB_TIME_FRAC_MASK           0x0000FFFFu
#define ISL_TB_TIME_EPOCH_MASK          0x0000000Fu
#define ISL_TB_INC_NS_MASK              0x000000FFu
#define ISL_TB_PPS_IN_COUNT_MASK        0x0000FFFFu

/* CTRL */
#define ISL_TB_CTRL_PPS_OUT_EN          0x00000001u
#define ISL_TB_CTRL_PPS_IN_EN           0x00000002u
#define ISL_TB_CTRL_PPS_IN_IRQ_EN       0x00000004u

/* STATUS */
#define ISL_TB_STATUS_STEP_BUSY         0x00000001u
#define ISL_TB_STATUS_REFUSED           0x00000002u
#define ISL_TB_STATUS_PPS_IN            0x00000004u
#define ISL_TB_STATUS_SLEW_ACTIVE       0x00000008u
#define ISL_TB_STATUS_PPS_SYNC          0x00000010u
#define ISL_TB_STATUS_EPOCH_SHIFT       8u
#define ISL_TB_STATUS_EPOCH_MASK        0x00000F00u
#define ISL_TB_STATUS_LOCKED_SHIFT      16u
#define ISL_TB_STATUS_LOCKED_MASK       0x000F0000u

/* COMMAND */
#define ISL_TB_COMMAND_SET              0x00000001u
#define ISL_TB_COMMAND_STEP             0x00000002u
#define ISL_TB_COMMAND_SLEW             0x00000004u
#define ISL_TB_COMMAND_SLEW_STOP        0x00000008u

/* SRV_STATUS */
#define ISL_TB_SRV_LOCKED               0x00000001u
#define ISL_TB_SRV_ACQUIRED             0x00000002u
#define ISL_TB_SRV_RATE_VALID           0x00000004u
#define ISL_TB_SRV_FLIPS_SHIFT          8u
#define ISL_TB_SRV_FLIPS_MASK           0x0000FF00u

/* =============================================================================
 * DMA registers
 * ============================================================================= */
#define ISL_DMA_CTRL                    0x02000u
#define ISL_DMA_STATUS                  0x02004u
#define ISL_DMA_BUF_SIZE                0x02008u
#define ISL_DMA_DESC_INDEX              0x02010u
#define ISL_DMA_DESC_ADDR_LO            0x02014u
#define ISL_DMA_DESC_ADDR_HI            0x02018u
#define ISL_DMA_DESC_CMD                0x0201Cu
#define ISL_DMA_DESC_PROD               0x02020u
#define ISL_DMA_DESC_CONS               0x02024u
#define ISL_DMA_CMPL_BASE_LO            0x02030u
#define ISL_DMA_CMPL_BASE_HI            0x02034u
#define ISL_DMA_CMPL_SIZE               0x02038u
#define ISL_DMA_CMPL_PROD               0x0203Cu
#define ISL_DMA_CMPL_CONS               0x02040u
#define ISL_DMA_IRQ_STATUS              0x02050u
#define ISL_DMA_IRQ_ENABLE              0x02054u
#define ISL_DMA_IRQ_COUNT               0x02058u
#define ISL_DMA_IRQ_TIMER               0x0205Cu

/* Reset values, registers not listed reset to 0 */
#define ISL_DMA_STATUS_RESET            0x00000020u
#define ISL_DMA_BUF_SIZE_RESET          0x00000001u
#define ISL_DMA_CMPL_SIZE_RESET         0x00000100u
#define ISL_DMA_IRQ_COUNT_RESET         0x00000001u

/* Field masks */
#define ISL_DMA_BUF_SIZE_MASK           0x000001FFu
#define ISL_DMA_BUF_UNIT                4096u
#define ISL_DMA_DESC_INDEX_MASK         0x000000FFu
#define ISL_DMA_DESC_ADDR_LO_MASK       0xFFFFF000u
#define ISL_DMA_DESC_PROD_MASK          0x000001FFu
#define ISL_DMA_DESC_CONS_MASK          0x000001FFu
#define ISL_DMA_DESC_ENTRIES            256u
#define ISL_DMA_CMPL_BASE_LO_MASK       0xFFFFFFC0u
#define ISL_DMA_CMPL_SIZE_MASK          0x0000FFFFu
#define ISL_DMA_CMPL_COUNT_MASK         0x0001FFFFu
#define ISL_DMA_IRQ_COUNT_MASK          0x0000FFFFu
#define ISL_DMA_IRQ_TIMER_MASK          0x7FFFFFFFu

/* CTRL */
#define ISL_DMA_CTRL_RUN                0x00000001u
#define ISL_DMA_CTRL_OVERWRITE          0x00000002u
#define ISL_DMA_CTRL_RESTART            0x00000100u
#define ISL_DMA_CTRL_CLEAR              0x00000200u

/* STATUS */
#define ISL_DMA_STATUS_RUNNING          0x00000001u
#define ISL_DMA_STATUS_ERROR            0x00000002u
#define ISL_DMA_STATUS_ERROR_RESP_SHIFT 2u
#define ISL_DMA_STATUS_ERROR_RESP_MASK  0x0000000Cu
#define ISL_DMA_STATUS_ERROR_CMPL       0x00000010u
#define ISL_DMA_STATUS_IDLE             0x00000020u
#define ISL_DMA_STATUS_HALTED           0x00000040u

/* DESC_CMD */
#define ISL_DMA_DESC_CMD_WRITE          0x00000001u
#define ISL_DMA_DESC_CMD_READ           0x00000002u
#define ISL_DMA_DESC_CMD_BUSY           0x80000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define ISL_DMA_IRQ_CMPL                0x00000001u
#define ISL_DMA_IRQ_ERROR               0x00000002u

/* =============================================================================
 * Capture records
 * ============================================================================= */
#define ISL_REC_HDR_OCTETS              32u
#define ISL_REC_ALIGN                   8u

/* Word 0 */
#define ISL_REC_LEN_SHIFT               0u
#define ISL_REC_LEN_MASK                0x000000000000FFFFull
#define ISL_REC_TYPE_SHIFT              16u
#define ISL_REC_TYPE_MASK               0x00000000000F0000ull
#define ISL_REC_PORT_SHIFT              20u
#define ISL_REC_PORT_MASK               0x0000000000300000ull
#define ISL_REC_EPOCH_SHIFT             22u
#define ISL_REC_EPOCH_MASK              0x0000000003C00000ull
#define ISL_REC_LATE                    0x0000000004000000ull
#define ISL_REC_UNLOCKED                0x0000000008000000ull
#define ISL_REC_SOURCE_SHIFT            28u
#define ISL_REC_SOURCE_MASK             0x00000000F0000000ull
#define ISL_REC_LEFT_EXP_SHIFT          28u
#define ISL_REC_LEFT_EXP_MASK           0x00000000F0000000ull
#define ISL_REC_CAPLEN_SHIFT            32u
#define ISL_REC_CAPLEN_MASK             0x00003FFF00000000ull
#define ISL_REC_LEFT_MAN_SHIFT          46u
#define ISL_REC_LEFT_MAN_MASK           0x0000C00000000000ull
#define ISL_REC_FRAC_SHIFT              48u
#define ISL_REC_FRAC_MASK               0xFFFF000000000000ull

/* Time left of a frame record: saturating value of the top code, ns */
#define ISL_REC_LEFT_UNIT_NS            8u
#define ISL_REC_LEFT_SAT_NS             917504u

/* Record types */
#define ISL_REC_FRAME                   0u
#define ISL_REC_LINE                    1u
#define ISL_REC_DROP                    2u
#define ISL_REC_STEP                    3u
#define ISL_REC_TRIGGER                 4u
#define ISL_REC_STOPPED                 5u
#define ISL_REC_PAD                     15u

/* Drop sources */
#define ISL_DROP_RECBUF                 0u
#define ISL_DROP_STAGING                1u
#define ISL_DROP_DMA_ERROR              2u
#define ISL_DROP_STOPPED                3u

/* Word 2 of a frame record */
#define ISL_FRM_WIRELEN_SHIFT           0u
#define ISL_FRM_WIRELEN_MASK            0x0000000000003FFFull
#define ISL_FRM_CHECK_SHIFT             14u
#define ISL_FRM_CHECK_MASK              0x000000000000C000ull
#define ISL_FRM_KIND_SHIFT              16u
#define ISL_FRM_KIND_MASK               0x0000000000070000ull
#define ISL_FRM_FRAME_SHIFT             19u
#define ISL_FRM_FRAME_MASK              0x0000000000180000ull
#define ISL_FRM_FRAG_SHIFT              21u
#define ISL_FRM_FRAG_MASK               0x0000000000600000ull
#define ISL_FRM_CODE_ERR                0x0000000000800000ull
#define ISL_FRM_GIANT                   0x0000000001000000ull
#define ISL_FRM_RUNT                    0x0000000002000000ull
#define ISL_FRM_FRAG_BREAK              0x0000000004000000ull
#define ISL_FRM_BAD_PRE                 0x0000000008000000ull
#define ISL_FRM_TRUNC                   0x0000000010000000ull
#define ISL_FRM_SEQ_SHIFT               32u
#define ISL_FRM_SEQ_MASK                0xFFFFFFFF00000000ull

/* CHECK values */
#define ISL_CHK_BAD                     0u
#define ISL_CHK_FCS                     1u
#define ISL_CHK_MCRC                    2u
#define ISL_CHK_NONE                    3u

/* KIND values */
#define ISL_KIND_EXPRESS                0u
#define ISL_KIND_START                  1u
#define ISL_KIND_CONT                   2u
#define ISL_KIND_VERIFY                 3u
#define ISL_KIND_RESPOND                4u
#define ISL_KIND_BAD_SMD                5u

/* Word 2 of a line-event record */
#define ISL_LINE_KIND_SHIFT             0u
#define ISL_LINE_KIND_MASK              0x0000000000000003ull
#define ISL_LINE_OS_DATA_SHIFT          8u
#define ISL_LINE_OS_DATA_MASK           0x00000000FFFFFF00ull
#define ISL_LINE_ERROR                  0u
#define ISL_LINE_LOCAL_FAULT            1u
#define ISL_LINE_REMOTE_FAULT           2u
#define ISL_LINE_OTHER_OS               3u

/* Drop markers, words 2 and 3 */
#define ISL_DROP_RECORDS_SHIFT          0u
#define ISL_DROP_RECORDS_MASK           0x00000000FFFFFFFFull
#define ISL_DROP_OCTETS_SHIFT           32u
#define ISL_DROP_OCTETS_MASK            0xFFFFFFFF00000000ull
#define ISL_DROP_FIRST_SEQ_SHIFT        0u
#define ISL_DROP_FIRST_SEQ_MASK         0x00000000FFFFFFFFull
#define ISL_DROP_SPAN_NS_SHIFT          32u
#define ISL_DROP_SPAN_NS_MASK           0xFFFFFFFF00000000ull

/* TRIGGER record, word 3: word 2 is the fire time in the event epoch */
#define ISL_TRIG_FIRE_LATE              0x0000000000000001ull
#define ISL_TRIG_STOP                   0x0000000000000002ull
#define ISL_TRIG_EVENT_EPOCH_SHIFT      4u
#define ISL_TRIG_EVENT_EPOCH_MASK       0x00000000000000F0ull
#define ISL_TRIG_FRAC_SHIFT             16u
#define ISL_TRIG_FRAC_MASK              0x00000000FFFF0000ull
#define ISL_TRIG_DELAY_SHIFT            32u
#define ISL_TRIG_DELAY_MASK             0xFFFFFFFF00000000ull

/* STOPPED record, word 2: word 3 is the stopping event's time in its epoch */
#define ISL_STOP_POST_COUNT_SHIFT       0u
#define ISL_STOP_POST_COUNT_MASK        0x00000000FFFFFFFFull
#define ISL_STOP_EVENT_EPOCH_SHIFT      32u
#define ISL_STOP_EVENT_EPOCH_MASK       0x0000000F00000000ull

/* -----------------------------------------------------------------------------
 * Completion entries, 32 octets, offsets in octets
 * ----------------------------------------------------------------------------- */
#define ISL_CMPL_OCTETS                 32u
#define ISL_CMPL_OCTETS_OFF             0u
#define ISL_CMPL_OCTETS_MASK            0x001FFFFFu
#define ISL_CMPL_RECORDS_OFF            4u
#define ISL_CMPL_FIRST_OFF              8u
#define ISL_CMPL_LAST_OFF               16u
#define ISL_CMPL_FLAGS_OFF              24u
#define ISL_CMPL_DESC_MASK              0x000000FFu
#define ISL_CMPL_ERROR                  0x00000100u
#define ISL_CMPL_TIMER                  0x00000200u
#define ISL_CMPL_CLOSE_SHIFT            10u
#define ISL_CMPL_CLOSE_MASK             0x00001C00u
#define ISL_CMPL_PHASE                  0x80000000u

/* =============================================================================
 * Helpers
 * ============================================================================= */
static inline uint32_t isl_get32(uint32_t word, uint32_t mask, unsigned shift)
{
    return (word & mask) >> shift;
}

static inline uint32_t isl_put32(uint32_t word, uint32_t mask, unsigned shift, uint32_t value)
{
    return (word & ~mask) | ((value << shift) & mask);
}

static inline uint64_t isl_get64(uint64_t word, uint64_t mask, unsigned shift)
{
    return (word & mask) >> shift;
}

/* Code table entry n taken from the word CODE_k that holds it */
static inline uint8_t isl_code_entry(uint32_t code_word, unsigned entry)
{
    return (uint8_t)(code_word >> (8u * (entry & 3u)));
}

static inline uint32_t isl_code_put(uint32_t code_word, unsigned entry, uint8_t value)
{
    unsigned shift = 8u * (entry & 3u);
    return (code_word & ~(0xFFu << shift)) | ((uint32_t)value << shift);
}

/* Latency compensation in 2^-16 ns from whole and fractional ns */
static inline uint32_t isl_latcomp(uint32_t ns, uint32_t frac16)
{
    return (ns << ISL_PORT_LATCOMP_FRAC_BITS) | (frac16 & 0xFFFFu);
}

/* Record header word 0 */
static inline unsigned isl_rec_len(uint64_t word0)
{
    return (unsigned)isl_get64(word0, ISL_REC_LEN_MASK, ISL_REC_LEN_SHIFT);
}

static inline unsigned isl_rec_type(uint64_t word0)
{
    return (unsigned)isl_get64(word0, ISL_REC_TYPE_MASK, ISL_REC_TYPE_SHIFT);
}

static inline unsigned isl_rec_port(uint64_t word0)
{
    return (unsigned)isl_get64(word0, ISL_REC_PORT_MASK, ISL_REC_PORT_SHIFT);
}

static inline unsigned isl_rec_caplen(uint64_t word0)
{
    return (unsigned)isl_get64(word0, ISL_REC_CAPLEN_MASK, ISL_REC_CAPLEN_SHIFT);
}

/* Time left in the window of a frame record, ns, rounded down. The top code
 * returns ISL_REC_LEFT_SAT_NS and stands for that time or more. */
static inline uint32_t isl_rec_left_ns(uint64_t word0)
{
    uint32_t exponent = (uint32_t)isl_get64(word0, ISL_REC_LEFT_EXP_MASK, ISL_REC_LEFT_EXP_SHIFT);
    uint32_t mantissa = (uint32_t)isl_get64(word0, ISL_REC_LEFT_MAN_MASK, ISL_REC_LEFT_MAN_SHIFT);

    if (exponent == 0u)
        return mantissa * ISL_REC_LEFT_UNIT_NS;
    return (4u + mantissa) << (exponent + 2u);
}

/* =============================================================================
 * Frame record words 2 and 3
 * ============================================================================= */
#define ISL_FRM_PT_SEQ                  0x0000000020000000ull
#define ISL_FRM_PT_SHORT                0x0000000040000000ull
#define ISL_FRM_FRAME_END               0x0000000080000000ull

/* Word 3 of a frame record */
#define ISL_FRM3_CMP_SHIFT              0u
#define ISL_FRM3_CMP_MASK               0x000000000000FFFFull
#define ISL_FRM3_HANDLE_SHIFT           16u
#define ISL_FRM3_HANDLE_MASK            0x000000000FFF0000ull
#define ISL_FRM3_HIT                    0x0000000010000000ull
#define ISL_FRM3_TC_SHIFT               29u
#define ISL_FRM3_TC_MASK                0x00000000E0000000ull
#define ISL_FRM3_RSEQ_SHIFT             32u
#define ISL_FRM3_RSEQ_MASK              0x0000FFFF00000000ull
#define ISL_FRM3_RTAG                   0x0001000000000000ull
#define ISL_FRM3_VLANS_SHIFT            49u
#define ISL_FRM3_VLANS_MASK             0x0006000000000000ull
#define ISL_FRM3_L3_SHIFT               51u
#define ISL_FRM3_L3_MASK                0x0018000000000000ull
#define ISL_FRM3_UDP                    0x0020000000000000ull
#define ISL_FRM3_PTP                    0x0040000000000000ull
#define ISL_FRM3_PTP_TYPE_SHIFT         55u
#define ISL_FRM3_PTP_TYPE_MASK          0x0780000000000000ull
#define ISL_FRM3_GATE_FIRST             0x0800000000000000ull
#define ISL_FRM3_GATE_LAST              0x1000000000000000ull
#define ISL_FRM3_GATE_CLOSED            0x2000000000000000ull
#define ISL_FRM3_GUARD                  0x4000000000000000ull
#define ISL_FRM3_PT_GATE                0x8000000000000000ull

/* L3 values */
#define ISL_L3_NONE                     0u
#define ISL_L3_IPV4                     1u
#define ISL_L3_IPV6                     2u

/* =============================================================================
 * Header parser registers
 * ============================================================================= */
#define ISL_PARSE_BASE                0x03000u
#define ISL_PARSE_PORT(p)             (ISL_PARSE_BASE + 0x400u * (p))

/* Registers, offsets within the slice */
#define ISL_PARSE_TPID                0x000u
#define ISL_PARSE_RTAG_TYPE           0x004u
#define ISL_PARSE_PTP_TYPE            0x008u
#define ISL_PARSE_PTP_PORTS           0x00Cu
#define ISL_PARSE_CLASS               0x010u
#define ISL_PARSE_SID                 0x014u
#define ISL_PARSE_IP_TYPES            0x018u
#define ISL_PARSE_CMP_CTRL(i)         (0x100u + 16u * (i))
#define ISL_PARSE_CMP_MASK(i)         (0x104u + 16u * (i))
#define ISL_PARSE_CMP_VALUE(i)        (0x108u + 16u * (i))
#define ISL_PARSE_CMPS                16u

/* TPID */
#define ISL_PARSE_TPID0_MASK          0x0000FFFFu
#define ISL_PARSE_TPID1_SHIFT         16u

/* PTP_PORTS */
#define ISL_PARSE_PTP_EVENT_MASK      0x0000FFFFu
#define ISL_PARSE_PTP_GENERAL_SHIFT   16u

/* IP_TYPES */
#define ISL_PARSE_IPV4_TYPE_MASK      0x0000FFFFu
#define ISL_PARSE_IPV6_TYPE_SHIFT     16u

/* CLASS */
#define ISL_PARSE_PCP_SHIFT(pcp)      (3u * (pcp))
#define ISL_PARSE_PCP_MASK            0x7u
#define ISL_PARSE_DEFAULT_SHIFT       24u

/* SID */
#define ISL_PARSE_SID_METHOD_MASK     0x3u
#define ISL_PARSE_SID_VID             0x0u
#define ISL_PARSE_SID_DMAC_VID        0x1u
#define ISL_PARSE_SID_SMAC_VID        0x2u
#define ISL_PARSE_SID_IP              0x3u
#define ISL_PARSE_SID_SRC             (1u << 4)
#define ISL_PARSE_SID_DSCP            (1u << 5)
#define ISL_PARSE_SID_PORT            (1u << 6)

/* CMP_CTRL */
#define ISL_PARSE_CMP_OFFSET_MASK     0x3FFFu
#define ISL_PARSE_CMP_ANCHOR_SHIFT    16u
#define ISL_PARSE_CMP_ANCHOR_L2       0x0u
#define ISL_PARSE_CMP_ANCHOR_L3       0x1u
#define ISL_PARSE_CMP_ANCHOR_L4       0x2u
#define ISL_PARSE_CMP_ANCHOR_PAYLOAD  0x3u
#define ISL_PARSE_CMP_ENABLE          (1u << 31)

/* Reset values */
#define ISL_PARSE_TPID_RESET          0x88A88100u
#define ISL_PARSE_RTAG_TYPE_RESET     0x0000F1C1u
#define ISL_PARSE_PTP_TYPE_RESET      0x000088F7u
#define ISL_PARSE_PTP_PORTS_RESET     0x0140013Fu
#define ISL_PARSE_CLASS_RESET         0x00FAC688u
#define ISL_PARSE_SID_RESET           0x00000040u
#define ISL_PARSE_IP_TYPES_RESET      0x86DD0800u

/* =============================================================================
 * Stream table registers
 * ============================================================================= */
#define ISL_WIN_SID                     0x04000u

#define ISL_SID_CMD                     0x04000u
#define ISL_SID_STATUS                  0x04004u
#define ISL_SID_KEY0                    0x04010u
#define ISL_SID_KEY1                    0x04014u
#define ISL_SID_KEY2                    0x04018u
#define ISL_SID_KEY_CTRL                0x0401Cu
#define ISL_SID_HANDLE                  0x04020u
#define ISL_SID_SLOT                    0x04024u
#define ISL_SID_RES_KEY0                0x04030u
#define ISL_SID_RES_KEY1                0x04034u
#define ISL_SID_RES_KEY2                0x04038u
#define ISL_SID_RES_KEY_CTRL            0x0403Cu
#define ISL_SID_RES_HANDLE              0x04040u
#define ISL_SID_RES_SLOT                0x04044u
#define ISL_SID_RES_HASH                0x04048u
#define ISL_SID_MISS_CLEAR              0x0407Cu
#define ISL_SID_MISS(p)                 (0x04080u + 4u * (uint32_t)(p))

/* Reset values */
#define ISL_SID_STATUS_RESET            0x00000001u
#define ISL_SID_KEY_RESET               0x00000000u
#define ISL_SID_KEY_CTRL_RESET          0x00000000u
#define ISL_SID_HANDLE_RESET            0x00000000u
#define ISL_SID_SLOT_RESET              0x00000000u
#define ISL_SID_RES_RESET               0x00000000u
#define ISL_SID_MISS_RESET              0x00000000u

/* CMD opcodes */
#define ISL_SID_CMD_INSERT              1u
#define ISL_SID_CMD_DELETE              2u
#define ISL_SID_CMD_LOOKUP              3u
#define ISL_SID_CMD_READ_SLOT           4u
#define ISL_SID_CMD_WRITE_SLOT          5u
#define ISL_SID_CMD_CLEAR               6u

/* STATUS */
#define ISL_SID_STATUS_BUSY             0x00000001u
#define ISL_SID_STATUS_DONE             0x00000002u
#define ISL_SID_STATUS_FULL             0x00000004u
#define ISL_SID_STATUS_EXISTS           0x00000008u
#define ISL_SID_STATUS_NOT_FOUND        0x00000010u
#define ISL_SID_STATUS_FOUND            0x00000020u
#define ISL_SID_STATUS_DROPPED          0x00000040u
#define ISL_SID_STATUS_BAD_SLOT         0x00000080u

/* KEY_CTRL and RES_KEY_CTRL */
#define ISL_SID_KEY_CTRL_METHOD_SHIFT   0u
#define ISL_SID_KEY_CTRL_METHOD_MASK    0x00000003u
#define ISL_SID_KEY_CTRL_PORT_SHIFT     4u
#define ISL_SID_KEY_CTRL_PORT_MASK      0x00000030u
#define ISL_SID_KEY_CTRL_VALID          0x00000100u

/* Identification methods */
#define ISL_SID_METHOD_VID              0u
#define ISL_SID_METHOD_DMAC_VID         1u
#define ISL_SID_METHOD_SMAC_VID         2u
#define ISL_SID_METHOD_IP               3u

/* HANDLE and RES_HANDLE */
#define ISL_SID_HANDLE_MASK             0x00000FFFu

/* SLOT and RES_SLOT */
#define ISL_SID_SLOT_WAY_SHIFT          0u
#define ISL_SID_SLOT_WAY_MASK           0x00000003u
#define ISL_SID_SLOT_BANK_SHIFT         4u
#define ISL_SID_SLOT_BANK_MASK          0x00000010u
#define ISL_SID_SLOT_ROW_SHIFT          16u
#define ISL_SID_SLOT_ROW_MASK           0x0FFF0000u
#define ISL_SID_SLOT_VALUE(bank, row, way) (((uint32_t)(way) & 3u) | (((uint32_t)(bank) & 1u) << 4) | \
                                           (((uint32_t)(row) & 0xFFFu) << 16))

/* RES_HASH */
#define ISL_SID_RES_HASH_ROW0_SHIFT     0u
#define ISL_SID_RES_HASH_ROW0_MASK      0x00000FFFu
#define ISL_SID_RES_HASH_ROW1_SHIFT     16u
#define ISL_SID_RES_HASH_ROW1_MASK      0x0FFF0000u

/* MISS_CLEAR, bit p for port p */
#define ISL_SID_MISS_CLEAR_MASK         0x0000000Fu

/* Table geometry and hashes */
#define ISL_SID_BANKS                   2u
#define ISL_SID_ROWS                    2560u
#define ISL_SID_WAYS                    4u
#define ISL_SID_HASH0_POLY              0x1021u
#define ISL_SID_HASH1_POLY              0x8005u
#define ISL_SID_CLEAR_CYCLES            2560u

/* =============================================================================
 * Gate mirror registers
 * ============================================================================= */
#define ISL_GM_BASE(p)            (0x10000u + 0x1000u * (p))

#define ISL_GM_CTRL               0x000u
#define ISL_GM_STATUS             0x004u
#define ISL_GM_COMMIT             0x008u
#define ISL_GM_LIST_LEN           0x010u
#define ISL_GM_BASE_NS            0x014u
#define ISL_GM_BASE_SEC_LO        0x018u
#define ISL_GM_BASE_SEC_HI        0x01Cu
#define ISL_GM_CYCLE              0x020u
#define ISL_GM_EXTENSION          0x024u
#define ISL_GM_CHANGE_NS          0x028u
#define ISL_GM_CHANGE_SEC_LO      0x02Cu
#define ISL_GM_CHANGE_SEC_HI      0x030u
#define ISL_GM_INDEX              0x040u
#define ISL_GM_GATES              0x044u
#define ISL_GM_INTERVAL           0x048u
#define ISL_GM_START              0x04Cu
#define ISL_GM_OPER_LEN           0x060u
#define ISL_GM_OPER_CYCLE         0x064u
#define ISL_GM_OPER_EXT           0x068u
#define ISL_GM_OPER_BASE_LO       0x06Cu
#define ISL_GM_OPER_BASE_HI       0x070u
#define ISL_GM_CHANGE_LO          0x074u
#define ISL_GM_CHANGE_HI          0x078u
#define ISL_GM_CURRENT            0x07Cu

#define ISL_GM_CTRL_ENABLE        (1u << 0)

#define ISL_GM_STATUS_BANK        (1u << 0)
#define ISL_GM_STATUS_PENDING     (1u << 1)
#define ISL_GM_STATUS_BUSY        (1u << 2)
#define ISL_GM_STATUS_LIST_ERR    (1u << 3)
#define ISL_GM_STATUS_REFUSED     (1u << 4)
#define ISL_GM_STATUS_RUNNING     (1u << 5)
#define ISL_GM_STATUS_ADMIN_ERR   (1u << 6)
#define ISL_GM_STATUS_OVERRUN     (1u << 7)
#define ISL_GM_STATUS_LATE        (1u << 8)
#define ISL_GM_STATUS_REFUSALS(v) (((v) >> 16) & 0xFFFFu)

#define ISL_GM_COMMIT_GO          (1u << 0)
#define ISL_GM_INDEX_OPER         (1u << 16)

#define ISL_GM_ENTRIES            1024u
#define ISL_GM_MIN_INTERVAL_NS    64u
#define ISL_GM_CHANGE_LEAD_NS     16384u
#define ISL_GM_HOLD_NS            4096u
#define ISL_GM_LATCOMP_MAX_NS     1536u
#define ISL_GM_LEFT_NEVER         0xFFFFFFFFu

/* Time base: shortest lead of a step after its conversion */
#define ISL_TB_STEP_LEAD_NS       1024u

/* =============================================================================
 * Preemption tracker registers
 * ============================================================================= */
#define ISL_WIN_PT                      0x05000u
#define ISL_PT_BASE(p)                  (ISL_WIN_PT + 0x400u * (uint32_t)(p))

#define ISL_PT_MIN_FRAG_OFF             0x000u
#define ISL_PT_MIN_FINAL_OFF            0x004u
#define ISL_PT_MIN_FRAG_APL_OFF         0x040u
#define ISL_PT_MIN_FINAL_APL_OFF        0x044u
#define ISL_PT_STATE_OFF                0x080u
#define ISL_PT_CNT_OFF(k)               (0x100u + 4u * (uint32_t)(k))

#define ISL_PT_MIN_FRAG(p)              (ISL_PT_BASE(p) + ISL_PT_MIN_FRAG_OFF)
#define ISL_PT_MIN_FINAL(p)             (ISL_PT_BASE(p) + ISL_PT_MIN_FINAL_OFF)
#define ISL_PT_MIN_FRAG_APL(p)          (ISL_PT_BASE(p) + ISL_PT_MIN_FRAG_APL_OFF)
#define ISL_PT_MIN_FINAL_APL(p)         (ISL_PT_BASE(p) + ISL_PT_MIN_FINAL_APL_OFF)
#define ISL_PT_STATE(p)                 (ISL_PT_BASE(p) + ISL_PT_STATE_OFF)
#define ISL_PT_CNT(p, k)                (ISL_PT_BASE(p) + ISL_PT_CNT_OFF(k))

/* Reset values */
#define ISL_PT_MIN_FRAG_RESET           0x00000040u
#define ISL_PT_MIN_FINAL_RESET          0x00000040u
#define ISL_PT_LEN_MASK                 0x00003FFFu

/* STATE fields */
#define ISL_PT_STATE_PREEMPT            0x00000001u
#define ISL_PT_STATE_OPEN               0x00000002u
#define ISL_PT_STATE_FRAME_SHIFT        2u
#define ISL_PT_STATE_FRAME_MASK         0x0000000Cu
#define ISL_PT_STATE_EXPECT_SHIFT       4u
#define ISL_PT_STATE_EXPECT_MASK        0x00000030u
#define ISL_PT_STATE_CLASS_SHIFT        8u
#define ISL_PT_STATE_CLASS_MASK         0x00000700u

/* Counter indices; 0 to 7 follow the decision kinds */
#define ISL_PT_CNT_START_OPEN           0u
#define ISL_PT_CNT_CONT_NO_OPEN         1u
#define ISL_PT_CNT_CONT_FRAME           2u
#define ISL_PT_CNT_FRAG_COUNT           3u
#define ISL_PT_CNT_SHORT                4u
#define ISL_PT_CNT_SHORT_FINAL          5u
#define ISL_PT_CNT_GATE_CLOSE           6u
#define ISL_PT_CNT_GATE_RESUME          7u
#define ISL_PT_CNT_FRAGMENTS            8u
#define ISL_PT_CNT_ASSEMBLED            9u
#define ISL_PT_CNT_ABANDONED            10u
#define ISL_PT_CNT_PREEMPTING           11u
#define ISL_PT_CNT_VERIFY_OK            12u
#define ISL_PT_CNT_RESPOND_OK           13u
#define ISL_PT_CNT_VR_BAD               14u
#define ISL_PT_CNT_COUNT                15u

/* Decision kinds, bits of an event's preemption field and of record word 2 */
#define ISL_PK_START_OPEN               0x01u
#define ISL_PK_CONT_NO_OPEN             0x02u
#define ISL_PK_CONT_FRAME               0x04u
#define ISL_PK_FRAG_COUNT               0x08u
#define ISL_PK_SHORT                    0x10u
#define ISL_PK_SHORT_FINAL              0x20u
#define ISL_PK_GATE_CLOSE               0x40u
#define ISL_PK_GATE_RESUME              0x80u

/* =============================================================================
 * Event lane registers
 * ============================================================================= */
#define ISL_EVL_LATE            0x06000u
#define ISL_EVL_DROPS           0x06004u
#define ISL_EVL_PEAK(p)         (0x06010u + 4u * (p))
#define ISL_EVL_PEAK_TIN        0x06020u
#define ISL_EVB_PEAK            0x06024u
#define ISL_EVB_PEAK_PORT(v, p) (((v) >> (8u * (p))) & 0x7u)
#define ISL_TIN_COUNT(i)        (0x06030u + 4u * (i))
#define ISL_EVL_L_EVT           0x06040u
#define ISL_EVB_DROPS(p)        (0x06050u + 4u * (p))

#define ISL_EVL_PEAK_MASK       0x3Fu

/* =============================================================================
 * Trigger sequencer registers
 * ============================================================================= */
#define ISL_TRG_ARM                 0x06100u
#define ISL_TRG_DISARM              0x06104u
#define ISL_TRG_STATUS              0x06108u
#define ISL_TRG_FIRES               0x0610Cu
#define ISL_TRG_LATE                0x06110u
#define ISL_TRG_LAT_MAX             0x06114u
#define ISL_TRG_POST_COUNT          0x06118u

#define ISL_TRG_SEQS                4u
#define ISL_TRG_STAGES              8u
#define ISL_TRG_SEQ(q)              (0x06200u + 0x100u * (q))
#define ISL_TRG_CTRL(q)             (ISL_TRG_SEQ(q) + 0x00u)
#define ISL_TRG_DELAY(q)            (ISL_TRG_SEQ(q) + 0x04u)
#define ISL_TRG_WIDTH(q)            (ISL_TRG_SEQ(q) + 0x08u)
#define ISL_TRG_STATE(q)            (ISL_TRG_SEQ(q) + 0x0Cu)
#define ISL_TRG_EVENT_LO(q)         (ISL_TRG_SEQ(q) + 0x10u)
#define ISL_TRG_EVENT_HI(q)         (ISL_TRG_SEQ(q) + 0x14u)
#define ISL_TRG_FIRE_LO(q)          (ISL_TRG_SEQ(q) + 0x18u)
#define ISL_TRG_FIRE_HI(q)          (ISL_TRG_SEQ(q) + 0x1Cu)
#define ISL_TRG_FIRE_FRAC(q)        (ISL_TRG_SEQ(q) + 0x20u)

#define ISL_TRG_STAGE(q, s)         (ISL_TRG_SEQ(q) + 0x40u + 0x10u * (s))
#define ISL_TRG_MATCH(q, s)         (ISL_TRG_STAGE(q, s) + 0x0u)
#define ISL_TRG_COUNT(q, s)         (ISL_TRG_STAGE(q, s) + 0x4u)
#define ISL_TRG_TIME(q, s)          (ISL_TRG_STAGE(q, s) + 0x8u)
#define ISL_TRG_SCTRL(q, s)         (ISL_TRG_STAGE(q, s) + 0xCu)

/* STATUS and STATE fields */
#define ISL_TRG_STATUS_ARMED(q)     (1u << (q))
#define ISL_TRG_STATUS_BUSY(q)      (1u << (4u + (q)))
#define ISL_TRG_STATE_STAGE_MASK    0x7u
#define ISL_TRG_STATE_ARMED         (1u << 4)
#define ISL_TRG_STATE_BUSY          (1u << 5)
#define ISL_TRG_FIRE_FRAC_LATE      (1u << 16)

/* CTRL fields */
#define ISL_TRG_CTRL_LAST(n)        ((n) & 0x7u)
#define ISL_TRG_CTRL_STOP           (1u << 8)

/* MATCH fields */
#define ISL_TRG_MATCH_CLASS(c)      ((c) & 0x7u)
#define ISL_TRG_MATCH_PORTS(m)      (((m) & 0xFu) << 4)
#define ISL_TRG_MATCH_MASK(m)       (((m) & 0xFFFFu) << 16)
#define ISL_TRG_CLASS_CMP           0u
#define ISL_TRG_CLASS_PRE           1u
#define ISL_TRG_CLASS_GATE          2u
#define ISL_TRG_CLASS_FRER          3u
#define ISL_TRG_CLASS_ERR           4u
#define ISL_TRG_CLASS_TIN           5u

/* SCTRL fields */
#define ISL_TRG_SCTRL_MODE_NONE     0u
#define ISL_TRG_SCTRL_MODE_WINDOW   1u
#define ISL_TRG_SCTRL_MODE_TIMER    2u
#define ISL_TRG_SCTRL_JUMP(s)       (((s) & 0x7u) << 4)

/* Reset values */
#define ISL_TRG_DELAY_RESET         100u
#define ISL_TRG_WIDTH_RESET         16u
#define ISL_TRG_COUNT_RESET         1u

/* TRIGGER and STOPPED records, word 3 of a TRIGGER record */
#define ISL_TRG_REC_FIRE_LATE       (1ull << 0)
#define ISL_TRG_REC_STOP_START      (1ull << 1)

/* =============================================================================
 * FRER analyzer registers
 * ============================================================================= */
#define ISL_WIN_FRER                    0x07000u

#define ISL_FRER_STATUS                 (ISL_WIN_FRER + 0x000u)
#define ISL_FRER_CMD                    (ISL_WIN_FRER + 0x004u)
#define ISL_FRER_TIMEOUT_ARG            (ISL_WIN_FRER + 0x008u)
#define ISL_FRER_GLOBAL_TMO             (ISL_WIN_FRER + 0x00Cu)
#define ISL_FRER_KEY_LO                 (ISL_WIN_FRER + 0x010u)
#define ISL_FRER_KEY_HI                 (ISL_WIN_FRER + 0x014u)
#define ISL_FRER_RES_STREAM             (ISL_WIN_FRER + 0x020u)
#define ISL_FRER_RES_SEQ                (ISL_WIN_FRER + 0x024u)
#define ISL_FRER_RES_TMO                (ISL_WIN_FRER + 0x028u)
#define ISL_FRER_RES_HIST(i)            (ISL_WIN_FRER + 0x030u + 4u * (uint32_t)(i))
#define ISL_FRER_RES_LAST_LO            (ISL_WIN_FRER + 0x040u)
#define ISL_FRER_RES_LAST_HI            (ISL_WIN_FRER + 0x044u)
#define ISL_FRER_RES_UPD_LO             (ISL_WIN_FRER + 0x048u)
#define ISL_FRER_RES_UPD_HI             (ISL_WIN_FRER + 0x04Cu)
#define ISL_FRER_RES_CNT_LO(k)          (ISL_WIN_FRER + 0x080u + 8u * (uint32_t)(k))
#define ISL_FRER_RES_CNT_HI(k)          (ISL_WIN_FRER + 0x084u + 8u * (uint32_t)(k))
#define ISL_FRER_EVENTS                 (ISL_WIN_FRER + 0x100u)
#define ISL_FRER_FRAMES                 (ISL_WIN_FRER + 0x104u)
#define ISL_FRER_UNTAGGED               (ISL_WIN_FRER + 0x108u)
#define ISL_FRER_BAD_CHECK              (ISL_WIN_FRER + 0x10Cu)
#define ISL_FRER_SKIPPED                (ISL_WIN_FRER + 0x110u)
#define ISL_FRER_OVERFLOW               (ISL_WIN_FRER + 0x114u)
#define ISL_FRER_PEAK                   (ISL_WIN_FRER + 0x118u)

/* Reset values */
#define ISL_FRER_STATUS_RESET           0x00000008u
#define ISL_FRER_GLOBAL_TMO_RESET       0x001DCD65u
#define ISL_FRER_TMO_UNIT_NS            1024u

/* STATUS bits */
#define ISL_FRER_STATUS_BUSY            0x00000001u
#define ISL_FRER_STATUS_DONE            0x00000002u
#define ISL_FRER_STATUS_REFUSED         0x00000004u
#define ISL_FRER_STATUS_INIT            0x00000008u
#define ISL_FRER_STATUS_KEY_VALID       0x00000010u

/* CMD fields and codes */
#define ISL_FRER_CMD_OP_MASK            0x00000003u
#define ISL_FRER_CMD_SNAP               0x00000010u
#define ISL_FRER_CMD_STREAM_SHIFT       16u
#define ISL_FRER_CMD_STREAM_MASK        0x0FFF0000u
#define ISL_FRER_CMD_READ               1u
#define ISL_FRER_CMD_CLEAR              2u
#define ISL_FRER_CMD_SET_TIMEOUT        3u
#define ISL_FRER_CMD_WORD(op, stream, snap) ((uint32_t)(op) | ((snap) ? ISL_FRER_CMD_SNAP : 0u) | \
                                             (((uint32_t)(stream) << ISL_FRER_CMD_STREAM_SHIFT) & \
                                              ISL_FRER_CMD_STREAM_MASK))

/* PEAK fields, one byte each */
#define ISL_FRER_PEAK_TABLE_SHIFT       0u
#define ISL_FRER_PEAK_REQUEST_SHIFT     8u
#define ISL_FRER_PEAK_STATE_WB_SHIFT    16u
#define ISL_FRER_PEAK_COUNTER_WB_SHIFT  24u
#define ISL_FRER_PEAK_FIELD_MASK        0xFFu

/* RES_STREAM and RES_SEQ fields */
#define ISL_FRER_RES_STREAM_MASK        0x00000FFFu
#define ISL_FRER_RES_STREAM_SNAP        0x00010000u
#define ISL_FRER_RES_SEQ_MASK           0x0000FFFFu
#define ISL_FRER_RES_SEQ_TAKE_ANY       0x00010000u
#define ISL_FRER_RES_SEQ_FILL_SHIFT     24u
#define ISL_FRER_RES_SEQ_FILL_MASK      0xFF000000u

/* PEAK fields */
#define ISL_FRER_PEAK_EVENTS_MASK       0x000000FFu
#define ISL_FRER_PEAK_REQUESTS_SHIFT    8u
#define ISL_FRER_PEAK_REQUESTS_MASK     0x0000FF00u
#define ISL_FRER_PEAK_WB_SHIFT          16u
#define ISL_FRER_PEAK_WB_MASK           0x00FF0000u

/* Counter indices */
#define ISL_FRER_CNT_PASSED             0u
#define ISL_FRER_CNT_DUPLICATE          1u
#define ISL_FRER_CNT_LOST               2u
#define ISL_FRER_CNT_OUT_OF_ORDER       3u
#define ISL_FRER_CNT_ROGUE              4u
#define ISL_FRER_CNT_RESETS             5u
#define ISL_FRER_CNT_FRAMES             6u
#define ISL_FRER_CNT_OCTETS             7u
#define ISL_FRER_CNT_COUNT              8u

/* Verdict bits of an event's FRER field */
#define ISL_FK_DUPLICATE                0x1u
#define ISL_FK_LOST                     0x2u
#define ISL_FK_OUT_OF_ORDER             0x4u
#define ISL_FK_ROGUE                    0x8u

/* =============================================================================
 * Statistics registers
 * ============================================================================= */
#define ISL_STATS_CMD               0x08000u
#define ISL_STATS_STATUS            0x08004u
#define ISL_STATS_SNAP_NS           0x08008u
#define ISL_STATS_SNAP_SEC_LO       0x0800Cu
#define ISL_STATS_SNAP_SEC_HI       0x08010u
#define ISL_STATS_SNAP_KEY_LO       0x08018u
#define ISL_STATS_SNAP_KEY_HI       0x0801Cu
#define ISL_STATS_LIVE_LO(r)        (0x08200u + 8u * (r))
#define ISL_STATS_LIVE_HI(r)        (0x08204u + 8u * (r))
#define ISL_STATS_SNAP_LO(r)        (0x08800u + 8u * (r))
#define ISL_STATS_SNAP_HI(r)        (0x08804u + 8u * (r))

/* CMD and STATUS bits */
#define ISL_STATS_CMD_ARM           (1u << 0)
#define ISL_STATS_CMD_CLEAR         (1u << 1)
#define ISL_STATS_ST_ARMED          (1u << 0)
#define ISL_STATS_ST_KEY_VALID      (1u << 1)
#define ISL_STATS_ST_TAKEN          (1u << 2)
#define ISL_STATS_ST_COMPLETE       (1u << 3)

/* Rows: end event counters, class counters, builder counters, globals */
#define ISL_STATS_ROWS              166u
#define ISL_STATS_ROW_EVENT(p, i)   (16u * (p) + (i))
#define ISL_STATS_ROW_CL_FRAMES(p, c) (64u + 16u * (p) + 2u * (c))
#define ISL_STATS_ROW_CL_OCTETS(p, c) (64u + 16u * (p) + 2u * (c) + 1u)
#define ISL_STATS_ROW_BLD(p, i)     (128u + 8u * (p) + (i))
#define ISL_STATS_ROW_PK(i)         (160u + (i))
#define ISL_STATS_ROW_MERGE_LATE    164u
#define ISL_STATS_ROW_EVENT_LATE    165u

/* End event counter index i of ISL_STATS_ROW_EVENT */
#define ISL_STATS_EV_FRAMES         0u
#define ISL_STATS_EV_OCTETS         1u
#define ISL_STATS_EV_MPACKETS       2u
#define ISL_STATS_EV_FRAGMENTS      3u
#define ISL_STATS_EV_CHK_BAD        4u
#define ISL_STATS_EV_CODE_ERR       5u
#define ISL_STATS_EV_GIANT          6u
#define ISL_STATS_EV_RUNT           7u
#define ISL_STATS_EV_FRAG_BREAK     8u
#define ISL_STATS_EV_BAD_PRE        9u
#define ISL_STATS_EV_TRUNC          10u
#define ISL_STATS_EV_BAD_SMD        11u
#define ISL_STATS_EV_NO_HANDLE      12u
#define ISL_STATS_EV_LATE           13u
#define ISL_STATS_EV_UNLOCKED       14u
#define ISL_STATS_EV_VERIFY         15u

/* Builder counter index i of ISL_STATS_ROW_BLD, and packer index of ISL_STATS_ROW_PK */
#define ISL_STATS_BLD_RECORDS       0u
#define ISL_STATS_BLD_DROPS         1u
#define ISL_STATS_BLD_DROP_OCTETS   2u
#define ISL_STATS_BLD_FILTERED      3u
#define ISL_STATS_BLD_TRUNCATED     4u
#define ISL_STATS_PK_RECORDS        0u
#define ISL_STATS_PK_DROPS          1u
#define ISL_STATS_PK_DROP_OCTETS    2u
#define ISL_STATS_PK_MARKERS        3u

/* =============================================================================
 * Latency correlator registers
 * ============================================================================= */
#define ISL_WIN_CORR                    0x09000u

#define ISL_CORR_STATUS                 (ISL_WIN_CORR + 0x000u)
#define ISL_CORR_CMD                    (ISL_WIN_CORR + 0x004u)
#define ISL_CORR_REFUSED                (ISL_WIN_CORR + 0x008u)
#define ISL_CORR_SNAP_LO                (ISL_WIN_CORR + 0x010u)
#define ISL_CORR_SNAP_HI                (ISL_WIN_CORR + 0x014u)
#define ISL_CORR_HIST_INDEX             (ISL_WIN_CORR + 0x020u)
#define ISL_CORR_HIST_DATA              (ISL_WIN_CORR + 0x024u)

#define ISL_CORR_PAIR_BASE(p)           (ISL_WIN_CORR + 0x100u + 0x100u * (uint32_t)(p))
#define ISL_CORR_CTRL(p)                (ISL_CORR_PAIR_BASE(p) + 0x00u)
#define ISL_CORR_TIMEOUT(p)             (ISL_CORR_PAIR_BASE(p) + 0x04u)
#define ISL_CORR_HIST_BASE_LO(p)        (ISL_CORR_PAIR_BASE(p) + 0x08u)
#define ISL_CORR_HIST_BASE_HI(p)        (ISL_CORR_PAIR_BASE(p) + 0x0Cu)
#define ISL_CORR_HIST_SHIFT(p)          (ISL_CORR_PAIR_BASE(p) + 0x10u)
#define ISL_CORR_APPLIED(reg)           ((reg) + 0x40u)
#define ISL_CORR_CNT(p, k)              (ISL_CORR_PAIR_BASE(p) + 0x80u + 4u * (uint32_t)(k))
#define ISL_CORR_STAT_LIVE(p, k)        (ISL_CORR_PAIR_BASE(p) + 0xC0u + 8u * (uint32_t)(k))
#define ISL_CORR_STAT_SNAP(p, k)        (ISL_CORR_PAIR_BASE(p) + 0xE0u + 8u * (uint32_t)(k))

/* Reset values */
#define ISL_CORR_CTRL_RESET             0x00000001u
#define ISL_CORR_TIMEOUT_RESET          0x000003D1u
#define ISL_CORR_HIST_SHIFT_RESET       0x0000000Cu

/* STATUS bits */
#define ISL_CORR_STATUS_WALK0           0x00000001u
#define ISL_CORR_STATUS_WALK1           0x00000002u
#define ISL_CORR_STATUS_INIT            0x00000004u
#define ISL_CORR_STATUS_SNAP            0x00000008u

/* CTRL fields */
#define ISL_CORR_CTRL_ENABLE            0x00000001u
#define ISL_CORR_CTRL_METHOD_SIG        0x00000002u

/* TIMEOUT, ticks of 1,024 ns */
#define ISL_CORR_TIMEOUT_MASK           0x003FFFFFu
#define ISL_CORR_TICK_NS                1024u

/* HIST_INDEX fields */
#define ISL_CORR_HIX_BIN_MASK           0x000007FFu
#define ISL_CORR_HIX_PAIR_SHIFT         16u
#define ISL_CORR_HIX_VIEW_SNAP          0x01000000u
#define ISL_CORR_BINS                   1026u
#define ISL_CORR_BIN_UNDER              1024u
#define ISL_CORR_BIN_OVER               1025u

/* Counter indices */
#define ISL_CORR_CNT_INSERTS            0u
#define ISL_CORR_CNT_REFUSED_FULL       1u
#define ISL_CORR_CNT_REFUSED_LIMIT      2u
#define ISL_CORR_CNT_HITS               3u
#define ISL_CORR_CNT_MISSES             4u
#define ISL_CORR_CNT_TIMEOUTS           5u
#define ISL_CORR_CNT_NEGATIVE           6u
#define ISL_CORR_CNT_SKIPPED            7u
#define ISL_CORR_CNT_OUTSTANDING        8u
#define ISL_CORR_CNT_HIST_DROPS         9u
#define ISL_CORR_CNT_QUEUE_DROPS        10u

/* Statistic indices, each a _LO and _HI pair */
#define ISL_CORR_STAT_COUNT             0u
#define ISL_CORR_STAT_SUM               1u
#define ISL_CORR_STAT_MIN               2u
#define ISL_CORR_STAT_MAX               3u

/* Latencies are in units of 2^-8 ns */
#define ISL_CORR_LAT_FRAC_BITS          8u

#endif /* ISL_TSN_REGS_H */
