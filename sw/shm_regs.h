/* =============================================================================
 * shm_regs.h
 * Register map, memory formats and status codes
 * =============================================================================
 */

#ifndef SHM_REGS_H
#define SHM_REGS_H

/* =============================================================================
 * Access types
 * =============================================================================
 */

#define SHM_ACCESS_RO  0u
#define SHM_ACCESS_RW  1u
#define SHM_ACCESS_W1C 2u

/* =============================================================================
 * Global registers
 * =============================================================================
 */

#define SHM_REG_ID                  0x000u
#define SHM_REG_ID_ACCESS           SHM_ACCESS_RO
#define SHM_REG_ID_RESET            0x53484D53u

#define SHM_REG_BUILD               0x004u
#define SHM_REG_BUILD_ACCESS        SHM_ACCESS_RO
#define SHM_REG_BUILD_RESET_LARGE   0x00082002u
#define SHM_REG_BUILD_RESET_SMALL   0x00080801u
#define SHM_BUILD_ENGINES_SHIFT     0u
#define SHM_BUILD_ENGINES_MASK      0x0000000Fu
#define SHM_BUILD_FG_ELEMENTS_SHIFT 8u
#define SHM_BUILD_FG_ELEMENTS_MASK  0x0000FF00u
#define SHM_BUILD_PATHS_SHIFT       16u
#define SHM_BUILD_PATHS_MASK        0x000F0000u

#define SHM_REG_CTRL                0x008u
#define SHM_REG_CTRL_ACCESS         SHM_ACCESS_RW
#define SHM_REG_CTRL_RESET          0x0u
#define SHM_CTRL_EN_SHIFT           0u
#define SHM_CTRL_EN_MASK            0x00000001u

#define SHM_REG_STATUS              0x00Cu
#define SHM_REG_STATUS_ACCESS       SHM_ACCESS_RO
#define SHM_REG_STATUS_RESET        0x1u
#define SHM_STATUS_IDLE_SHIFT       0u
#define SHM_STATUS_IDLE_MASK        0x00000001u

#define SHM_REG_IRQ_STATUS          0x010u
#define SHM_REG_IRQ_STATUS_ACCESS   SHM_ACCESS_W1C
#define SHM_REG_IRQ_STATUS_RESET    0x0u
#define SHM_IRQ_STATUS_CPL_SHIFT    0u
#define SHM_IRQ_STATUS_CPL_MASK     0x00000001u
#define SHM_IRQ_STATUS_ERR_SHIFT    1u
#define SHM_IRQ_STATUS_ERR_MASK     0x00000002u
#define SHM_IRQ_STATUS_ABORT_SHIFT  2u
#define SHM_IRQ_STATUS_ABORT_MASK   0x00000004u

#define SHM_REG_IRQ_ENABLE          0x014u
#define SHM_REG_IRQ_ENABLE_ACCESS   SHM_ACCESS_RW
#define SHM_REG_IRQ_ENABLE_RESET    0x0u
#define SHM_IRQ_ENABLE_CPL_SHIFT    0u
#define SHM_IRQ_ENABLE_CPL_MASK     0x00000001u
#define SHM_IRQ_ENABLE_ERR_SHIFT    1u
#define SHM_IRQ_ENABLE_ERR_MASK     0x00000002u
#define SHM_IRQ_ENABLE_ABORT_SHIFT  2u
#define SHM_IRQ_ENABLE_ABORT_MASK   0x00000004u

#define SHM_REG_COAL_COUNT                0x018u
#define SHM_REG_COAL_COUNT_ACCESS         SHM_ACCESS_RW
#define SHM_REG_COAL_COUNT_RESET          0x1u
#define SHM_COAL_COUNT_COMPLETIONS_SHIFT  0u
#define SHM_COAL_COUNT_COMPLETIONS_MASK   0x0000FFFFu

#define SHM_REG_COAL_TIMER          0x01Cu
#define SHM_REG_COAL_TIMER_ACCESS   SHM_ACCESS_RW
#define SHM_REG_COAL_TIMER_RESET    0x0u
#define SHM_COAL_TIMER_CYCLES_SHIFT 0u
#define SHM_COAL_TIMER_CYCLES_MASK  0x00FFFFFFu

