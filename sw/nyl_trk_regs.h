/* ============================================================================
 * nyl_trk_regs.h
 * Tracking engine register offsets, fields and codes
 * ============================================================================
 */

#ifndef NYL_TRK_REGS_H
#define NYL_TRK_REGS_H

/* Field masks are given in place, already shifted to their bit position. */

/* ============================================================================
 * Limits
 * ============================================================================
 */

#define NYL_TRK_ID_VALUE                  0x4E595401u
#define NYL_TRK_CONTEXTS                  256u
#define NYL_TRK_JOB_DEPTH                 8u
#define NYL_TRK_CPL_DEPTH                 8u
#define NYL_TRK_MAX_PLANES                3u
#define NYL_TRK_MAX_COLS                  152u
#define NYL_TRK_LEVELS                    7u
#define NYL_TRK_HARD_LEVEL                3u
#define NYL_TRK_LOOKUP_LATENCY            3u

/* ============================================================================
 * Register offsets
 * ============================================================================
 */

#define NYL_TRK_REG_ID                    0x000u
#define NYL_TRK_REG_CAPABILITY            0x004u
#define NYL_TRK_REG_JOB_CFG               0x010u
#define NYL_TRK_REG_JOB_LEVEL             0x014u
#define NYL_TRK_REG_JOB_SOFT0             0x018u
#define NYL_TRK_REG_JOB_SOFT1             0x01Cu
#define NYL_TRK_REG_SUBMIT                0x020u
#define NYL_TRK_REG_QUEUE_STATUS          0x024u
#define NYL_TRK_REG_ABORT                 0x028u
#define NYL_TRK_REG_CPL_HEAD0             0x030u
#define NYL_TRK_REG_CPL_HEAD1             0x034u
#define NYL_TRK_REG_CPL_HEAD2             0x038u
#define NYL_TRK_REG_CPL_POP               0x03Cu
#define NYL_TRK_REG_IRQ_STATUS            0x040u
#define NYL_TRK_REG_IRQ_ENABLE            0x044u
#define NYL_TRK_REG_ERR_STATUS            0x048u
#define NYL_TRK_REG_CTX_CMD               0x050u
#define NYL_TRK_REG_CTX_STATUS            0x054u
#define NYL_TRK_REG_CTX_WDATA0            0x058u
#define NYL_TRK_REG_CTX_WDATA1            0x05Cu
#define NYL_TRK_REG_CTX_RDATA0            0x060u
#define NYL_TRK_REG_CTX_RDATA1            0x064u

/* ============================================================================
 * CAPABILITY
 * ============================================================================
 */

#define NYL_TRK_CAPABILITY_CONTEXTS_SHIFT    0u
#define NYL_TRK_CAPABILITY_CONTEXTS_MASK     0x000001FFu
#define NYL_TRK_CAPABILITY_JOB_DEPTH_SHIFT   12u
#define NYL_TRK_CAPABILITY_JOB_DEPTH_MASK    0x0000F000u
#define NYL_TRK_CAPABILITY_CPL_DEPTH_SHIFT   16u
#define NYL_TRK_CAPABILITY_CPL_DEPTH_MASK    0x000F0000u
#define NYL_TRK_CAPABILITY_PLANES_SHIFT      20u
#define NYL_TRK_CAPABILITY_PLANES_MASK       0x00300000u
#define NYL_TRK_CAPABILITY_COLS_SHIFT        24u
#define NYL_TRK_CAPABILITY_COLS_MASK         0xFF000000u

/* ============================================================================
 * Job staging and submission
 * ============================================================================
 */

#define NYL_TRK_JOB_CFG_CTX_SHIFT            0u
#define NYL_TRK_JOB_CFG_CTX_MASK             0x000000FFu
#define NYL_TRK_JOB_CFG_PLANES_SHIFT         8u
#define NYL_TRK_JOB_CFG_PLANES_MASK          0x00000300u
#define NYL_TRK_JOB_CFG_UPDATE               0x00001000u
#define NYL_TRK_JOB_CFG_COLS_SHIFT           16u
#define NYL_TRK_JOB_CFG_COLS_MASK            0x00FF0000u

