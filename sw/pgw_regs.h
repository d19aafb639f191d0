/* Pungwe-CBT register map */

#ifndef PGW_REGS_H
#define PGW_REGS_H

/* Global registers */
#define PGW_ID                  0x0000u
#define PGW_BUILD               0x0004u
#define PGW_CTRL                0x0008u
#define PGW_ABORT               0x000Cu
#define PGW_IRQ_STATUS          0x0010u
#define PGW_IRQ_MASK            0x0014u
#define PGW_STEP_EN             0x0018u
#define PGW_TRIAL_CFG           0x001Cu
#define PGW_PAT_CFG             0x0020u
#define PGW_RETRY_CFG           0x0024u
#define PGW_CBT_CFG             0x0028u
#define PGW_VREF_CA_MAP         0x002Cu
#define PGW_VREF_DQ_MAP         0x0030u
#define PGW_HVREF_MAP           0x0034u
#define PGW_DEFAULT_CODE        0x0038u
#define PGW_BLACKOUT_LIMIT      0x003Cu
#define PGW_STEP_LIMIT          0x0040u
#define PGW_EYE_ROW_LO          0x0044u
#define PGW_EYE_ROW_HI          0x0048u
#define PGW_EYE_COL_LO          0x004Cu
#define PGW_EYE_COL_HI          0x0050u
#define PGW_EYE_CFG             0x0054u
#define PGW_CLK_STATE           0x0058u
#define PGW_CLK_COUNT           0x005Cu
#define PGW_RDQ_CFG             0x0060u
#define PGW_RVREF_CFG           0x0064u
#define PGW_WVREF_CFG           0x0068u
#define PGW_UPD_CFG             0x0070u
#define PGW_TRK_CTRL            0x0074u
#define PGW_TRK_PERIOD          0x0078u
#define PGW_TRK_GAIN            0x007Cu
#define PGW_TRK_MR4             0x00C0u

/* Watchdog bounds, WDOG[0] to WDOG[8] per step, WDOG[9] for cleanup and WDOG[10] for the FSP copy step */
#define PGW_WDOG_BASE           0x0080u
#define PGW_WDOG_COUNT          11u
#define PGW_WDOG_CLEANUP        9u
#define PGW_WDOG_COPY           10u
#define PGW_WDOG(i)             (PGW_WDOG_BASE + 4u * (unsigned)(i))

/* Per-channel status block */
#define PGW_CH_BASE             0x0100u
#define PGW_CH_STRIDE           0x0020u
#define PGW_CH_STATE_OFS        0x0000u
#define PGW_CH_STEP_STATUS_OFS  0x0004u
#define PGW_CH_BLACKOUT_OFS     0x0008u
#define PGW_CH_TIME_OFS         0x000Cu
#define PGW_CH_EDGE_OFS         0x0010u
#define PGW_CH_EYE_OFS          0x0014u
#define PGW_CH_TRK_OFS          0x0018u
#define PGW_CH_UPD_OFS          0x001Cu
#define PGW_CH_REG(c, ofs)      (PGW_CH_BASE + PGW_CH_STRIDE * (unsigned)(c) + (ofs))
#define PGW_CH_STATE(c)         PGW_CH_REG((c), PGW_CH_STATE_OFS)
#define PGW_CH_STEP_STATUS(c)   PGW_CH_REG((c), PGW_CH_STEP_STATUS_OFS)
#define PGW_CH_BLACKOUT(c)      PGW_CH_REG((c), PGW_CH_BLACKOUT_OFS)
#define PGW_CH_TIME(c)          PGW_CH_REG((c), PGW_CH_TIME_OFS)
#define PGW_CH_EDGE(c)          PGW_CH_REG((c), PGW_CH_EDGE_OFS)
#define PGW_CH_EYE(c)           PGW_CH_REG((c), PGW_CH_EYE_OFS)
#define PGW_CH_TRK(c)           PGW_CH_REG((c), PGW_CH_TRK_OFS)
#define PGW_CH_UPD(c)           PGW_CH_REG((c), PGW_CH_UPD_OFS)

/* Table and results windows */
#define PGW_TABLE_BASE          0x1000u
#define PGW_TABLE(i)            (PGW_TABLE_BASE + 4u * (unsigned)(i))
#define PGW_RESULTS_BASE        0x2000u
#define PGW_RESULTS(a)          (PGW_RESULTS_BASE + 4u * (unsigned)(a))

