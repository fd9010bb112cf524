/* =============================================================================
 * nrc_regs.h : Nuoro-RDC register offsets and fields
 * ============================================================================= */

#ifndef NRC_REGS_H
#define NRC_REGS_H

/* Masks are in register position, so a field reads as (reg & MASK) >> SHIFT. */

/* =============================================================================
 * Offsets
 * ============================================================================= */
#define NRC_ID                0x000u
#define NRC_CTRL              0x004u
#define NRC_PHASE_PRESET      0x008u
#define NRC_DC_CTRL           0x00Cu
#define NRC_TARGET            0x010u
#define NRC_SYNC_PATTERN      0x014u
#define NRC_SYNC_CTRL         0x018u
#define NRC_SYNC_WIN          0x01Cu
#define NRC_SECTOR_BITS       0x020u
#define NRC_SPLIT_BITS        0x024u
#define NRC_ACQ_BITS          0x028u
#define NRC_PRE_TIMEOUT       0x02Cu
#define NRC_AGC_GAIN          0x030u
#define NRC_LOCK_WORDS        0x034u
#define NRC_LOCK_THRESH       0x038u
#define NRC_PHASE_ADJ         0x03Cu
#define NRC_EQ_TAP(i)         (0x040u + 4u * (unsigned)(i))
#define NRC_FREQ_TOL          0x068u
#define NRC_EQ_CTRL           0x06Cu
#define NRC_STATUS            0x080u
#define NRC_NCO_STEP          0x084u
#define NRC_VGA_DC            0x088u
#define NRC_FREQ_INT          0x08Cu
#define NRC_PACKETS           0x090u
#define NRC_BAD_PACKETS       0x094u
#define NRC_LOAD_PHASE        0x098u
#define NRC_LOAD_MAG          0x09Cu
#define NRC_IRQ_STATUS        0x0A0u
#define NRC_IRQ_ENABLE        0x0A4u
#define NRC_CAUSE_COUNT(c)    (0x0A8u + 4u * ((unsigned)(c) - 1u))
#define NRC_SV_CTRL           0x0C0u
#define NRC_SV_DROPS          0x0C4u
#define NRC_SV_MARK(k)        (0x0D0u + 4u * (unsigned)(k))
#define NRC_SV_BURST(k)       (0x0E0u + 4u * (unsigned)(k))
#define NRC_SV_PERIOD         0x0F0u
#define NRC_SV_PHASE_K        0x0F4u
#define NRC_SV_BURST_K        0x0F8u
#define NRC_ZONE_STEP(z)      (0x100u + 32u * (unsigned)(z))
#define NRC_ZONE_CFG(z)       (0x104u + 32u * (unsigned)(z))
#define NRC_ZONE_TONE(z)      (0x108u + 32u * (unsigned)(z))
#define NRC_ZONE_ACQ(z)       (0x10Cu + 32u * (unsigned)(z))
#define NRC_ZONE_TRK(z)       (0x110u + 32u * (unsigned)(z))
#define NRC_ZONE_THRESH(z)    (0x114u + 32u * (unsigned)(z))
#define NRC_ZONE_TARGET(z)    (0x118u + 32u * (unsigned)(z))
#define NRC_SV_WEIGHT(n)      (0x300u + 4u * (unsigned)(n))
#define NRC_SV_TEMPLATE(n)    (0x340u + 4u * (unsigned)(n))

#define NRC_EQ_TAP_COUNT      10u
#define NRC_ZONE_COUNT        16u
#define NRC_SV_MARK_COUNT     4u
#define NRC_SV_BURST_COUNT    4u
#define NRC_SV_WEIGHT_COUNT   16u
#define NRC_SV_TEMPLATE_COUNT 16u
#define NRC_CAUSE_COUNT_FIRST 1u
#define NRC_CAUSE_COUNT_LAST  6u

