/* Angle-of-arrival estimator registers and memory formats, matching rtl/lh_aoa_pkg.sv */
#ifndef LH_AOA_REGS_H
#define LH_AOA_REGS_H

#include <stdint.h>

/* Register offsets from the APB base, in bytes */
#define LH_AOA_ID                 UINT32_C(0x000)
#define LH_AOA_CTRL               UINT32_C(0x004)
#define LH_AOA_STATUS             UINT32_C(0x008)
#define LH_AOA_IRQ_STATUS         UINT32_C(0x00C)
#define LH_AOA_IRQ_ENABLE         UINT32_C(0x010)
#define LH_AOA_CG_CTRL            UINT32_C(0x014)
#define LH_AOA_CFG                UINT32_C(0x018)
#define LH_AOA_LAST_FLAGS         UINT32_C(0x01C)
#define LH_AOA_LIST_LO            UINT32_C(0x020)
#define LH_AOA_LIST_HI            UINT32_C(0x024)
#define LH_AOA_RESULT_LO          UINT32_C(0x028)
#define LH_AOA_RESULT_HI          UINT32_C(0x02C)
#define LH_AOA_CAP                UINT32_C(0x030)
#define LH_AOA_SRC_BASE           UINT32_C(0x040)
#define LH_AOA_SRC_STRIDE         UINT32_C(16)
#define LH_AOA_SRC_ROW_LO(src)    (LH_AOA_SRC_BASE + LH_AOA_SRC_STRIDE * (uint32_t)(src))
#define LH_AOA_SRC_ROW_HI(src)    (LH_AOA_SRC_ROW_LO(src) + UINT32_C(0x4))
#define LH_AOA_SRC_HDR_LO(src)    (LH_AOA_SRC_ROW_LO(src) + UINT32_C(0x8))
#define LH_AOA_SRC_HDR_HI(src)    (LH_AOA_SRC_ROW_LO(src) + UINT32_C(0xC))
#define LH_AOA_ELEM_MAP0          UINT32_C(0x080)
#define LH_AOA_ELEM_MAP1          UINT32_C(0x084)
#define LH_AOA_CAL_BASE           UINT32_C(0x0C0)
#define LH_AOA_CAL(elem)          (LH_AOA_CAL_BASE + UINT32_C(4) * (uint32_t)(elem))
#define LH_AOA_JOBS_DONE          UINT32_C(0x100)
#define LH_AOA_ENTRIES_DONE       UINT32_C(0x104)
#define LH_AOA_ENTRIES_FLAGGED    UINT32_C(0x108)
#define LH_AOA_BUSY_CYCLES        UINT32_C(0x10C)
#define LH_AOA_AXI_ERRORS         UINT32_C(0x110)

#define LH_AOA_ID_VALUE           UINT32_C(0x4C410100)

/* CTRL */
#define LH_AOA_CTRL_PUSH          (UINT32_C(1) << 0)
#define LH_AOA_CTRL_ABORT         (UINT32_C(1) << 1)
#define LH_AOA_CTRL_COUNT_CLEAR   (UINT32_C(1) << 2)

/* STATUS */
#define LH_AOA_STATUS_IDLE         (UINT32_C(1) << 0)
#define LH_AOA_STATUS_BUSY         (UINT32_C(1) << 1)
#define LH_AOA_STATUS_QUEUED_SHIFT 4
#define LH_AOA_STATUS_QUEUED_MASK  (UINT32_C(0x3) << LH_AOA_STATUS_QUEUED_SHIFT)
#define LH_AOA_QUEUE_DEPTH         2

/* IRQ_STATUS and IRQ_ENABLE */
#define LH_AOA_IRQ_JOB_DONE       (UINT32_C(1) << 0)
#define LH_AOA_IRQ_ERROR          (UINT32_C(1) << 1)
#define LH_AOA_IRQ_ALL            UINT32_C(0x3)

/* CG_CTRL and CFG */
#define LH_AOA_CG_FORCE           (UINT32_C(1) << 0)
#define LH_AOA_CFG_CAL_EN         (UINT32_C(1) << 0)

/* LAST_FLAGS: the final header flags word and the header write error */
#define LH_AOA_LAST_FLAGS_MASK         UINT32_C(0xFFFF)
#define LH_AOA_LAST_FLAGS_HEADER_ERROR (UINT32_C(1) << 16)

/* Address registers: LO holds bits [31:6] (rows [31:12]), HI bits [39:32] */
#define LH_AOA_ADDR_LO_MASK       UINT32_C(0xFFFFFFC0)
#define LH_AOA_ROW_LO_MASK        UINT32_C(0xFFFFF000)
#define LH_AOA_ADDR_HI_MASK       UINT32_C(0xFF)
#define LH_AOA_ADDR_ALIGN         UINT32_C(64)
#define LH_AOA_ROW_ALIGN          UINT32_C(0x1000)