/* Eye map window, index i < 1024 reads bits [32*(i%4) +: 32] of map RAM word i/4 */
#define PGW_EYE_MAP_BASE        0x3000u
#define PGW_EYE_MAP_WORDS       1024u
#define PGW_EYE_MAP(i)          (PGW_EYE_MAP_BASE + 4u * (unsigned)(i))
#define PGW_EYE_MAP_CELL(r, x)  PGW_EYE_MAP(16u * (unsigned)(r) + (unsigned)(x) / 8u)
#define PGW_EYE_MAP_CELL_SHIFT(x) (4u * ((unsigned)(x) % 8u))
#define PGW_EYE_MAP_CELL_MASK   0xFu

/* Eye row-store window, one entry per channel and VREF row */
#define PGW_EYE_ROWS_BASE       0x4000u
#define PGW_EYE_ROWS(c, row)    (PGW_EYE_ROWS_BASE + 4u * (64u * (unsigned)(c) + (unsigned)(row)))

/* Reset values */
#define PGW_ID_VALUE            0x50470001u
#define PGW_CTRL_RESET          0x00000000u
#define PGW_IRQ_STATUS_RESET    0x00000000u
#define PGW_IRQ_MASK_RESET      0x00000000u
#define PGW_STEP_EN_RESET       0x000001FFu
#define PGW_TRIAL_CFG_RESET     0x00403888u
#define PGW_PAT_CFG_RESET       0x00005A02u
#define PGW_RETRY_CFG_RESET     0x00000002u
#define PGW_CBT_CFG_RESET       0x2A403F00u
#define PGW_RDQ_CFG_RESET       0x55553C5Au
#define PGW_RVREF_CFG_RESET     0x00403F00u
#define PGW_WVREF_CFG_RESET     0x00403F00u
#define PGW_EYE_TAPS_LO_RESET   0x10181004u
#define PGW_EYE_TAPS_HI_RESET   0x00000004u
#define PGW_EYE_CFG_RESET       0x00040401u
#define PGW_CH_EYE_RESET        0x00000000u
#define PGW_EYE_ROWS_RESET      0x00008000u
#define PGW_VREF_MAP_RESET      0x004D0100u
#define PGW_DEFAULT_CODE_RESET  0x00000040u
#define PGW_BLACKOUT_LIMIT_RESET 0x00000040u
#define PGW_STEP_LIMIT_RESET    0x00000001u
#define PGW_WDOG_RESET          0x00100000u
#define PGW_UPD_CFG_RESET       0x00000100u
#define PGW_TRK_CTRL_RESET      0x00082021u
#define PGW_TRK_PERIOD_RESET    0x10A80640u
#define PGW_TRK_GAIN_RESET      0x0000FFC0u
#define PGW_TRK_MR4_RESET       0x00000501u
#define PGW_TABLE_RESET         0x00000000u
#define PGW_RESULTS_RESET       0x00000000u

/* BUILD fields */
#define PGW_BUILD_NUM_CH_SHIFT      0u
#define PGW_BUILD_NUM_CH_MASK       0x0000000Fu
#define PGW_BUILD_NUM_RANK_SHIFT    4u
#define PGW_BUILD_NUM_RANK_MASK     0x000000F0u
#define PGW_BUILD_ENTRIES_SHIFT     8u
#define PGW_BUILD_ENTRIES_MASK      0x0000FF00u

/* CTRL fields */
#define PGW_CTRL_TABLE_VALID_SHIFT  0u
#define PGW_CTRL_TABLE_VALID_MASK   0x00000001u
#define PGW_CTRL_COLD_START_SHIFT   1u
#define PGW_CTRL_COLD_START_MASK    0x00000002u
#define PGW_CTRL_RETRAIN_SHIFT      2u
#define PGW_CTRL_RETRAIN_MASK       0x00000004u

/* ABORT, one bit per channel */
#define PGW_ABORT_CH(c)             (1u << (unsigned)(c))