#define NRC_ID_VALUE          0x4E524443u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* CTRL */
#define NRC_CTRL_ZONE_SHIFT                 0u
#define NRC_CTRL_ZONE_MASK                  0x0000000Fu
#define NRC_CTRL_PRESET_MODE_SHIFT          4u
#define NRC_CTRL_PRESET_MODE_MASK           0x00000010u
#define NRC_CTRL_PRESET_ON_READ_SHIFT       5u
#define NRC_CTRL_PRESET_ON_READ_MASK        0x00000020u
#define NRC_CTRL_DC_EN_SHIFT                6u
#define NRC_CTRL_DC_EN_MASK                 0x00000040u
#define NRC_CTRL_AGC_EN_SHIFT               7u
#define NRC_CTRL_AGC_EN_MASK                0x00000080u
#define NRC_CTRL_ADAPT_EN_SHIFT             8u
#define NRC_CTRL_ADAPT_EN_MASK              0x00000100u
#define NRC_CTRL_POSTCODER_SHIFT            9u
#define NRC_CTRL_POSTCODER_MASK             0x00000600u

/* PHASE_PRESET, UQ0.16 of a bit */
#define NRC_PHASE_PRESET_VALUE_SHIFT        0u
#define NRC_PHASE_PRESET_VALUE_MASK         0x0000FFFFu

/* DC_CTRL */
#define NRC_DC_CTRL_SHIFT_SHIFT             0u
#define NRC_DC_CTRL_SHIFT_MASK              0x0000000Fu

/* TARGET, coefficients S2.0 */
#define NRC_TARGET_F0_SHIFT                 0u
#define NRC_TARGET_F0_MASK                  0x00000007u
#define NRC_TARGET_F1_SHIFT                 4u
#define NRC_TARGET_F1_MASK                  0x00000070u
#define NRC_TARGET_F2_SHIFT                 8u
#define NRC_TARGET_F2_MASK                  0x00000700u
#define NRC_TARGET_F3_SHIFT                 12u
#define NRC_TARGET_F3_MASK                  0x00007000u
#define NRC_TARGET_U_SHIFT                  16u
#define NRC_TARGET_U_MASK                   0x001F0000u

/* SYNC_PATTERN */
#define NRC_SYNC_PATTERN_VALUE_SHIFT        0u
#define NRC_SYNC_PATTERN_VALUE_MASK         0xFFFFFFFFu

/* SYNC_CTRL */
#define NRC_SYNC_CTRL_LENGTH_SHIFT          0u
#define NRC_SYNC_CTRL_LENGTH_MASK           0x0000003Fu
#define NRC_SYNC_CTRL_TOLERANCE_SHIFT       8u
#define NRC_SYNC_CTRL_TOLERANCE_MASK        0x00003F00u

/* SYNC_WIN */
#define NRC_SYNC_WIN_LO_SHIFT               0u
#define NRC_SYNC_WIN_LO_MASK                0x0000FFFFu
#define NRC_SYNC_WIN_HI_SHIFT               16u
#define NRC_SYNC_WIN_HI_MASK                0xFFFF0000u

/* SECTOR_BITS and SPLIT_BITS */
#define NRC_SECTOR_BITS_VALUE_SHIFT         0u
#define NRC_SECTOR_BITS_VALUE_MASK          0x000FFFFFu
#define NRC_SPLIT_BITS_VALUE_SHIFT          0u
#define NRC_SPLIT_BITS_VALUE_MASK           0x000FFFFFu

/* ACQ_BITS */
#define NRC_ACQ_BITS_VALUE_SHIFT            0u
#define NRC_ACQ_BITS_VALUE_MASK             0x0000FFFFu

/* PRE_TIMEOUT, correlation windows */
#define NRC_PRE_TIMEOUT_VALUE_SHIFT         0u
#define NRC_PRE_TIMEOUT_VALUE_MASK          0x000000FFu

/* AGC_GAIN, decision-directed gain KG, EG and tone gain KT, ET */
#define NRC_AGC_GAIN_KG_SHIFT               0u
#define NRC_AGC_GAIN_KG_MASK                0x000000FFu
#define NRC_AGC_GAIN_EG_SHIFT               8u
#define NRC_AGC_GAIN_EG_MASK                0x00001F00u
#define NRC_AGC_GAIN_KT_SHIFT               16u
#define NRC_AGC_GAIN_KT_MASK                0x00FF0000u
#define NRC_AGC_GAIN_ET_SHIFT               24u
#define NRC_AGC_GAIN_ET_MASK                0x1F000000u