#define NYL_TRK_JOB_LEVEL_READ_OFFSET_SHIFT  0u
#define NYL_TRK_JOB_LEVEL_READ_OFFSET_MASK   0x000000FFu
#define NYL_TRK_JOB_LEVEL_MIN_ERR_SHIFT      8u
#define NYL_TRK_JOB_LEVEL_MIN_ERR_MASK       0x0000FF00u

/* Soft offset k (levels 0 to 2, then 4 to 6) sits in JOB_SOFT0 for k below 3
 * and in JOB_SOFT1 otherwise, in two's complement */
#define NYL_TRK_JOB_SOFT_REG(k)              ((k) < 3u ? NYL_TRK_REG_JOB_SOFT0 : NYL_TRK_REG_JOB_SOFT1)
#define NYL_TRK_JOB_SOFT_SHIFT(k)            (8u * ((k) % 3u))
#define NYL_TRK_JOB_SOFT_MASK(k)             (0xFFu << NYL_TRK_JOB_SOFT_SHIFT(k))

#define NYL_TRK_SUBMIT_TAG_SHIFT             0u
#define NYL_TRK_SUBMIT_TAG_MASK              0x000000FFu

#define NYL_TRK_QUEUE_STATUS_JOBS_SHIFT      0u
#define NYL_TRK_QUEUE_STATUS_JOBS_MASK       0x0000000Fu
#define NYL_TRK_QUEUE_STATUS_CPLS_SHIFT      8u
#define NYL_TRK_QUEUE_STATUS_CPLS_MASK       0x00000F00u
#define NYL_TRK_QUEUE_STATUS_JOB_FULL        0x00010000u
#define NYL_TRK_QUEUE_STATUS_CPL_EMPTY       0x00020000u

/* ============================================================================
 * Completion queue
 * ============================================================================
 */

#define NYL_TRK_CPL_HEAD0_TAG_SHIFT          0u
#define NYL_TRK_CPL_HEAD0_TAG_MASK           0x000000FFu
#define NYL_TRK_CPL_HEAD0_CTX_SHIFT          8u
#define NYL_TRK_CPL_HEAD0_CTX_MASK           0x0000FF00u
#define NYL_TRK_CPL_HEAD0_STATUS_SHIFT       16u
#define NYL_TRK_CPL_HEAD0_STATUS_MASK        0x00070000u
#define NYL_TRK_CPL_HEAD0_VALID              0x80000000u

#define NYL_TRK_CPL_HEAD1_E10_SHIFT          0u
#define NYL_TRK_CPL_HEAD1_E10_MASK           0x0000FFFFu
#define NYL_TRK_CPL_HEAD1_E01_SHIFT          16u
#define NYL_TRK_CPL_HEAD1_E01_MASK           0xFFFF0000u

/* Estimate and offset are 12-bit two's complement with 4 fractional bits */
#define NYL_TRK_CPL_HEAD2_ESTIMATE_SHIFT     0u
#define NYL_TRK_CPL_HEAD2_ESTIMATE_MASK      0x00000FFFu
#define NYL_TRK_CPL_HEAD2_OFFSET_SHIFT       16u
#define NYL_TRK_CPL_HEAD2_OFFSET_MASK        0x0FFF0000u

/* ============================================================================
 * Interrupt and errors
 * ============================================================================
 */

#define NYL_TRK_IRQ_CPL_READY                0x00000001u
#define NYL_TRK_IRQ_ERROR                    0x00000002u