/* IRQ_STATUS and IRQ_MASK bit groups */
#define PGW_IRQ_DONE_SHIFT          0u
#define PGW_IRQ_FAIL_SHIFT          8u
#define PGW_IRQ_RETRAIN_SHIFT       16u
#define PGW_IRQ_PROTO_SHIFT         24u
#define PGW_IRQ_DONE(c)             (1u << (PGW_IRQ_DONE_SHIFT + (unsigned)(c)))
#define PGW_IRQ_FAIL(c)             (1u << (PGW_IRQ_FAIL_SHIFT + (unsigned)(c)))
#define PGW_IRQ_RETRAIN(c)          (1u << (PGW_IRQ_RETRAIN_SHIFT + (unsigned)(c)))
#define PGW_IRQ_PROTO(c)            (1u << (PGW_IRQ_PROTO_SHIFT + (unsigned)(c)))

/* STEP_EN, one bit per step, and the steps this release builds */
#define PGW_STEP_EN_BIT(s)          (1u << (unsigned)(s))
#define PGW_STEP_EN_MASK            0x000001FFu
#define PGW_STEPS_BUILT             0x000001FFu

/* TRIAL_CFG fields */
#define PGW_TRIAL_TRIALS_SHIFT      0u
#define PGW_TRIAL_TRIALS_MASK       0x0000000Fu
#define PGW_TRIAL_THRESH_SHIFT      4u
#define PGW_TRIAL_THRESH_MASK       0x000000F0u
#define PGW_TRIAL_COARSE_SHIFT      8u
#define PGW_TRIAL_COARSE_MASK       0x00000F00u
#define PGW_TRIAL_HYST_SHIFT        12u
#define PGW_TRIAL_HYST_MASK         0x00007000u
#define PGW_TRIAL_BOUND_SHIFT       16u
#define PGW_TRIAL_BOUND_MASK        0x00FF0000u

/* PAT_CFG fields */
#define PGW_PAT_MODE_SHIFT          0u
#define PGW_PAT_MODE_MASK           0x00000003u
#define PGW_PAT_SEED_SHIFT          8u
#define PGW_PAT_SEED_MASK           0x7FFFFF00u
#define PGW_PAT_PRBS7               0u
#define PGW_PAT_PRBS15              1u
#define PGW_PAT_PRBS23              2u
#define PGW_PAT_WALK1               3u

/* RETRY_CFG */
#define PGW_RETRY_SHIFT             0u
#define PGW_RETRY_MASK              0x0000000Fu

/* CBT_CFG fields */
#define PGW_CBT_ROW_FIRST_SHIFT     0u
#define PGW_CBT_ROW_FIRST_MASK      0x0000003Fu
#define PGW_CBT_ROW_LAST_SHIFT      8u
#define PGW_CBT_ROW_LAST_MASK       0x00003F00u
#define PGW_CBT_SEED_SHIFT          16u
#define PGW_CBT_SEED_MASK           0x007F0000u
#define PGW_CBT_CS_PATTERN_SHIFT    24u
#define PGW_CBT_CS_PATTERN_MASK     0x3F000000u

/* RDQ_CFG fields, the values written to MR32, MR40, MR15 and MR20 */
#define PGW_RDQ_PAT0_SHIFT          0u
#define PGW_RDQ_PAT0_MASK           0x000000FFu
#define PGW_RDQ_PAT1_SHIFT          8u
#define PGW_RDQ_PAT1_MASK           0x0000FF00u
#define PGW_RDQ_INV0_SHIFT          16u
#define PGW_RDQ_INV0_MASK           0x00FF0000u
#define PGW_RDQ_INV1_SHIFT          24u
#define PGW_RDQ_INV1_MASK           0xFF000000u

/* RVREF_CFG and WVREF_CFG fields */
#define PGW_DQV_ROW_FIRST_SHIFT     0u
#define PGW_DQV_ROW_FIRST_MASK      0x0000003Fu
#define PGW_DQV_ROW_LAST_SHIFT      8u
#define PGW_DQV_ROW_LAST_MASK       0x00003F00u
#define PGW_DQV_SEED_SHIFT          16u
#define PGW_DQV_SEED_MASK           0x007F0000u

/* Eye filter taps, signed 8-bit with 6 fractional bits, taps 0 to 3 in EYE_*_LO */
#define PGW_EYE_TAP_SHIFT(k)        (8u * ((unsigned)(k) % 4u))
#define PGW_EYE_TAP_MASK(k)         (0xFFu << PGW_EYE_TAP_SHIFT(k))
#define PGW_EYE_TAP_FRAC_BITS       6u