/* LOCK_WORDS and LOCK_THRESH */
#define NRC_LOCK_WORDS_VALUE_SHIFT          0u
#define NRC_LOCK_WORDS_VALUE_MASK           0x000000FFu
#define NRC_LOCK_THRESH_VALUE_SHIFT         0u
#define NRC_LOCK_THRESH_VALUE_MASK          0x00FFFFFFu

/* PHASE_ADJ, UQ0.16 cycles */
#define NRC_PHASE_ADJ_VALUE_SHIFT           0u
#define NRC_PHASE_ADJ_VALUE_MASK            0x0000FFFFu

/* EQ_TAPi, S3.6, reads the live tap */
#define NRC_EQ_TAP_VALUE_SHIFT              0u
#define NRC_EQ_TAP_VALUE_MASK               0x000003FFu

/* FREQ_TOL, step LSB (2^-22) */
#define NRC_FREQ_TOL_VALUE_SHIFT            0u
#define NRC_FREQ_TOL_VALUE_MASK             0x0000FFFFu

/* EQ_CTRL, held tap MAIN (with MAIN + 1) and adaptation step shift */
#define NRC_EQ_CTRL_MAIN_SHIFT              0u
#define NRC_EQ_CTRL_MAIN_MASK               0x0000000Fu
#define NRC_EQ_CTRL_STEP_SHIFT              8u
#define NRC_EQ_CTRL_STEP_MASK               0x00000F00u

/* STATUS */
#define NRC_STATUS_ATTEMPT_SHIFT            0u
#define NRC_STATUS_ATTEMPT_MASK             0x00000001u
#define NRC_STATUS_PACKET_SHIFT             1u
#define NRC_STATUS_PACKET_MASK              0x00000002u
#define NRC_STATUS_HOLD_SHIFT               2u
#define NRC_STATUS_HOLD_MASK                0x00000004u
#define NRC_STATUS_ACQ_STATE_SHIFT          4u
#define NRC_STATUS_ACQ_STATE_MASK           0x00000070u
#define NRC_STATUS_FREQ_VALID_SHIFT         7u
#define NRC_STATUS_FREQ_VALID_MASK          0x00000080u
#define NRC_STATUS_LOAD_HELD_SHIFT          8u
#define NRC_STATUS_LOAD_HELD_MASK           0x00000100u
#define NRC_STATUS_LOAD_REFINED_SHIFT       9u
#define NRC_STATUS_LOAD_REFINED_MASK        0x00000200u
#define NRC_STATUS_DELAY_SHIFT              12u
#define NRC_STATUS_DELAY_MASK               0x0000F000u

/* STATUS.ACQ_STATE values */
#define NRC_ACQ_STATE_IDLE                  0u
#define NRC_ACQ_STATE_PRESET                1u
#define NRC_ACQ_STATE_SEARCH                2u
#define NRC_ACQ_STATE_LOAD                  3u
#define NRC_ACQ_STATE_ACQUIRE               4u
#define NRC_ACQ_STATE_TRACK                 5u
#define NRC_ACQ_STATE_WEDGE                 6u

/* NCO_STEP, UQ2.22 */
#define NRC_NCO_STEP_VALUE_SHIFT            0u
#define NRC_NCO_STEP_VALUE_MASK             0x00FFFFFFu

/* VGA_DC, DC estimate S5.10 */
#define NRC_VGA_DC_VGA_SHIFT                0u
#define NRC_VGA_DC_VGA_MASK                 0x000000FFu
#define NRC_VGA_DC_DC_SHIFT                 16u
#define NRC_VGA_DC_DC_MASK                  0xFFFF0000u

/* FREQ_INT, frequency integrator S1.30 */
#define NRC_FREQ_INT_VALUE_SHIFT            0u
#define NRC_FREQ_INT_VALUE_MASK             0xFFFFFFFFu

/* PACKETS and BAD_PACKETS */
#define NRC_PACKETS_VALUE_SHIFT             0u
#define NRC_PACKETS_VALUE_MASK              0xFFFFFFFFu
#define NRC_BAD_PACKETS_VALUE_SHIFT         0u
#define NRC_BAD_PACKETS_VALUE_MASK          0xFFFFFFFFu

