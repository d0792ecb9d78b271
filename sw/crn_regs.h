/* =============================================================================
 * crn_regs.h : Cornet-RFM register offsets, fields and reset values
 * =============================================================================
 */

#ifndef CRN_REGS_H
#define CRN_REGS_H

/* -----------------------------------------------------------------------------
 * Geometry
 * -----------------------------------------------------------------------------
 */
#define CRN_NUM_RANKS                         4u
#define CRN_NUM_ERRORS                        6u

/* -----------------------------------------------------------------------------
 * Register offsets
 * -----------------------------------------------------------------------------
 * Byte offsets from the block base. Every register is 32 bits wide and must be
 * accessed as a whole aligned word.
 */
#define CRN_CTRL_OFFSET                       0x000u
#define CRN_RANK_EN_OFFSET                    0x004u
#define CRN_IRQ_EN_OFFSET                     0x008u
#define CRN_ERR_STATUS_OFFSET                 0x00Cu
#define CRN_TREFI_OFFSET                      0x010u
#define CRN_TRFC_OFFSET                       0x014u
#define CRN_TRFM_OFFSET                       0x018u
#define CRN_TVRR_OFFSET                       0x01Cu
#define CRN_CREDIT_OFFSET                     0x020u
#define CRN_MODE_OFFSET                       0x024u
#define CRN_RAA_TH_OFFSET                     0x028u
#define CRN_RAA_DEC_OFFSET                    0x02Cu
#define CRN_TRK_CFG_OFFSET                    0x030u
#define CRN_ROW_MAX_OFFSET                    0x034u
#define CRN_ERR_CAPTURE_OFFSET(e)             (0x040u + 0x4u * (unsigned)(e))
#define CRN_BUILD_OFFSET                      0x0F8u
#define CRN_ID_OFFSET                         0x0FCu
#define CRN_RANK_STATUS_OFFSET(r)             (0x100u + 0x20u * (unsigned)(r))
#define CRN_REF_COUNT_OFFSET(r)               (0x104u + 0x20u * (unsigned)(r))
#define CRN_RFM_COUNT_OFFSET(r)               (0x108u + 0x20u * (unsigned)(r))
#define CRN_VRR_COUNT_OFFSET(r)               (0x10Cu + 0x20u * (unsigned)(r))

/* -----------------------------------------------------------------------------
 * Reset values
 * -----------------------------------------------------------------------------
 */
#define CRN_CTRL_RESET                        0x00000000u
#define CRN_RANK_EN_RESET                     0x00000000u
#define CRN_IRQ_EN_RESET                      0x00000000u
#define CRN_ERR_STATUS_RESET                  0x00000000u
#define CRN_TREFI_RESET                       0x000EA000u
#define CRN_TRFC_RESET                        0x003F00A8u
#define CRN_TRFM_RESET                        0x003F00A8u
#define CRN_TVRR_RESET                        0x00000017u
#define CRN_CREDIT_RESET                      0x00000C44u
#define CRN_MODE_RESET                        0x00000000u
#define CRN_RAA_TH_RESET                      0x00C00040u
#define CRN_RAA_DEC_RESET                     0x00400040u
#define CRN_TRK_CFG_RESET                     0x02020040u
#define CRN_ROW_MAX_RESET                     0x0003FFFFu
#define CRN_ERR_CAPTURE_RESET                 0x00000000u
#define CRN_BUILD_RESET_BASE                  0x00000000u
#define CRN_BUILD_RESET_TRACKER               0x00000001u
#define CRN_ID_RESET                          0x43524E31u
#define CRN_RANK_STATUS_RESET                 0x00000000u
#define CRN_REF_COUNT_RESET                   0x00000000u
#define CRN_RFM_COUNT_RESET                   0x00000000u
#define CRN_VRR_COUNT_RESET                   0x00000000u

/* -----------------------------------------------------------------------------
 * Fields
 * -----------------------------------------------------------------------------
 * Masks are in place. Bits outside the fields read as zero and ignore writes.
 */

/* CTRL */
#define CRN_CTRL_COMMIT_SHIFT                 0u
#define CRN_CTRL_COMMIT_MASK                  0x00000001u
#define CRN_CTRL_COMMIT_PENDING_SHIFT         4u
#define CRN_CTRL_COMMIT_PENDING_MASK          0x000000F0u

/* RANK_EN */
#define CRN_RANK_EN_EN_SHIFT                  0u
#define CRN_RANK_EN_EN_MASK                   0x0000000Fu

/* IRQ_EN */
#define CRN_IRQ_EN_EN_SHIFT                   0u
#define CRN_IRQ_EN_EN_MASK                    0x0000003Fu