/* EYE_CFG fields */
#define PGW_EYE_VALUE_MARGIN_SHIFT  0u
#define PGW_EYE_VALUE_MARGIN_MASK   0x0000000Fu
#define PGW_EYE_RUN_MARGIN_SHIFT    8u
#define PGW_EYE_RUN_MARGIN_MASK     0x00007F00u
#define PGW_EYE_MIN_SHIFT           16u
#define PGW_EYE_MIN_MASK            0x000F0000u

/* CLK_STATE fields */
#define PGW_CLK_CUR_SHIFT           0u
#define PGW_CLK_CUR_MASK            0x00000001u
#define PGW_CLK_REQ_SHIFT           1u
#define PGW_CLK_REQ_MASK            0x00000002u
#define PGW_CLK_CHANGE_SHIFT        2u
#define PGW_CLK_CHANGE_MASK         0x00000004u
#define PGW_CLK_TARGET_SHIFT        3u
#define PGW_CLK_TARGET_MASK         0x00000008u
#define PGW_CLK_PHASE_SHIFT         4u
#define PGW_CLK_PHASE_MASK          0x00000070u
#define PGW_CLK_ERR_SHIFT           8u
#define PGW_CLK_ERR_MASK            0x00000100u
#define PGW_CLK_GATHERED_SHIFT      16u
#define PGW_CLK_GATHERED_MASK       0x000F0000u
#define PGW_CLK_PHASE_IDLE          0u
#define PGW_CLK_PHASE_GATHER        1u
#define PGW_CLK_PHASE_BARRIER       2u
#define PGW_CLK_PHASE_SWITCH        3u
#define PGW_CLK_PHASE_WORK          4u

/* CLK_COUNT fields */
#define PGW_CLK_SWITCHES_SHIFT      0u
#define PGW_CLK_SWITCHES_MASK       0x0000FFFFu
#define PGW_CLK_ABANDONED_SHIFT     16u
#define PGW_CLK_ABANDONED_MASK      0xFFFF0000u

/* CH_EYE fields */
#define PGW_CHE_ROW_SHIFT           0u
#define PGW_CHE_ROW_MASK            0x0000003Fu
#define PGW_CHE_COL_SHIFT           8u
#define PGW_CHE_COL_MASK            0x00007F00u
#define PGW_CHE_MAX_SHIFT           16u
#define PGW_CHE_MAX_MASK            0x000F0000u
#define PGW_CHE_NO_EYE_SHIFT        24u
#define PGW_CHE_NO_EYE_MASK         0x01000000u
#define PGW_CHE_VALID_SHIFT         31u
#define PGW_CHE_VALID_MASK          0x80000000u

/* Eye row-store entry */
#define PGW_EYE_LEFT_SHIFT          0u
#define PGW_EYE_LEFT_MASK           0x007Fu
#define PGW_EYE_RIGHT_SHIFT         7u
#define PGW_EYE_RIGHT_MASK          0x3F80u
#define PGW_EYE_CLIPPED_MASK        0x4000u
#define PGW_EYE_EMPTY_MASK          0x8000u

/* VREF_CA_MAP, VREF_DQ_MAP and HVREF_MAP fields */
#define PGW_VMAP_START_SHIFT        0u
#define PGW_VMAP_START_MASK         0x0000007Fu
#define PGW_VMAP_STEP_SHIFT         8u
#define PGW_VMAP_STEP_MASK          0x00000300u
#define PGW_VMAP_BOOT_SHIFT         16u
#define PGW_VMAP_BOOT_MASK          0x007F0000u

/* DEFAULT_CODE, BLACKOUT_LIMIT and STEP_LIMIT */
#define PGW_DEFAULT_CODE_SHIFT      0u
#define PGW_DEFAULT_CODE_MASK       0x0000007Fu
#define PGW_BLACKOUT_LIMIT_SHIFT    0u
#define PGW_BLACKOUT_LIMIT_MASK     0x000000FFu
#define PGW_STEP_LIMIT_SHIFT        0u
#define PGW_STEP_LIMIT_MASK         0x0000000Fu

/* WDOG */
#define PGW_WDOG_SHIFT              0u
#define PGW_WDOG_MASK               0x00FFFFFFu

