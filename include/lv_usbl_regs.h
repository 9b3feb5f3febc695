/* Levee-USBL register map */

#ifndef LV_USBL_REGS_H
#define LV_USBL_REGS_H

/* Register offsets */
#define LVU_REG_ID              0x000u
#define LVU_REG_CTRL            0x004u
#define LVU_REG_STATUS          0x008u
#define LVU_REG_CODE_EN         0x00Cu
#define LVU_REG_IRQ_STATUS      0x010u
#define LVU_REG_IRQ_ENABLE      0x014u
#define LVU_REG_IRQ_THRESHOLD   0x018u
#define LVU_REG_VERSION         0x01Cu
#define LVU_REG_NCO_FWORD       0x020u
#define LVU_REG_DDC_SHIFT       0x024u
#define LVU_REG_W_DET           0x028u
#define LVU_REG_HOLDOFF         0x02Cu
#define LVU_REG_CFAR_ALPHA      0x030u
#define LVU_REG_CFAR_FLOOR      0x034u
#define LVU_REG_GATE_SHIFT      0x038u
#define LVU_REG_MARGIN_LIMIT    0x03Cu
#define LVU_REG_SOUND_SPEED     0x0E0u
#define LVU_REG_APERTURE        0x0E4u
#define LVU_REG_ARRAY           0x0E8u
#define LVU_REG_RESIDUAL_LIMIT  0x0ECu
#define LVU_REG_NORM_LIMIT      0x0F0u

/* Register arrays, by code, element, counter or chip word */
#define LVU_REG_CODE_LEN(code)          (0x040u + 4u * (unsigned)(code))
#define LVU_REG_CABLE_DELAY(ch)         (0x060u + 4u * (unsigned)(ch))
#define LVU_REG_ELEM_X(ch)              (0x080u + 4u * (unsigned)(ch))
#define LVU_REG_ELEM_Y(ch)              (0x0A0u + 4u * (unsigned)(ch))
#define LVU_REG_ELEM_Z(ch)              (0x0C0u + 4u * (unsigned)(ch))
#define LVU_REG_COUNTER(k)              (0x100u + 4u * (unsigned)(k))
#define LVU_REG_PHASE_TRIM(ch)          (0x140u + 4u * (unsigned)(ch))
#define LVU_REG_CODE_CHIPS(code, word)  (0x400u + 64u * (unsigned)(code) + 4u * (unsigned)(word))

#define LVU_MAX_CH              8u
#define LVU_MAX_CODES           8u
#define LVU_CHIP_WORDS          16u
#define LVU_MAX_CHIPS           511u

/* ID */
#define LVU_ID_VALUE            0x4C565553u

/* VERSION */
#define LVU_VERSION_MINOR_SHIFT   0u
#define LVU_VERSION_MINOR_MASK    (0xFFu << LVU_VERSION_MINOR_SHIFT)
#define LVU_VERSION_MAJOR_SHIFT   8u
#define LVU_VERSION_MAJOR_MASK    (0xFFu << LVU_VERSION_MAJOR_SHIFT)
#define LVU_VERSION_MAJOR_VALUE   0u
#define LVU_VERSION_MINOR_VALUE   1u

/* CTRL */
#define LVU_CTRL_RUN            (1u << 0)
#define LVU_CTRL_COMMIT         (1u << 1)

/* STATUS */
#define LVU_STATUS_RUN            (1u << 0)
#define LVU_STATUS_GEOM_PENDING   (1u << 1)
#define LVU_STATUS_BANK           (1u << 2)
#define LVU_STATUS_RECORDS_SHIFT  8u
#define LVU_STATUS_RECORDS_MASK   (0x1Fu << LVU_STATUS_RECORDS_SHIFT)
#define LVU_STATUS_EPOCH_SHIFT    16u
#define LVU_STATUS_EPOCH_MASK     (0xFu << LVU_STATUS_EPOCH_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define LVU_IRQ_QUEUE           (1u << 0)
#define LVU_IRQ_STALE           (1u << 1)
#define LVU_IRQ_GAP             (1u << 2)
#define LVU_IRQ_LATE            (1u << 3)
#define LVU_IRQ_DROP            (1u << 4)
#define LVU_IRQ_SLVERR          (1u << 5)
#define LVU_IRQ_STICKY_MASK     0x3Eu
#define LVU_IRQ_ALL_MASK        0x3Fu
#define LVU_IRQ_THRESHOLD_MASK  0x1Fu

/* ARRAY */
#define LVU_ARRAY_MASK_SHIFT    0u
#define LVU_ARRAY_MASK_MASK     (0xFFu << LVU_ARRAY_MASK_SHIFT)
#define LVU_ARRAY_PLANAR        (1u << 8)
#define LVU_ARRAY_BELOW         (1u << 9)

/* Field masks, every field starts at bit 0 unless a shift is given */
#define LVU_CODE_EN_MASK        0xFFu
#define LVU_DDC_SHIFT_MASK      0x1Fu
#define LVU_W_DET_MASK          0xFFFu
#define LVU_HOLDOFF_MASK        0xFFFFu
#define LVU_CFAR_ALPHA_MASK     0xFFFFu
#define LVU_CFAR_FLOOR_MANT_SHIFT 0u
#define LVU_CFAR_FLOOR_MANT_MASK  0xFFFFu
#define LVU_CFAR_FLOOR_EXP_SHIFT  16u
#define LVU_CFAR_FLOOR_EXP_MASK   (0x3Fu << LVU_CFAR_FLOOR_EXP_SHIFT)
#define LVU_GATE_SHIFT_MASK     0x3Fu
#define LVU_MARGIN_LIMIT_MASK   0xFFFFu
#define LVU_CODE_LEN_MASK       0x1FFu
#define LVU_CABLE_DELAY_MASK    0xFFFFFu
#define LVU_SOUND_SPEED_MASK    0x7FFFFFFu
#define LVU_APERTURE_MASK       0x7FFFFFFu
#define LVU_PHASE_TRIM_MASK     0xFFFFu