#define SHM_REG_ERR_STATUS          0x020u
#define SHM_REG_ERR_STATUS_ACCESS   SHM_ACCESS_W1C
#define SHM_REG_ERR_STATUS_RESET    0x0u
#define SHM_ERR_STATUS_CPL_WR_SHIFT 0u
#define SHM_ERR_STATUS_CPL_WR_MASK  0x00000001u
#define SHM_ERR_STATUS_DESC_SHIFT   4u
#define SHM_ERR_STATUS_DESC_MASK    0x000000F0u

#define SHM_REG_ERR_ADDR            0x024u
#define SHM_REG_ERR_ADDR_ACCESS     SHM_ACCESS_RO
#define SHM_REG_ERR_ADDR_RESET      0x0u

#define SHM_REG_VERSION                     0x028u
#define SHM_REG_VERSION_ACCESS              SHM_ACCESS_RO
#define SHM_REG_VERSION_RESET               0x00010001u
#define SHM_VERSION_MAJOR_RELEASE_SHIFT     16u
#define SHM_VERSION_MAJOR_RELEASE_MASK      0xFFFF0000u
#define SHM_VERSION_MINOR_RELEASE_SHIFT     0u
#define SHM_VERSION_MINOR_RELEASE_MASK      0x0000FFFFu

/* =============================================================================
 * Descriptor ring registers, offsets within the block of ring r
 * =============================================================================
 */

#define SHM_RING_BLOCK              0x100u
#define SHM_RING_STRIDE             0x20u
#define SHM_RING_REG(r, reg)        (SHM_RING_BLOCK + (r) * SHM_RING_STRIDE + (reg))

#define SHM_RING_SEARCH             0u
#define SHM_RING_PBCH               1u
#define SHM_RING_UCI                2u
#define SHM_RING_MAINT              3u

#define SHM_REG_RING_BASE                  0x00u
#define SHM_REG_RING_BASE_ACCESS           SHM_ACCESS_RW
#define SHM_REG_RING_BASE_RESET            0x0u
#define SHM_RING_BASE_BASE_ADDRESS_SHIFT   6u
#define SHM_RING_BASE_BASE_ADDRESS_MASK    0xFFFFFFC0u

#define SHM_REG_RING_SIZE           0x04u
#define SHM_REG_RING_SIZE_ACCESS    SHM_ACCESS_RW
#define SHM_REG_RING_SIZE_RESET     0x1u
#define SHM_RING_SIZE_LOG2_SHIFT    0u
#define SHM_RING_SIZE_LOG2_MASK     0x0000000Fu

#define SHM_REG_RING_PROD                    0x08u
#define SHM_REG_RING_PROD_ACCESS             SHM_ACCESS_RW
#define SHM_REG_RING_PROD_RESET              0x0u
#define SHM_RING_PROD_PRODUCER_INDEX_SHIFT   0u
#define SHM_RING_PROD_PRODUCER_INDEX_MASK    0x0000FFFFu

#define SHM_REG_RING_CONS                    0x0Cu
#define SHM_REG_RING_CONS_ACCESS             SHM_ACCESS_RO
#define SHM_REG_RING_CONS_RESET              0x0u
#define SHM_RING_CONS_CONSUMER_INDEX_SHIFT   0u
#define SHM_RING_CONS_CONSUMER_INDEX_MASK    0x0000FFFFu

#define SHM_REG_RING_CTRL           0x10u
#define SHM_REG_RING_CTRL_ACCESS    SHM_ACCESS_RW
#define SHM_REG_RING_CTRL_RESET     0x0u
#define SHM_RING_CTRL_EN_SHIFT      0u
#define SHM_RING_CTRL_EN_MASK       0x00000001u
#define SHM_RING_CTRL_PRIO_SHIFT    4u
#define SHM_RING_CTRL_PRIO_MASK     0x00000030u
#define SHM_RING_CTRL_ABORT_SHIFT   8u
#define SHM_RING_CTRL_ABORT_MASK    0x00000100u

#define SHM_REG_RING_STAT              0x14u
#define SHM_REG_RING_STAT_ACCESS       SHM_ACCESS_W1C
#define SHM_REG_RING_STAT_RESET        0x0u
#define SHM_RING_STAT_STOPPED_SHIFT    0u
#define SHM_RING_STAT_STOPPED_MASK     0x00000001u
#define SHM_RING_STAT_ABORTING_SHIFT   1u
#define SHM_RING_STAT_ABORTING_MASK    0x00000002u
#define SHM_RING_STAT_ABORT_DONE_SHIFT 2u
#define SHM_RING_STAT_ABORT_DONE_MASK  0x00000004u