/* LOAD_PHASE, UQ2.22, and LOAD_MAG */
#define NRC_LOAD_PHASE_VALUE_SHIFT          0u
#define NRC_LOAD_PHASE_VALUE_MASK           0x00FFFFFFu
#define NRC_LOAD_MAG_VALUE_SHIFT            0u
#define NRC_LOAD_MAG_VALUE_MASK             0x00FFFFFFu

/* IRQ_STATUS and IRQ_ENABLE, flags clear on a write of 1 */
#define NRC_IRQ_PACKET_SHIFT                0u
#define NRC_IRQ_PACKET_MASK                 0x00000001u
#define NRC_IRQ_BAD_SHIFT                   1u
#define NRC_IRQ_BAD_MASK                    0x00000002u
#define NRC_IRQ_OVERFLOW_SHIFT              2u
#define NRC_IRQ_OVERFLOW_MASK               0x00000004u
#define NRC_IRQ_LOCK_SHIFT                  3u
#define NRC_IRQ_LOCK_MASK                   0x00000008u
#define NRC_IRQ_SV_RESULT_SHIFT             4u
#define NRC_IRQ_SV_RESULT_MASK              0x00000010u
#define NRC_IRQ_SV_DROP_SHIFT               5u
#define NRC_IRQ_SV_DROP_MASK                0x00000020u
#define NRC_IRQ_ALL_MASK                    0x0000003Fu

/* CAUSE_COUNTc, wrapping count of bad packets with cause c */
#define NRC_CAUSE_COUNT_VALUE_SHIFT         0u
#define NRC_CAUSE_COUNT_VALUE_MASK          0xFFFFFFFFu

/* Error causes, the index c of CAUSE_COUNTc and TUSER[4:2] */
#define NRC_CAUSE_NONE                      0u
#define NRC_CAUSE_NO_PREAMBLE               1u
#define NRC_CAUSE_SYNC_MISS                 2u
#define NRC_CAUSE_READ_EARLY                3u
#define NRC_CAUSE_SERVO_EARLY               4u
#define NRC_CAUSE_LOSS_OF_LOCK              5u
#define NRC_CAUSE_OVERFLOW                  6u

/* SV_CTRL, SWAP reads 1 while pending, DROP clears on a write of 1 */
#define NRC_SV_CTRL_EN_SHIFT                0u
#define NRC_SV_CTRL_EN_MASK                 0x00000001u
#define NRC_SV_CTRL_SWAP_SHIFT              1u
#define NRC_SV_CTRL_SWAP_MASK               0x00000002u
#define NRC_SV_CTRL_ACTIVE_SHIFT            2u
#define NRC_SV_CTRL_ACTIVE_MASK             0x00000004u
#define NRC_SV_CTRL_DROP_SHIFT              3u
#define NRC_SV_CTRL_DROP_MASK               0x00000008u

/* SV_DROPS, wrapping count */
#define NRC_SV_DROPS_VALUE_SHIFT            0u
#define NRC_SV_DROPS_VALUE_MASK             0xFFFFFFFFu

/* SV_MARKk, clock-mark window */
#define NRC_SV_MARK_START_SHIFT             0u
#define NRC_SV_MARK_START_MASK              0x00001FFFu
#define NRC_SV_MARK_LENGTH_SHIFT            16u
#define NRC_SV_MARK_LENGTH_MASK             0x001F0000u

/* SV_BURSTk, burst window */
#define NRC_SV_BURST_START_SHIFT            0u
#define NRC_SV_BURST_START_MASK             0x00001FFFu
#define NRC_SV_BURST_LENGTH_SHIFT           16u
#define NRC_SV_BURST_LENGTH_MASK            0x07FF0000u

/* SV_PERIOD, SV_PHASE_K and SV_BURST_K, shadow bank */
#define NRC_SV_PERIOD_VALUE_SHIFT           0u
#define NRC_SV_PERIOD_VALUE_MASK            0x0000001Fu
#define NRC_SV_PHASE_K_VALUE_SHIFT          0u
#define NRC_SV_PHASE_K_VALUE_MASK           0x0000FFFFu
#define NRC_SV_BURST_K_VALUE_SHIFT          0u
#define NRC_SV_BURST_K_VALUE_MASK           0x0000FFFFu