/* ERR_STATUS */
#define CRN_ERR_STATUS_ERR_SHIFT              0u
#define CRN_ERR_STATUS_ERR_MASK               0x0000003Fu

/* TREFI */
#define CRN_TREFI_TREFI_SHIFT                 0u
#define CRN_TREFI_TREFI_MASK                  0x00FFFFFFu

/* TRFC */
#define CRN_TRFC_TRFC_AB_SHIFT                0u
#define CRN_TRFC_TRFC_AB_MASK                 0x000003FFu
#define CRN_TRFC_TRFC_SB_SHIFT                16u
#define CRN_TRFC_TRFC_SB_MASK                 0x03FF0000u

/* TRFM */
#define CRN_TRFM_TRFM_AB_SHIFT                0u
#define CRN_TRFM_TRFM_AB_MASK                 0x000003FFu
#define CRN_TRFM_TRFM_SB_SHIFT                16u
#define CRN_TRFM_TRFM_SB_MASK                 0x03FF0000u

/* TVRR */
#define CRN_TVRR_TVRR_SHIFT                   0u
#define CRN_TVRR_TVRR_MASK                    0x000003FFu

/* CREDIT */
#define CRN_CREDIT_POSTPONE_MAX_SHIFT         0u
#define CRN_CREDIT_POSTPONE_MAX_MASK          0x00000007u
#define CRN_CREDIT_PULLIN_MAX_SHIFT           4u
#define CRN_CREDIT_PULLIN_MAX_MASK            0x00000070u
#define CRN_CREDIT_FORCE_LEVEL_SHIFT          8u
#define CRN_CREDIT_FORCE_LEVEL_MASK           0x00001F00u

/* MODE */
#define CRN_MODE_REF_PER_BANK_SHIFT           0u
#define CRN_MODE_REF_PER_BANK_MASK            0x00000001u
#define CRN_MODE_RFM_ALL_BANK_SHIFT           1u
#define CRN_MODE_RFM_ALL_BANK_MASK            0x00000002u
#define CRN_MODE_TRK_EN_SHIFT                 2u
#define CRN_MODE_TRK_EN_MASK                  0x00000004u

/* RAA_TH */
#define CRN_RAA_TH_RAA_IMT_SHIFT              0u
#define CRN_RAA_TH_RAA_IMT_MASK               0x000003FFu
#define CRN_RAA_TH_RAA_MMT_SHIFT              16u
#define CRN_RAA_TH_RAA_MMT_MASK               0x03FF0000u

/* RAA_DEC */
#define CRN_RAA_DEC_REF_DEC_SHIFT             0u
#define CRN_RAA_DEC_REF_DEC_MASK              0x000003FFu
#define CRN_RAA_DEC_RFM_DEC_SHIFT             16u
#define CRN_RAA_DEC_RFM_DEC_MASK              0x03FF0000u

/* TRK_CFG */
#define CRN_TRK_CFG_TRK_PERIOD_SHIFT          0u
#define CRN_TRK_CFG_TRK_PERIOD_MASK           0x000003FFu
#define CRN_TRK_CFG_BLAST_RADIUS_SHIFT        16u
#define CRN_TRK_CFG_BLAST_RADIUS_MASK         0x00070000u
#define CRN_TRK_CFG_TRK_GAP_SHIFT             24u
#define CRN_TRK_CFG_TRK_GAP_MASK              0xFF000000u

/* ROW_MAX */
#define CRN_ROW_MAX_ROW_MAX_SHIFT             0u
#define CRN_ROW_MAX_ROW_MAX_MASK              0x0003FFFFu

/* ERR_CAPTURE_e */
#define CRN_ERR_CAPTURE_ROW_SHIFT             0u
#define CRN_ERR_CAPTURE_ROW_MASK              0x0003FFFFu
#define CRN_ERR_CAPTURE_BANK_SHIFT            18u
#define CRN_ERR_CAPTURE_BANK_MASK             0x007C0000u
#define CRN_ERR_CAPTURE_RANK_SHIFT            23u
#define CRN_ERR_CAPTURE_RANK_MASK             0x01800000u
#define CRN_ERR_CAPTURE_LANE_SHIFT            25u
#define CRN_ERR_CAPTURE_LANE_MASK             0x02000000u

/* URGENT_LATE capture, command code in ROW bits 2:0 */
#define CRN_ERR_CAPTURE_CMD_SHIFT             0u
#define CRN_ERR_CAPTURE_CMD_MASK              0x00000007u

/* BUILD */
#define CRN_BUILD_TRACKER_SHIFT               0u
#define CRN_BUILD_TRACKER_MASK                0x00000001u

/* ID */
#define CRN_ID_ID_SHIFT                       0u
#define CRN_ID_ID_MASK                        0xFFFFFFFFu