/* =============================================================================
 * Completion ring registers
 * =============================================================================
 */

#define SHM_REG_CPL_BASE                  0x200u
#define SHM_REG_CPL_BASE_ACCESS           SHM_ACCESS_RW
#define SHM_REG_CPL_BASE_RESET            0x0u
#define SHM_CPL_BASE_BASE_ADDRESS_SHIFT   4u
#define SHM_CPL_BASE_BASE_ADDRESS_MASK    0xFFFFFFF0u

#define SHM_REG_CPL_SIZE            0x204u
#define SHM_REG_CPL_SIZE_ACCESS     SHM_ACCESS_RW
#define SHM_REG_CPL_SIZE_RESET      0x1u
#define SHM_CPL_SIZE_LOG2_SHIFT     0u
#define SHM_CPL_SIZE_LOG2_MASK      0x0000000Fu

#define SHM_REG_CPL_PROD                    0x208u
#define SHM_REG_CPL_PROD_ACCESS             SHM_ACCESS_RO
#define SHM_REG_CPL_PROD_RESET              0x0u
#define SHM_CPL_PROD_PRODUCER_INDEX_SHIFT   0u
#define SHM_CPL_PROD_PRODUCER_INDEX_MASK    0x0000FFFFu

#define SHM_REG_CPL_CONS                    0x20Cu
#define SHM_REG_CPL_CONS_ACCESS             SHM_ACCESS_RW
#define SHM_REG_CPL_CONS_RESET              0x0u
#define SHM_CPL_CONS_CONSUMER_INDEX_SHIFT   0u
#define SHM_CPL_CONS_CONSUMER_INDEX_MASK    0x0000FFFFu

#define SHM_REG_CPL_CTRL            0x210u
#define SHM_REG_CPL_CTRL_ACCESS     SHM_ACCESS_RW
#define SHM_REG_CPL_CTRL_RESET      0x0u
#define SHM_CPL_CTRL_EN_SHIFT       0u
#define SHM_CPL_CTRL_EN_MASK        0x00000001u

#define SHM_REG_CPL_STAT              0x214u
#define SHM_REG_CPL_STAT_ACCESS       SHM_ACCESS_W1C
#define SHM_REG_CPL_STAT_RESET        0x0u
#define SHM_CPL_STAT_STOPPED_SHIFT    0u
#define SHM_CPL_STAT_STOPPED_MASK     0x00000001u

/* =============================================================================
 * Engine counters, offsets within the block of engine e
 * =============================================================================
 */

#define SHM_ENG_BLOCK               0x300u
#define SHM_ENG_STRIDE              0x10u
#define SHM_ENG_REG(e, reg)         (SHM_ENG_BLOCK + (e) * SHM_ENG_STRIDE + (reg))

#define SHM_REG_ENG_BUSY            0x00u
#define SHM_REG_ENG_BUSY_ACCESS     SHM_ACCESS_RO
#define SHM_REG_ENG_BUSY_RESET      0x0u

#define SHM_REG_ENG_JOBS            0x04u
#define SHM_REG_ENG_JOBS_ACCESS     SHM_ACCESS_RO
#define SHM_REG_ENG_JOBS_RESET      0x0u

#define SHM_REG_ENG_EARLY           0x08u
#define SHM_REG_ENG_EARLY_ACCESS    SHM_ACCESS_RO
#define SHM_REG_ENG_EARLY_RESET     0x0u

#define SHM_REG_ENG_MOVED           0x0Cu
#define SHM_REG_ENG_MOVED_ACCESS    SHM_ACCESS_RO
#define SHM_REG_ENG_MOVED_RESET     0x0u

/* =============================================================================
 * Descriptor
 * =============================================================================
 */

#define SHM_DESC_BYTES              64u

#define SHM_DESC_TYPE_SEARCH        0x01u
#define SHM_DESC_TYPE_PBCH          0x02u
#define SHM_DESC_TYPE_UCI           0x03u
#define SHM_DESC_TYPE_NOP           0x10u
#define SHM_DESC_TYPE_FENCE         0x11u