/* CH_STATE fields */
#define PGW_CHS_OWN_SHIFT           0u
#define PGW_CHS_OWN_MASK            0x00000003u
#define PGW_CHS_STEP_SHIFT          4u
#define PGW_CHS_STEP_MASK           0x000000F0u
#define PGW_CHS_BUSY_SHIFT          8u
#define PGW_CHS_BUSY_MASK           0x00000100u
#define PGW_CHS_DONE_SHIFT          9u
#define PGW_CHS_DONE_MASK           0x00000200u
#define PGW_CHS_FAILED_SHIFT        10u
#define PGW_CHS_FAILED_MASK         0x00000400u
#define PGW_CHS_ABORTED_SHIFT       11u
#define PGW_CHS_ABORTED_MASK        0x00000800u
#define PGW_CHS_RETRIES_SHIFT       12u
#define PGW_CHS_RETRIES_MASK        0x0000F000u
#define PGW_CHS_ERR_SHIFT           16u
#define PGW_CHS_ERR_MASK            0x000F0000u
#define PGW_CHS_FAIL_STEP_SHIFT     20u
#define PGW_CHS_FAIL_STEP_MASK      0x00F00000u
#define PGW_CHS_TRAINED_SHIFT       24u
#define PGW_CHS_TRAINED_MASK        0x03000000u
#define PGW_CHS_SP_SHIFT            26u
#define PGW_CHS_SP_MASK             0x04000000u

/* Ownership states in CH_STATE.OWN */
#define PGW_OWN_RESET               0u
#define PGW_OWN_INIT                1u
#define PGW_OWN_MC                  2u
#define PGW_OWN_UPD                 3u

/* Step numbers */
#define PGW_STEP_DEVINIT            0u
#define PGW_STEP_CBT                1u
#define PGW_STEP_WLVL               2u
#define PGW_STEP_GATE               3u
#define PGW_STEP_RDQ                4u
#define PGW_STEP_RVREF              5u
#define PGW_STEP_WDQ                6u
#define PGW_STEP_WVREF              7u
#define PGW_STEP_OSC                8u
#define PGW_STEP_COUNT              9u
#define PGW_STEP_CLEANUP            9u
#define PGW_STEP_RESTORE            10u
#define PGW_STEP_REACQ              11u
#define PGW_STEP_CLK_WAIT           12u
#define PGW_STEP_COPY               13u
#define PGW_STEP_IDLE               15u

/* CH_STEP_STATUS, two bits per step */
#define PGW_SST_SHIFT(s)            (2u * (unsigned)(s))
#define PGW_SST_MASK(s)             (3u << PGW_SST_SHIFT(s))
#define PGW_SST_NOT_RUN             0u
#define PGW_SST_OK                  1u
#define PGW_SST_FAILED              2u
#define PGW_SST_DISABLED            3u

/* Error codes in CH_STATE.ERR */
#define PGW_ERR_NONE                0u
#define PGW_ERR_WATCHDOG            1u
#define PGW_ERR_NO_PASS             2u
#define PGW_ERR_NO_EYE              3u
#define PGW_ERR_ABORTED             4u
#define PGW_ERR_CLEANUP_TIMEOUT     5u
#define PGW_ERR_BOUND               6u
#define PGW_ERR_CLOCK               7u
#define PGW_ERR_UNTRAINED           8u
#define PGW_ERR_RESET_HELD          9u

/* CH_BLACKOUT fields */
#define PGW_BLK_MAX_SHIFT           0u
#define PGW_BLK_MAX_MASK            0x000000FFu
#define PGW_BLK_OVER_SHIFT          8u
#define PGW_BLK_OVER_MASK           0x00000100u
#define PGW_BLK_COUNT_SHIFT         16u
#define PGW_BLK_COUNT_MASK          0xFFFF0000u

/* CH_EDGE fields */
#define PGW_EDGE_LEFT_SHIFT         0u
#define PGW_EDGE_LEFT_MASK          0x0000007Fu
#define PGW_EDGE_RIGHT_SHIFT        8u
#define PGW_EDGE_RIGHT_MASK         0x00007F00u
#define PGW_EDGE_CENTRE_SHIFT       16u
#define PGW_EDGE_CENTRE_MASK        0x007F0000u
#define PGW_EDGE_FLAGS_SHIFT        24u
#define PGW_EDGE_FLAGS_MASK         0x0F000000u