/* ZONE_STEPz, UQ2.22 */
#define NRC_ZONE_STEP_VALUE_SHIFT           0u
#define NRC_ZONE_STEP_VALUE_MASK            0x00FFFFFFu

/* ZONE_CFGz */
#define NRC_ZONE_CFG_VGA_SHIFT              0u
#define NRC_ZONE_CFG_VGA_MASK               0x000000FFu
#define NRC_ZONE_CFG_WIN32_SHIFT            8u
#define NRC_ZONE_CFG_WIN32_MASK             0x00000100u
#define NRC_ZONE_CFG_WIN_COUNT_SHIFT        12u
#define NRC_ZONE_CFG_WIN_COUNT_MASK         0x0000F000u
#define NRC_ZONE_CFG_RES_COUNT_SHIFT        16u
#define NRC_ZONE_CFG_RES_COUNT_MASK         0x000F0000u
#define NRC_ZONE_CFG_DELAY_SHIFT            24u
#define NRC_ZONE_CFG_DELAY_MASK             0x0F000000u
#define NRC_ZONE_CFG_REFINE_SHIFT           28u
#define NRC_ZONE_CFG_REFINE_MASK            0x70000000u

/* ZONE_TONEz, TONE_INC in UQ0.24 cycles per sample */
#define NRC_ZONE_TONE_VALUE_SHIFT           0u
#define NRC_ZONE_TONE_VALUE_MASK            0x00FFFFFFu

/* ZONE_ACQz, acquisition gains, EP and EI in two's complement (-16 to 15) */
#define NRC_ZONE_ACQ_KP_SHIFT               0u
#define NRC_ZONE_ACQ_KP_MASK                0x000000FFu
#define NRC_ZONE_ACQ_EP_SHIFT               8u
#define NRC_ZONE_ACQ_EP_MASK                0x00001F00u
#define NRC_ZONE_ACQ_KI_SHIFT               16u
#define NRC_ZONE_ACQ_KI_MASK                0x00FF0000u
#define NRC_ZONE_ACQ_EI_SHIFT               24u
#define NRC_ZONE_ACQ_EI_MASK                0x1F000000u

/* ZONE_TRKz, tracking gains, EP and EI in two's complement (-16 to 15) */
#define NRC_ZONE_TRK_KP_SHIFT               0u
#define NRC_ZONE_TRK_KP_MASK                0x000000FFu
#define NRC_ZONE_TRK_EP_SHIFT               8u
#define NRC_ZONE_TRK_EP_MASK                0x00001F00u
#define NRC_ZONE_TRK_KI_SHIFT               16u
#define NRC_ZONE_TRK_KI_MASK                0x00FF0000u
#define NRC_ZONE_TRK_EI_SHIFT               24u
#define NRC_ZONE_TRK_EI_MASK                0x1F000000u

/* ZONE_THRESHz, PRE_THRESH, and ZONE_TARGETz, TONE_TARGET */
#define NRC_ZONE_THRESH_VALUE_SHIFT         0u
#define NRC_ZONE_THRESH_VALUE_MASK          0x00FFFFFFu
#define NRC_ZONE_TARGET_VALUE_SHIFT         0u
#define NRC_ZONE_TARGET_VALUE_MASK          0x00FFFFFFu

/* SV_WEIGHTn, S9.0, shadow bank */
#define NRC_SV_WEIGHT_VALUE_SHIFT           0u
#define NRC_SV_WEIGHT_VALUE_MASK            0x000003FFu

/* SV_TEMPLATEn, TI and TQ in S7.0, shadow bank */
#define NRC_SV_TEMPLATE_TI_SHIFT            0u
#define NRC_SV_TEMPLATE_TI_MASK             0x000000FFu
#define NRC_SV_TEMPLATE_TQ_SHIFT            16u
#define NRC_SV_TEMPLATE_TQ_MASK             0x00FF0000u

#endif /* NRC_REGS_H */
