/* ============================================================================
 * nyl_regs.h
 * Nylon-LDPC register offsets, fields and codes
 * ============================================================================
 */

#ifndef NYL_REGS_H
#define NYL_REGS_H

/* Field masks are given in place, already shifted to their bit position. */

/* ============================================================================
 * Limits
 * ============================================================================
 */

#define NYL_ID_VALUE               0x4E594C01u
#define NYL_MAX_ROWS               20u
#define NYL_MIN_ROWS               4u
#define NYL_MAX_COLS               152u
#define NYL_MAX_DEGREE             40u
#define NYL_MIN_DEGREE             4u
#define NYL_MAX_EDGES              800u
#define NYL_NUM_CODES              4u
#define NYL_CT_CLEAR_CYCLES        3200u
#define NYL_QUEUE_DEPTH            16u
#define NYL_CPL_DEPTH              16u
#define NYL_NUM_LLR                8u
#define NYL_NUM_THRESHOLDS         4u

/* ============================================================================
 * Register offsets
 * ============================================================================
 */

#define NYL_REG_ID                 0x000u
#define NYL_REG_CAPABILITY         0x004u
#define NYL_REG_LIMITS             0x008u
#define NYL_REG_JOB_CFG            0x010u
#define NYL_REG_JOB_LLR0           0x014u
#define NYL_REG_JOB_LLR1           0x018u
#define NYL_REG_JOB_THR            0x01Cu
#define NYL_REG_SUBMIT             0x020u
#define NYL_REG_QUEUE_STATUS       0x024u
#define NYL_REG_ABORT              0x028u
#define NYL_REG_TAG_RELEASE        0x02Cu
#define NYL_REG_CPL_HEAD0          0x030u
#define NYL_REG_CPL_HEAD1          0x034u
#define NYL_REG_CPL_POP            0x038u
#define NYL_REG_IRQ_STATUS         0x040u
#define NYL_REG_IRQ_ENABLE         0x044u
#define NYL_REG_ERR_STATUS         0x048u
#define NYL_REG_CT_ADDR            0x050u
#define NYL_REG_CT_DATA            0x054u
#define NYL_REG_CODE_BASE          0x080u
#define NYL_REG_CODE_STRIDE        0x020u
#define NYL_REG_CODE_CFG(n)        (NYL_REG_CODE_BASE + NYL_REG_CODE_STRIDE * (n))
#define NYL_REG_CODE_DEG(n, w)     (NYL_REG_CODE_CFG(n) + 0x004u + 0x004u * (w))
#define NYL_REG_PERF_CTRL          0x100u
#define NYL_REG_PERF_BUSY          0x104u
#define NYL_REG_PERF_USEFUL        0x108u
#define NYL_REG_PERF_STALL         0x10Cu
#define NYL_REG_PERF_POST_WR       0x110u
#define NYL_REG_PERF_SIGN_WR       0x114u
#define NYL_REG_PERF_MAG_WR        0x118u
#define NYL_REG_PERF_JOBS          0x11Cu

/* ============================================================================
 * CAPABILITY and LIMITS
 * ============================================================================
 */

#define NYL_CAPABILITY_LANES_SHIFT        0u
#define NYL_CAPABILITY_LANES_MASK         0x000001FFu
#define NYL_CAPABILITY_EARLY_DECISION     0x00010000u
#define NYL_CAPABILITY_SOFT_INPUT         0x00020000u

#define NYL_LIMITS_ROWS_SHIFT             0u
#define NYL_LIMITS_ROWS_MASK              0x0000001Fu
#define NYL_LIMITS_COLS_SHIFT             8u
#define NYL_LIMITS_COLS_MASK              0x0000FF00u
#define NYL_LIMITS_DEGREE_SHIFT           16u
#define NYL_LIMITS_DEGREE_MASK            0x003F0000u
#define NYL_LIMITS_QUEUE_DEPTH_SHIFT      24u
#define NYL_LIMITS_QUEUE_DEPTH_MASK       0x1F000000u

/* ============================================================================
 * Job staging and submission
 * ============================================================================
 */

#define NYL_JOB_CFG_CODE_SHIFT            0u
#define NYL_JOB_CFG_CODE_MASK             0x00000003u
#define NYL_JOB_CFG_PLANES_SHIFT          2u
#define NYL_JOB_CFG_PLANES_MASK           0x0000000Cu
#define NYL_JOB_CFG_OFFSET_SHIFT          4u
#define NYL_JOB_CFG_OFFSET_MASK           0x00000070u
#define NYL_JOB_CFG_ED_ENABLE             0x00000080u
#define NYL_JOB_CFG_LIMIT_SHIFT           8u
#define NYL_JOB_CFG_LIMIT_MASK            0x0000FF00u
#define NYL_JOB_CFG_STALL_WINDOW_SHIFT    16u
#define NYL_JOB_CFG_STALL_WINDOW_MASK     0x000F0000u

/* LLR entry k sits in JOB_LLR0 for k below 4 and in JOB_LLR1 otherwise */
#define NYL_JOB_LLR_SHIFT(k)              (8u * ((k) & 3u))
#define NYL_JOB_LLR_MASK(k)               (0xFFu << NYL_JOB_LLR_SHIFT(k))
#define NYL_JOB_THR_SHIFT(k)              (8u * (k))
#define NYL_JOB_THR_MASK(k)               (0x7Fu << NYL_JOB_THR_SHIFT(k))

#define NYL_SUBMIT_TAG_SHIFT              0u
#define NYL_SUBMIT_TAG_MASK               0x000000FFu