/* Edge search status flags */
#define PGW_EST_NO_PASS             0x1u
#define PGW_EST_CLIP_LO             0x2u
#define PGW_EST_CLIP_HI             0x4u
#define PGW_EST_BOUND               0x8u

/* Table entries */
#define PGW_TBL_ENTRIES             192u
#define PGW_TBL_ENTRY_MASK          0x00FFFFFFu

/* Timing blocks, one per set point */
#define PGW_TBL_TIMING_SP0          0x00u
#define PGW_TBL_TIMING_SP1          0x20u
#define PGW_TBL_TIMING(sp, t)       (((sp) ? PGW_TBL_TIMING_SP1 : PGW_TBL_TIMING_SP0) + (unsigned)(t))

/* Timing entries within a set point's block */
#define PGW_T_INIT1                 0u
#define PGW_T_INIT3                 1u
#define PGW_T_INIT5                 2u
#define PGW_T_ZQCAL                 3u
#define PGW_T_ZQLAT                 4u
#define PGW_T_MRW                   5u
#define PGW_T_MRD                   6u
#define PGW_T_MRR                   7u
#define PGW_T_RDLAT                 8u
#define PGW_T_CACKEL                9u
#define PGW_T_CAENT                 10u
#define PGW_T_DSTRAIN               11u
#define PGW_T_DHTRAIN               12u
#define PGW_T_VREFCA_LONG           13u
#define PGW_T_VREFCA_SHORT          14u
#define PGW_T_CACD                  15u
#define PGW_T_ADR                   16u
#define PGW_T_XCBT                  17u
#define PGW_T_CAEXT                 18u
#define PGW_T_CKE                   19u
#define PGW_T_XP                    20u
#define PGW_T_RFCAB                 21u
#define PGW_T_REFI                  22u
#define PGW_T_RD_GAP                23u
#define PGW_T_WR_GAP                24u
#define PGW_T_ACT_GAP               25u
#define PGW_T_PRE_GAP               26u
#define PGW_T_MPC                   27u
#define PGW_T_PHYUPD_RESP           28u
#define PGW_T_TAPS_PER_CK           29u
#define PGW_T_OSC_RUN               30u
#define PGW_T_WRLAT                 31u

/* Mode-register field descriptors and their base values */
#define PGW_TBL_FIELD               0x40u
#define PGW_TBL_FIELD_BASE_SP0      0x50u
#define PGW_TBL_FIELD_BASE_SP1      0x60u
#define PGW_TBL_FIELD_DESC(f)       (PGW_TBL_FIELD + (unsigned)(f))
#define PGW_TBL_FIELD_BASE(sp, f) \
  (((sp) ? PGW_TBL_FIELD_BASE_SP1 : PGW_TBL_FIELD_BASE_SP0) + (unsigned)(f))
#define PGW_F_CBT                   0u
#define PGW_F_FSP_WR                1u
#define PGW_F_FSP_OP                2u
#define PGW_F_VRCG                  3u
#define PGW_F_WRLEV                 4u
#define PGW_F_VREF_CA               5u
#define PGW_F_VREF_DQ               6u
#define PGW_F_OSC_LSB               7u
#define PGW_F_OSC_MSB               8u
#define PGW_F_REF_RATE              9u
#define PGW_F_RDQ_PAT0              10u
#define PGW_F_RDQ_PAT1              11u
#define PGW_F_RDQ_INV0              12u
#define PGW_F_RDQ_INV1              13u
#define PGW_F_OSC_RUNTIME           14u

/* Field descriptor entry */
#define PGW_FD_MA_SHIFT             0u
#define PGW_FD_MA_MASK              0x0000003Fu
#define PGW_FD_LOW_SHIFT            8u
#define PGW_FD_LOW_MASK             0x00000700u
#define PGW_FD_WIDTH_M1_SHIFT       12u
#define PGW_FD_WIDTH_M1_MASK        0x00007000u
#define PGW_FD_BASE_MASK            0x000000FFu