/* Fixed-point formats, as fraction bits */
#define LVU_CFAR_ALPHA_FRAC     12u
#define LVU_MARGIN_LIMIT_FRAC   16u
#define LVU_CABLE_DELAY_FRAC    12u
#define LVU_ELEM_FRAC           24u
#define LVU_SOUND_SPEED_FRAC    16u
#define LVU_APERTURE_FRAC       16u
#define LVU_PHASE_TRIM_FRAC     16u
#define LVU_TAG_FRAC            12u
#define LVU_FINE_FRAC           20u

/* Reset values */
#define LVU_DDC_SHIFT_RESET       17u
#define LVU_W_DET_RESET           384u
#define LVU_HOLDOFF_RESET         2428u
#define LVU_CFAR_ALPHA_RESET      2048u
#define LVU_GATE_SHIFT_RESET      4u
#define LVU_IRQ_THRESHOLD_RESET   1u
#define LVU_MARGIN_LIMIT_RESET    0x4000u
#define LVU_RESIDUAL_LIMIT_RESET  0x3E000000u
#define LVU_NORM_LIMIT_RESET      0x3D4CCCCDu

/* Counters */
#define LVU_CNT_FRAMES          0u
#define LVU_CNT_STOPPED         1u
#define LVU_CNT_GAPS            2u
#define LVU_CNT_STALE           3u
#define LVU_CNT_WRAPS           4u
#define LVU_CNT_ARR_DROPPED     5u
#define LVU_CNT_DUPLICATES      6u
#define LVU_CNT_RECORDS         7u
#define LVU_CNT_LATE            8u
#define LVU_COUNTERS            9u

/* Direction record, eight 64-bit beats */
#define LVU_REC_BEATS           8u
#define LVU_REC_BEAT_HEAD       0u
#define LVU_REC_BEAT_TAG        1u
#define LVU_REC_BEAT_UXY        2u
#define LVU_REC_BEAT_UZ_RHO     3u
#define LVU_REC_BEAT_FINE       4u
#define LVU_REC_FINE_BEAT(ch)   (LVU_REC_BEAT_FINE + (unsigned)(ch) / 2u)
#define LVU_REC_FINE_SHIFT(ch)  (32u * ((unsigned)(ch) % 2u))

/* Beat 0 */
#define LVU_REC_STATUS_SHIFT    0u
#define LVU_REC_STATUS_MASK     0xFFFull
#define LVU_REC_COUNT_SHIFT     12u
#define LVU_REC_COUNT_MASK      (0xFull << LVU_REC_COUNT_SHIFT)
#define LVU_REC_CODE_SHIFT      16u
#define LVU_REC_CODE_MASK       (0x7ull << LVU_REC_CODE_SHIFT)
#define LVU_REC_BANK_SHIFT      19u
#define LVU_REC_BANK_MASK       (0x1ull << LVU_REC_BANK_SHIFT)
#define LVU_REC_REF_CH_SHIFT    20u
#define LVU_REC_REF_CH_MASK     (0x7ull << LVU_REC_REF_CH_SHIFT)
#define LVU_REC_PLANAR_SHIFT    23u
#define LVU_REC_PLANAR_MASK     (0x1ull << LVU_REC_PLANAR_SHIFT)
#define LVU_REC_MASK_SHIFT      24u
#define LVU_REC_MASK_MASK       (0xFFull << LVU_REC_MASK_SHIFT)
#define LVU_REC_SEQ_SHIFT       32u
#define LVU_REC_SEQ_MASK        (0xFFFFFFFFull << LVU_REC_SEQ_SHIFT)

/* Beat 1 */
#define LVU_REC_TAG_MASK        0x0FFFFFFFFFFFFFFFull

/* Beats 2 and 3, binary32 in each half */
#define LVU_REC_UX_SHIFT        0u
#define LVU_REC_UY_SHIFT        32u
#define LVU_REC_UZ_SHIFT        0u
#define LVU_REC_RHO_SHIFT       32u
#define LVU_REC_NAN             0x7FC00000u

/* Record status bits */
#define LVU_ST_VALID            (1u << 0)
#define LVU_ST_SINGULAR         (1u << 1)
#define LVU_ST_CLAMPED          (1u << 2)
#define LVU_ST_FEW              (1u << 3)
#define LVU_ST_RESIDUAL         (1u << 4)
#define LVU_ST_GAP              (1u << 5)
#define LVU_ST_ABORTED          (1u << 6)
#define LVU_ST_DUPLICATE        (1u << 7)
#define LVU_ST_LATE             (1u << 8)
#define LVU_ST_CAND_OVERFLOW    (1u << 9)
#define LVU_ST_NONFINITE        (1u << 10)
#define LVU_ST_MARGIN           (1u << 11)

/* Latency from window close to the first beat, in clock cycles */
#define LVU_T_UFIX              10000u

#endif /* LV_USBL_REGS_H */