#define NYL_TRK_ERR_SUBMIT_FULL              0x00000001u
#define NYL_TRK_ERR_SUBMIT_TAG               0x00000002u
#define NYL_TRK_ERR_SUBMIT_RANGE             0x00000004u
#define NYL_TRK_ERR_BAD_ACCESS               0x00000008u
#define NYL_TRK_ERR_UNKNOWN_FRAME            0x00000010u
#define NYL_TRK_ERR_POP_EMPTY                0x00000020u
#define NYL_TRK_ERR_CTX_BUSY                 0x00000040u
#define NYL_TRK_ERR_ALL                      0x0000007Fu

/* ============================================================================
 * Context commands
 * ============================================================================
 */

#define NYL_TRK_CTX_CMD_CTX_SHIFT            0u
#define NYL_TRK_CTX_CMD_CTX_MASK             0x000000FFu
#define NYL_TRK_CTX_CMD_WRITE                0x00000100u

#define NYL_TRK_CTX_STATUS_BUSY              0x00000001u
#define NYL_TRK_CTX_STATUS_INVALID           0x00000002u
#define NYL_TRK_CTX_STATUS_PERR              0x00000004u
#define NYL_TRK_CTX_STATUS_CTX_SHIFT         8u
#define NYL_TRK_CTX_STATUS_CTX_MASK          0x0000FF00u

/* ============================================================================
 * Context word
 * ============================================================================
 */

/* The 63-bit word is split at bit 31: bits 30:0 go to CTX_WDATA0 and
 * CTX_RDATA0, bits 62:31 to CTX_WDATA1 and CTX_RDATA1 */
#define NYL_TRK_CTX_WORD_BITS                63u
#define NYL_TRK_CTX_LOW_BITS                 31u
#define NYL_TRK_CTX_LOW_MASK                 0x7FFFFFFFu
#define NYL_TRK_CTX_LOW(word)                ((unsigned)((word) & NYL_TRK_CTX_LOW_MASK))
#define NYL_TRK_CTX_HIGH(word)               ((unsigned)((word) >> NYL_TRK_CTX_LOW_BITS))
#define NYL_TRK_CTX_JOIN(low, high)          \
  ((((unsigned long long)(high)) << NYL_TRK_CTX_LOW_BITS) | \
   ((unsigned long long)(low) & NYL_TRK_CTX_LOW_MASK))

#define NYL_TRK_CTX_LOWER_SHIFT              0u
#define NYL_TRK_CTX_LOWER_MASK               0x00000000000000FFull
#define NYL_TRK_CTX_UPPER_SHIFT              8u
#define NYL_TRK_CTX_UPPER_MASK               0x000000000000FF00ull
#define NYL_TRK_CTX_OFFSET_SHIFT             16u
#define NYL_TRK_CTX_OFFSET_MASK              0x000000000FFF0000ull
#define NYL_TRK_CTX_GAIN_SHIFT               28u
#define NYL_TRK_CTX_GAIN_MASK                0x0000000070000000ull
#define NYL_TRK_CTX_SIGMA_SHIFT              31u
#define NYL_TRK_CTX_SIGMA_MASK               0x000001FF80000000ull
#define NYL_TRK_CTX_MAX_STEP_SHIFT           41u
#define NYL_TRK_CTX_MAX_STEP_MASK            0x0001FE0000000000ull
#define NYL_TRK_CTX_PAGES_SHIFT              49u
#define NYL_TRK_CTX_PAGES_MASK               0x7FFE000000000000ull
#define NYL_TRK_CTX_PAGES_MAX                16383u

/* ============================================================================
 * Completion status codes
 * ============================================================================
 */

#define NYL_TRK_STATUS_UPDATED               0u
#define NYL_TRK_STATUS_CLEAN                 1u
#define NYL_TRK_STATUS_ONE_SIDED             2u
#define NYL_TRK_STATUS_NO_UPDATE             3u
#define NYL_TRK_STATUS_NO_CONTEXT            4u
#define NYL_TRK_STATUS_INPUT_ERROR           5u
#define NYL_TRK_STATUS_PARITY_ERROR          6u
#define NYL_TRK_STATUS_ABORTED               7u

#endif /* NYL_TRK_REGS_H */