/* Initial mode-register lists, one per set point */
#define PGW_TBL_INIT_SP0            0x70u
#define PGW_TBL_INIT_SP1            0x80u
#define PGW_TBL_INIT_ENTRIES        16u
#define PGW_TBL_INIT(sp, n)         (((sp) ? PGW_TBL_INIT_SP1 : PGW_TBL_INIT_SP0) + (unsigned)(n))
#define PGW_IE_VALUE_SHIFT          0u
#define PGW_IE_VALUE_MASK           0x000000FFu
#define PGW_IE_MA_SHIFT             8u
#define PGW_IE_MA_MASK              0x00003F00u
#define PGW_IE_VALID_SHIFT          16u
#define PGW_IE_VALID_MASK           0x00010000u

/* Lane maps */
#define PGW_TBL_LANE_CAFB           0x90u
#define PGW_TBL_LANE_CAFB_BIT(i)    (PGW_TBL_LANE_CAFB + (unsigned)(i))
#define PGW_TBL_LANE_VREF           0x96u
#define PGW_TBL_LANE_VREF_BIT(i)    (PGW_TBL_LANE_VREF + (unsigned)(i))
#define PGW_TBL_LANE_CBT_MODE       0x9Du
#define PGW_TBL_LANE_VREF_STROBE    0x9Eu
#define PGW_TBL_LANE_WLFB0          0x9Fu
#define PGW_TBL_LANE_WLFB1          0xA0u

/* Tracking entries */
#define PGW_TBL_F_TEMP              0xA4u

/* Write leveling and read gate entries */
#define PGW_TBL_WLMRD               0xA6u
#define PGW_TBL_WLO                 0xA7u
#define PGW_TBL_GATE_OFFSET         0xAFu

/* MPC operands */
#define PGW_TBL_MPC_ZQ_START        0xA8u
#define PGW_TBL_MPC_ZQ_LATCH        0xA9u
#define PGW_TBL_MPC_OSC_START       0xAAu
#define PGW_TBL_MPC_OSC_STOP        0xABu
#define PGW_TBL_MPC_RD_FIFO         0xACu
#define PGW_TBL_MPC_WR_FIFO         0xADu
#define PGW_TBL_MPC_RD_DQCAL        0xAEu

/* Refresh entries */
#define PGW_TBL_REF_POSTPONE        0xB0u
#define PGW_TBL_REF_PULLIN          0xB3u
#define PGW_TBL_REF_BACK_CBT        0xB4u
#define PGW_TBL_REF_BACK_WL         0xB5u
#define PGW_REF_LIMIT_MASK          0x0000000Fu

/* DQ training entries */
#define PGW_TBL_WR_FIFO_BURSTS      0xB1u
#define PGW_TBL_T_HVREF             0xB2u
#define PGW_MPC_OPERAND_MASK        0x0000007Fu

/* Results store word address {channel[1:0], rank, set point, slot[5:0]} */
#define PGW_RES_WORDS               1024u
#define PGW_RES_WORD(ch, rank, sp, slot) \
  ((((unsigned)(ch) & 3u) << 8) | (((unsigned)(rank) & 1u) << 7) | \
   (((unsigned)(sp) & 1u) << 6) | ((unsigned)(slot) & 0x3Fu))
#define PGW_RES_DATA_MASK           0x0000FFFFu

/* Results slots */
#define PGW_SLOT_CA(i)              (0u + (unsigned)(i))
#define PGW_SLOT_CS                 6u
#define PGW_SLOT_WDQS(y)            (7u + (unsigned)(y))
#define PGW_SLOT_GATE(y)            (9u + (unsigned)(y))
#define PGW_SLOT_GATE_COARSE(y)     (11u + (unsigned)(y))
#define PGW_SLOT_TRK(y)             (13u + (unsigned)(y))
#define PGW_SLOT_RDQ(l)             (15u + (unsigned)(l))
#define PGW_SLOT_WDQ(l)             (33u + (unsigned)(l))
#define PGW_SLOT_VREF_CA            51u
#define PGW_SLOT_VREF_DQ            52u
#define PGW_SLOT_HVREF              53u
#define PGW_SLOT_CBT_RECORD         54u
#define PGW_SLOT_CBT_POINT          54u
#define PGW_SLOT_CBT_EYE            55u
#define PGW_SLOT_CBT_CA_EDGES(i)    (56u + (unsigned)(i))
#define PGW_SLOT_CBT_CS_EDGES       62u
#define PGW_SLOT_CBT_LAST           62u
#define PGW_SLOT_VALID              63u
#define PGW_SLOT_VALID_MARK         0xA5C3u