#define NYL_QUEUE_STATUS_JOBS_SHIFT       0u
#define NYL_QUEUE_STATUS_JOBS_MASK        0x0000001Fu
#define NYL_QUEUE_STATUS_CPLS_SHIFT       8u
#define NYL_QUEUE_STATUS_CPLS_MASK        0x00001F00u
#define NYL_QUEUE_STATUS_JOB_FULL         0x00010000u
#define NYL_QUEUE_STATUS_CPL_EMPTY        0x00020000u
#define NYL_QUEUE_STATUS_CT_CLEARING      0x00040000u

/* ============================================================================
 * Abort and tag release
 * ============================================================================
 */

#define NYL_ABORT_TAG_SHIFT               0u
#define NYL_ABORT_TAG_MASK                0x000000FFu
#define NYL_ABORT_ALL                     0x00000100u

#define NYL_TAG_RELEASE_TAG_SHIFT         0u
#define NYL_TAG_RELEASE_TAG_MASK          0x000000FFu

/* ============================================================================
 * Completion queue
 * ============================================================================
 */

#define NYL_CPL_HEAD0_TAG_SHIFT           0u
#define NYL_CPL_HEAD0_TAG_MASK            0x000000FFu
#define NYL_CPL_HEAD0_STATUS_SHIFT        8u
#define NYL_CPL_HEAD0_STATUS_MASK         0x00000700u
#define NYL_CPL_HEAD0_MEMORY_SHIFT        12u
#define NYL_CPL_HEAD0_MEMORY_MASK         0x00007000u
#define NYL_CPL_HEAD0_ITERATIONS_SHIFT    16u
#define NYL_CPL_HEAD0_ITERATIONS_MASK     0x00FF0000u
#define NYL_CPL_HEAD0_VALID               0x80000000u

#define NYL_CPL_HEAD1_UNSAT_SHIFT         0u
#define NYL_CPL_HEAD1_UNSAT_MASK          0x00001FFFu

/* ============================================================================
 * Interrupt and errors
 * ============================================================================
 */

#define NYL_IRQ_CPL_READY                 0x00000001u
#define NYL_IRQ_ERROR                     0x00000002u

#define NYL_ERR_SUBMIT_FULL               0x00000001u
#define NYL_ERR_SUBMIT_TAG                0x00000002u
#define NYL_ERR_SUBMIT_CODE               0x00000004u
#define NYL_ERR_SUBMIT_FEATURE            0x00000008u
#define NYL_ERR_SUBMIT_FENCED             0x00000010u
#define NYL_ERR_CODE_LOCKED               0x00000020u
#define NYL_ERR_CODE_HEADER               0x00000040u
#define NYL_ERR_BAD_ACCESS                0x00000080u
#define NYL_ERR_UNKNOWN_FRAME             0x00000100u
#define NYL_ERR_ABORT_MISS                0x00000200u
#define NYL_ERR_LATE_ABORT                0x00000400u
#define NYL_ERR_POP_EMPTY                 0x00000800u
#define NYL_ERR_CT_CLEARING               0x00001000u
#define NYL_ERR_ALL                       0x00001FFFu

/* ============================================================================
 * Code slots and code table window
 * ============================================================================
 */

#define NYL_CT_ADDR_ENTRY_SHIFT           0u
#define NYL_CT_ADDR_ENTRY_MASK            0x000003FFu
#define NYL_CT_ADDR_CODE_SHIFT            16u
#define NYL_CT_ADDR_CODE_MASK             0x00030000u

#define NYL_CT_DATA_COLUMN_SHIFT          0u
#define NYL_CT_DATA_COLUMN_MASK           0x000000FFu
#define NYL_CT_DATA_SHIFT_SHIFT           8u
#define NYL_CT_DATA_SHIFT_MASK            0x0000FF00u

#define NYL_CODE_CFG_ROWS_SHIFT           0u
#define NYL_CODE_CFG_ROWS_MASK            0x0000001Fu
#define NYL_CODE_CFG_COLS_SHIFT           8u
#define NYL_CODE_CFG_COLS_MASK            0x0000FF00u
#define NYL_CODE_CFG_VALID                0x80000000u

/* Degree of block row r is field r % 5 of word r / 5 */
#define NYL_CODE_DEG_WORDS                4u
#define NYL_CODE_DEG_PER_WORD             5u
#define NYL_CODE_DEG_SHIFT(k)             (6u * (k))
#define NYL_CODE_DEG_MASK(k)              (0x3Fu << NYL_CODE_DEG_SHIFT(k))

/* ============================================================================
 * Performance counters
 * ============================================================================
 */

#define NYL_PERF_CTRL_CLEAR               0x00000001u

/* ============================================================================
 * Completion status and memory codes
 * ============================================================================
 */

#define NYL_STATUS_SUCCESS                0u
#define NYL_STATUS_CRC_FAIL               1u
#define NYL_STATUS_LIMIT                  2u
#define NYL_STATUS_STALL                  3u
#define NYL_STATUS_ABORTED                4u
#define NYL_STATUS_PARITY_ERROR           5u
#define NYL_STATUS_INPUT_ERROR            6u

#define NYL_MEM_NONE                      0u
#define NYL_MEM_POSTERIOR                 1u
#define NYL_MEM_SIGN                      2u
#define NYL_MEM_MAGNITUDE                 3u
#define NYL_MEM_Q_FIFO                    4u
#define NYL_MEM_CODE_A                    5u
#define NYL_MEM_CODE_B                    6u

#endif /* NYL_REGS_H */