#define SHM_DESC_TYPE_WORD                      0u
#define SHM_DESC_TYPE_SHIFT                     0u
#define SHM_DESC_TYPE_MASK                      0x000000FFu
#define SHM_DESC_COOKIE_WORD                    1u
#define SHM_DESC_COOKIE_SHIFT                   0u
#define SHM_DESC_COOKIE_MASK                    0xFFFFFFFFu
#define SHM_DESC_CANDIDATE_TABLE_ADDRESS_WORD   2u
#define SHM_DESC_CANDIDATE_TABLE_ADDRESS_SHIFT  0u
#define SHM_DESC_CANDIDATE_TABLE_ADDRESS_MASK   0xFFFFFFFFu
#define SHM_DESC_CANDIDATE_COUNT_WORD           3u
#define SHM_DESC_CANDIDATE_COUNT_SHIFT          0u
#define SHM_DESC_CANDIDATE_COUNT_MASK           0x000000FFu
#define SHM_DESC_LIST_SIZE_CODE_WORD            3u
#define SHM_DESC_LIST_SIZE_CODE_SHIFT           8u
#define SHM_DESC_LIST_SIZE_CODE_MASK            0x00000300u
#define SHM_DESC_EE_DIS_WORD                    3u
#define SHM_DESC_EE_DIS_SHIFT                   12u
#define SHM_DESC_EE_DIS_MASK                    0x00001000u
#define SHM_DESC_FAST_DIS_WORD                  3u
#define SHM_DESC_FAST_DIS_SHIFT                 13u
#define SHM_DESC_FAST_DIS_MASK                  0x00002000u
#define SHM_DESC_METRIC_LIMIT_WORD              3u
#define SHM_DESC_METRIC_LIMIT_SHIFT             16u
#define SHM_DESC_METRIC_LIMIT_MASK              0xFFFF0000u
#define SHM_DESC_HIT_BUFFER_ADDRESS_WORD        4u
#define SHM_DESC_HIT_BUFFER_ADDRESS_SHIFT       0u
#define SHM_DESC_HIT_BUFFER_ADDRESS_MASK        0xFFFFFFFFu
#define SHM_DESC_HIT_BUFFER_CAPACITY_WORD       5u
#define SHM_DESC_HIT_BUFFER_CAPACITY_SHIFT      0u
#define SHM_DESC_HIT_BUFFER_CAPACITY_MASK       0x0000FFFFu
#define SHM_DESC_DCI_SIZES_WORD                 6u
#define SHM_DESC_DCI_SIZES_SHIFT                0u
#define SHM_DESC_DCI_SIZES_MASK                 0xFFFFFFFFu
#define SHM_DESC_RNTI_ENABLE_WORD               7u
#define SHM_DESC_RNTI_ENABLE_SHIFT              0u
#define SHM_DESC_RNTI_ENABLE_MASK               0x0000000Fu
#define SHM_DESC_RNTI0_WORD                     8u
#define SHM_DESC_RNTI0_SHIFT                    0u
#define SHM_DESC_RNTI0_MASK                     0x0000FFFFu
#define SHM_DESC_RNTI1_WORD                     8u
#define SHM_DESC_RNTI1_SHIFT                    16u
#define SHM_DESC_RNTI1_MASK                     0xFFFF0000u
#define SHM_DESC_RNTI2_WORD                     9u
#define SHM_DESC_RNTI2_SHIFT                    0u
#define SHM_DESC_RNTI2_MASK                     0x0000FFFFu
#define SHM_DESC_RNTI3_WORD                     9u
#define SHM_DESC_RNTI3_SHIFT                    16u
#define SHM_DESC_RNTI3_MASK                     0xFFFF0000u

/* PBCH descriptor, with word 3 laid out as in the search set */
#define SHM_DESC_LLR_ADDRESS_WORD               2u
#define SHM_DESC_LLR_ADDRESS_SHIFT              0u
#define SHM_DESC_LLR_ADDRESS_MASK               0xFFFFFFFFu
#define SHM_DESC_E_WORD                         4u
#define SHM_DESC_E_SHIFT                        0u
#define SHM_DESC_E_MASK                         0x00003FFFu
#define SHM_DESC_CELL_IDENTITY_NID_WORD         5u
#define SHM_DESC_CELL_IDENTITY_NID_SHIFT        0u
#define SHM_DESC_CELL_IDENTITY_NID_MASK         0x000003FFu
#define SHM_DESC_LMAX_WORD                      5u
#define SHM_DESC_LMAX_SHIFT                     16u
#define SHM_DESC_LMAX_MASK                      0x00FF0000u
#define SHM_DESC_RESULT_ADDRESS_WORD            6u
#define SHM_DESC_RESULT_ADDRESS_SHIFT           0u
#define SHM_DESC_RESULT_ADDRESS_MASK            0xFFFFFFFFu