/* Slot formats */
#define PGW_SLOT_CODE_MASK          0x007Fu
#define PGW_SLOT_COARSE_MASK        0x000Fu
#define PGW_SLOT_POINT_ROW_SHIFT    0u
#define PGW_SLOT_POINT_ROW_MASK     0x003Fu
#define PGW_SLOT_POINT_COL_SHIFT    8u
#define PGW_SLOT_POINT_COL_MASK     0x7F00u
#define PGW_SLOT_EYE_MAX_SHIFT      0u
#define PGW_SLOT_EYE_MAX_MASK       0x000Fu
#define PGW_SLOT_EYE_NO_EYE_MASK    0x0010u
#define PGW_SLOT_EYE_ROWS_SHIFT     8u
#define PGW_SLOT_EYE_ROWS_MASK      0x7F00u
#define PGW_SLOT_EDGE_LEFT_SHIFT    0u
#define PGW_SLOT_EDGE_LEFT_MASK     0x007Fu
#define PGW_SLOT_EDGE_CLIP_LO_MASK  0x0080u
#define PGW_SLOT_EDGE_RIGHT_SHIFT   8u
#define PGW_SLOT_EDGE_RIGHT_MASK    0x7F00u
#define PGW_SLOT_EDGE_CLIP_HI_MASK  0x8000u

/* UPD_CFG fields */
#define PGW_UPD_BACKOFF_SHIFT       0u
#define PGW_UPD_BACKOFF_MASK        0x0000FFFFu

/* TRK_CTRL fields */
#define PGW_TRK_EN_SHIFT            0u
#define PGW_TRK_EN_MASK             0x00000001u
#define PGW_TRK_BURSTS_SHIFT        4u
#define PGW_TRK_BURSTS_MASK         0x00000030u
#define PGW_TRK_BOUND_SHIFT         8u
#define PGW_TRK_BOUND_MASK          0x0000FF00u
#define PGW_TRK_DIST_SHIFT          16u
#define PGW_TRK_DIST_MASK           0x00FF0000u

/* TRK_PERIOD fields, DFI clocks per set point */
#define PGW_TRK_PERIOD_SP0_SHIFT    0u
#define PGW_TRK_PERIOD_SP0_MASK     0x0000FFFFu
#define PGW_TRK_PERIOD_SP1_SHIFT    16u
#define PGW_TRK_PERIOD_SP1_MASK     0xFFFF0000u

/* TRK_GAIN, signed with 8 fraction bits */
#define PGW_TRK_GAIN_MASK           0x0000FFFFu
#define PGW_TRK_GAIN_FRAC_BITS      8u

/* TRK_MR4 fields */
#define PGW_TRK_MR4_LOW_SHIFT       0u
#define PGW_TRK_MR4_LOW_MASK        0x000000FFu
#define PGW_TRK_MR4_HIGH_SHIFT      8u
#define PGW_TRK_MR4_HIGH_MASK       0x0000FF00u

/* CH_TRK fields */
#define PGW_CHT_MR4_SHIFT           0u
#define PGW_CHT_MR4_MASK            0x000000FFu
#define PGW_CHT_TRACKED_MASK        0x00000100u
#define PGW_CHT_RETRAIN_MASK        0x00000200u
#define PGW_CHT_SAT_MASK            0x00000400u
#define PGW_CHT_BOUND_MASK          0x00000800u
#define PGW_CHT_REM_MASK            0x00001000u
#define PGW_CHT_FULL_WINS_SHIFT     16u
#define PGW_CHT_FULL_WINS_MASK      0x00FF0000u
#define PGW_CHT_REM_WINS_SHIFT      24u
#define PGW_CHT_REM_WINS_MASK       0xFF000000u

/* CH_UPD fields, each saturating at 255 */
#define PGW_CHU_TIMEOUTS_SHIFT      0u
#define PGW_CHU_TIMEOUTS_MASK       0x000000FFu
#define PGW_CHU_LATE_ACKS_SHIFT     8u
#define PGW_CHU_LATE_ACKS_MASK      0x0000FF00u
#define PGW_CHU_NO_FIT_SHIFT        16u
#define PGW_CHU_NO_FIT_MASK         0x00FF0000u
#define PGW_CHU_CTRLUPD_SHIFT       24u
#define PGW_CHU_CTRLUPD_MASK        0xFF000000u

#endif /* PGW_REGS_H */