/* RANK_STATUS_r */
#define CRN_RANK_STATUS_OWED_SHIFT            0u
#define CRN_RANK_STATUS_OWED_MASK             0x000000FFu
#define CRN_RANK_STATUS_ROUND_DONE_SHIFT      8u
#define CRN_RANK_STATUS_ROUND_DONE_MASK       0x00000F00u
#define CRN_RANK_STATUS_STATE_SHIFT           12u
#define CRN_RANK_STATUS_STATE_MASK            0x00007000u
#define CRN_RANK_STATUS_FORCED_SHIFT          15u
#define CRN_RANK_STATUS_FORCED_MASK           0x00008000u
#define CRN_RANK_STATUS_COMMIT_PENDING_SHIFT  16u
#define CRN_RANK_STATUS_COMMIT_PENDING_MASK   0x00010000u

/* REF_COUNT_r, RFM_COUNT_r, VRR_COUNT_r */
#define CRN_REF_COUNT_COUNT_SHIFT             0u
#define CRN_REF_COUNT_COUNT_MASK              0xFFFFFFFFu
#define CRN_RFM_COUNT_COUNT_SHIFT             0u
#define CRN_RFM_COUNT_COUNT_MASK              0xFFFFFFFFu
#define CRN_VRR_COUNT_COUNT_SHIFT             0u
#define CRN_VRR_COUNT_COUNT_MASK              0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Legal ranges of shadow fields
 * -----------------------------------------------------------------------------
 * A write that takes a field outside its range is refused with PSLVERR. Also
 * refused: FORCE_LEVEL above 4 * POSTPONE_MAX - 4, RAA_MMT not above RAA_IMT,
 * RFM_ALL_BANK with REF_PER_BANK, TRK_EN in the base build, and a write of
 * TREFI, TRFC, TRFM, TVRR or MODE that leaves the shadow set below the refresh
 * rule. Lower the windows before TREFI, and raise TREFI before the windows.
 */
#define CRN_WINDOW_MIN                        2u
#define CRN_POSTPONE_MAX_MIN                  2u
#define CRN_POSTPONE_MAX_MAX                  4u
#define CRN_PULLIN_MAX_MIN                    1u
#define CRN_PULLIN_MAX_MAX                    4u
#define CRN_FORCE_LEVEL_MIN                   1u
#define CRN_FORCE_LEVEL_MAX(postpone)         (4u * (unsigned)(postpone) - 4u)
#define CRN_RAA_IMT_MIN                       1u
#define CRN_TRK_PERIOD_MIN                    16u
#define CRN_BLAST_RADIUS_MIN                  1u
#define CRN_BLAST_RADIUS_MAX                  4u
#define CRN_TRK_GAP_MAX                       255u
#define CRN_ROW_MAX_MIN                       1u

/* Refresh rule: lowest TREFI for the largest of TRFC_AB, TRFM_AB, TRFM_SB and
 * TVRR, and in per-bank mode also for TRFC_SB */
#define CRN_URGENT_BUDGET                     384u
#define CRN_TREFI_MIN_WINDOW(window)          (512u * ((unsigned)(window) + 384u))
#define CRN_TREFI_MIN_PER_BANK(trfc_sb)       (512u * (4u * (unsigned)(trfc_sb) + 1536u))
#define CRN_TREFI_MIN                         CRN_TREFI_MIN_WINDOW(CRN_WINDOW_MIN)

/* TREFI fractional bits */
#define CRN_TREFI_FRAC_BITS                   8u

/* -----------------------------------------------------------------------------
 * Codes
 * -----------------------------------------------------------------------------
 */

/* ERR_STATUS, IRQ_EN and ERR_CAPTURE index */
#define CRN_ERR_ACT_BLOCKED                   0u
#define CRN_ERR_ACT_SAME_RANK                 1u
#define CRN_ERR_ACT_SPACING                   2u
#define CRN_ERR_ACT_RANK_OFF                  3u
#define CRN_ERR_LATE_REFRESH                  4u
#define CRN_ERR_URGENT_LATE                   5u

/* RANK_STATUS.STATE */
#define CRN_STATE_DISABLED                    0u
#define CRN_STATE_OPENING                     1u
#define CRN_STATE_ACTIVE                      2u
#define CRN_STATE_SETTLING                    3u
#define CRN_STATE_SELF_REFRESH                4u

/* Command codes, as in the URGENT_LATE capture */
#define CRN_CMD_REFAB                         0u
#define CRN_CMD_REFSB                         1u
#define CRN_CMD_RFMAB                         2u
#define CRN_CMD_RFMSB                         3u
#define CRN_CMD_VRR                           4u

/* ID value */
#define CRN_ID_VALUE                          0x43524E31u

#endif /* CRN_REGS_H */