#define SHM_PBCH_E                              864u
#define SHM_PBCH_CELL_ID_MAX                    1007u

/* UCI encode descriptor, with E in word 4 as in the PBCH descriptor */
#define SHM_DESC_PAYLOAD_ADDRESS_WORD           2u
#define SHM_DESC_PAYLOAD_ADDRESS_SHIFT          0u
#define SHM_DESC_PAYLOAD_ADDRESS_MASK           0xFFFFFFFFu
#define SHM_DESC_A_WORD                         3u
#define SHM_DESC_A_SHIFT                        0u
#define SHM_DESC_A_MASK                         0x000007FFu
#define SHM_DESC_OUTPUT_ADDRESS_WORD            5u
#define SHM_DESC_OUTPUT_ADDRESS_SHIFT           0u
#define SHM_DESC_OUTPUT_ADDRESS_MASK            0xFFFFFFFFu

#define SHM_UCI_A_MIN                           12u
#define SHM_UCI_A_MAX                           1706u
#define SHM_UCI_E_MAX                           8192u

/* =============================================================================
 * Candidate entry
 * =============================================================================
 */

#define SHM_CAND_BYTES              16u

#define SHM_CAND_LLR_ADDRESS_WORD   0u
#define SHM_CAND_LLR_ADDRESS_SHIFT  0u
#define SHM_CAND_LLR_ADDRESS_MASK   0xFFFFFFFFu
#define SHM_CAND_E_WORD             1u
#define SHM_CAND_E_SHIFT            0u
#define SHM_CAND_E_MASK             0x00003FFFu
#define SHM_CAND_SIZE_MASK_WORD     1u
#define SHM_CAND_SIZE_MASK_SHIFT    16u
#define SHM_CAND_SIZE_MASK_MASK     0x000F0000u

/* =============================================================================
 * Hit record
 * =============================================================================
 */

#define SHM_HIT_BYTES                   32u

#define SHM_HIT_CANDIDATE_INDEX_WORD    0u
#define SHM_HIT_CANDIDATE_INDEX_SHIFT   0u
#define SHM_HIT_CANDIDATE_INDEX_MASK    0x000000FFu
#define SHM_HIT_SIZE_INDEX_WORD         0u
#define SHM_HIT_SIZE_INDEX_SHIFT        8u
#define SHM_HIT_SIZE_INDEX_MASK         0x00000300u
#define SHM_HIT_RNTI_INDEX_WORD         0u
#define SHM_HIT_RNTI_INDEX_SHIFT        10u
#define SHM_HIT_RNTI_INDEX_MASK         0x00000C00u
#define SHM_HIT_RNTI_VALUE_WORD         0u
#define SHM_HIT_RNTI_VALUE_SHIFT        16u
#define SHM_HIT_RNTI_VALUE_MASK         0xFFFF0000u
#define SHM_HIT_PATH_METRIC_WORD        1u
#define SHM_HIT_PATH_METRIC_SHIFT       0u
#define SHM_HIT_PATH_METRIC_MASK        0x0000FFFFu
#define SHM_HIT_A_WORD                  1u
#define SHM_HIT_A_SHIFT                 16u
#define SHM_HIT_A_MASK                  0x00FF0000u
#define SHM_HIT_PAYLOAD_WORD            2u
#define SHM_HIT_PAYLOAD_WORDS           5u

/* =============================================================================
 * Completion record
 * =============================================================================
 */

#define SHM_CPL_REC_BYTES                          16u