/* CAP */
#define LH_AOA_CAP_MASK           UINT32_C(0x7FF)
#define LH_AOA_CAP_MAX            UINT32_C(1024)

/* Element map: 4 bits per element, [1:0] channel and [3:2] source */
#define LH_AOA_NUM_ELEM           16
#define LH_AOA_NUM_SRC            4
#define LH_AOA_ELEM_PER_MAP       8
#define LH_AOA_ELEM_MAP_SHIFT(elem) (4u * ((uint32_t)(elem) % 8u))
#define LH_AOA_ELEM_MAP_VALUE(src, chan) ((((uint32_t)(src) & 3u) << 2) | ((uint32_t)(chan) & 3u))

/* CAL: signed Q1.15 real part in [15:0], imaginary part in [31:16] */
#define LH_AOA_CAL_FRAC_BITS      15
#define LH_AOA_CAL_VALUE(re, im)  (((uint32_t)(uint16_t)(int16_t)(re)) | \
                                   ((uint32_t)(uint16_t)(int16_t)(im) << 16))

/* Reset values */
#define LH_AOA_STATUS_RESET       UINT32_C(0x00000001)
#define LH_AOA_CAP_RESET          UINT32_C(1024)
#define LH_AOA_ELEM_MAP0_RESET    UINT32_C(0x76543210)
#define LH_AOA_ELEM_MAP1_RESET    UINT32_C(0xFEDCBA98)
#define LH_AOA_CAL_RESET          UINT32_C(0x00007FFF)

/* Result list */
#define LH_AOA_RESULT_MAGIC       UINT32_C(0x414F484C)
#define LH_AOA_HDR_BYTES          64
#define LH_AOA_ENTRY_BYTES        16
#define LH_AOA_ENTRY_OFFSET(index) (UINT64_C(64) + UINT64_C(16) * (uint64_t)(index))

/* Result header words */
#define LH_AOA_HW_MAGIC           0
#define LH_AOA_HW_SEQ             1
#define LH_AOA_HW_COUNT           2
#define LH_AOA_HW_FLAGS           3
#define LH_AOA_HW_CAP             4
#define LH_AOA_HW_M               5
#define LH_AOA_HW_RANGE_START     6
#define LH_AOA_HW_LIST_COUNT      7
#define LH_AOA_HW_FLAGGED         8
#define LH_AOA_HW_TIME_LO         12
#define LH_AOA_HW_TIME_HI         13

/* Result header flags */
#define LH_AOA_HDR_VALID          (UINT32_C(1) << 0)
#define LH_AOA_HDR_ABORTED        (UINT32_C(1) << 1)
#define LH_AOA_HDR_AXI_ERROR      (UINT32_C(1) << 2)
#define LH_AOA_HDR_HEADERS_ONLY   (UINT32_C(1) << 3)
#define LH_AOA_HDR_OVERFLOW       (UINT32_C(1) << 4)
#define LH_AOA_HDR_MISMATCH       (UINT32_C(1) << 5)
#define LH_AOA_HDR_STALE          (UINT32_C(1) << 6)
#define LH_AOA_HDR_FORMAT         (UINT32_C(1) << 7)
#define LH_AOA_HDR_LIST_AXI_ERROR (UINT32_C(1) << 8)
#define LH_AOA_HDR_LIST_OVERFLOW  (UINT32_C(1) << 9)

/* Result entry: word 1 holds u and v, word 3 the flags and the peak */
#define LH_AOA_ENTRY_U_SHIFT      0
#define LH_AOA_ENTRY_V_SHIFT      16
#define LH_AOA_DIR_FRAC_BITS      15
#define LH_AOA_ENTRY_INVISIBLE    (UINT32_C(1) << 0)
#define LH_AOA_ENTRY_ELEM_ERROR   (UINT32_C(1) << 1)
#define LH_AOA_ENTRY_ENTRY_ERROR  (UINT32_C(1) << 2)
#define LH_AOA_ENTRY_FORMAT       (UINT32_C(1) << 3)
#define LH_AOA_ENTRY_P_SHIFT      16
#define LH_AOA_ENTRY_P_MASK       (UINT32_C(0xF) << LH_AOA_ENTRY_P_SHIFT)
#define LH_AOA_ENTRY_Q_SHIFT      20
#define LH_AOA_ENTRY_Q_MASK       (UINT32_C(0xF) << LH_AOA_ENTRY_Q_SHIFT)
#define LH_AOA_ENTRY_FAILED_SHIFT 24
#define LH_AOA_ENTRY_FAILED_MASK  (UINT32_C(0x1F) << LH_AOA_ENTRY_FAILED_SHIFT)

/* Source formats read by the estimator */
#define LH_AOA_LIST_MAGIC         UINT32_C(0x5444484C)
#define LH_AOA_CHAN_MAGIC         UINT32_C(0x4D43484C)
#define LH_AOA_CHAN_CTX_BYTES     UINT64_C(0x200000)

#endif