#define SHM_CPL_REC_COOKIE_WORD                    0u
#define SHM_CPL_REC_COOKIE_SHIFT                   0u
#define SHM_CPL_REC_COOKIE_MASK                    0xFFFFFFFFu
#define SHM_CPL_REC_DESCRIPTOR_INDEX_WORD          1u
#define SHM_CPL_REC_DESCRIPTOR_INDEX_SHIFT         0u
#define SHM_CPL_REC_DESCRIPTOR_INDEX_MASK          0x0000FFFFu
#define SHM_CPL_REC_RING_WORD                      1u
#define SHM_CPL_REC_RING_SHIFT                     16u
#define SHM_CPL_REC_RING_MASK                      0x00030000u
#define SHM_CPL_REC_COOKIE_VALID_WORD              1u
#define SHM_CPL_REC_COOKIE_VALID_SHIFT             30u
#define SHM_CPL_REC_COOKIE_VALID_MASK              0x40000000u
#define SHM_CPL_REC_PHASE_WORD                     1u
#define SHM_CPL_REC_PHASE_SHIFT                    31u
#define SHM_CPL_REC_PHASE_MASK                     0x80000000u
#define SHM_CPL_REC_STATUS_WORD                    2u
#define SHM_CPL_REC_STATUS_SHIFT                   0u
#define SHM_CPL_REC_STATUS_MASK                    0x000000FFu
#define SHM_CPL_REC_RESULT_COUNT_WORD              2u
#define SHM_CPL_REC_RESULT_COUNT_SHIFT             16u
#define SHM_CPL_REC_RESULT_COUNT_MASK              0xFFFF0000u
#define SHM_CPL_REC_SKIPPED_COUNT_WORD             3u
#define SHM_CPL_REC_SKIPPED_COUNT_SHIFT            0u
#define SHM_CPL_REC_SKIPPED_COUNT_MASK             0x0000FFFFu
#define SHM_CPL_REC_FAILING_CANDIDATE_INDEX_WORD   3u
#define SHM_CPL_REC_FAILING_CANDIDATE_INDEX_SHIFT  16u
#define SHM_CPL_REC_FAILING_CANDIDATE_INDEX_MASK   0x00FF0000u

/* =============================================================================
 * PBCH result record
 * =============================================================================
 */

#define SHM_PBCH_REC_BYTES                      16u

#define SHM_PBCH_REC_BCH_TRANSPORT_BLOCK_WORD   0u
#define SHM_PBCH_REC_BCH_TRANSPORT_BLOCK_SHIFT  0u
#define SHM_PBCH_REC_BCH_TRANSPORT_BLOCK_MASK   0x00FFFFFFu
#define SHM_PBCH_REC_SFN_BITS_WORD              1u
#define SHM_PBCH_REC_SFN_BITS_SHIFT             0u
#define SHM_PBCH_REC_SFN_BITS_MASK              0x0000000Fu
#define SHM_PBCH_REC_HALFFRAME_BIT_WORD         1u
#define SHM_PBCH_REC_HALFFRAME_BIT_SHIFT        4u
#define SHM_PBCH_REC_HALFFRAME_BIT_MASK         0x00000010u
#define SHM_PBCH_REC_ABAR29_31_WORD             1u
#define SHM_PBCH_REC_ABAR29_31_SHIFT            5u
#define SHM_PBCH_REC_ABAR29_31_MASK             0x000000E0u
#define SHM_PBCH_REC_HIT_WORD                   1u
#define SHM_PBCH_REC_HIT_SHIFT                  8u
#define SHM_PBCH_REC_HIT_MASK                   0x00000100u
#define SHM_PBCH_REC_EARLY_EXIT_WORD            1u
#define SHM_PBCH_REC_EARLY_EXIT_SHIFT           9u
#define SHM_PBCH_REC_EARLY_EXIT_MASK            0x00000200u
#define SHM_PBCH_REC_PATH_METRIC_WORD           1u
#define SHM_PBCH_REC_PATH_METRIC_SHIFT          16u
#define SHM_PBCH_REC_PATH_METRIC_MASK           0xFFFF0000u

/* =============================================================================
 * Status codes
 * =============================================================================
 */

#define SHM_STATUS_OK               0x00u
#define SHM_STATUS_OVERFLOW         0x01u
#define SHM_STATUS_PARAM_ERR        0x10u
#define SHM_STATUS_DESC_ERR         0x11u
#define SHM_STATUS_READ_ERR         0x12u
#define SHM_STATUS_WRITE_ERR        0x13u
#define SHM_STATUS_ABORTED          0x14u

#endif /* SHM_REGS_H */
