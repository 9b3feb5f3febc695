/* Levee-TDOA register map */

#ifndef LV_TDOA_REGS_H
#define LV_TDOA_REGS_H

/* Register offsets */
#define LV_REG_ID             0x000u
#define LV_REG_CTRL           0x004u
#define LV_REG_STATUS         0x008u
#define LV_REG_CODE_EN        0x00Cu
#define LV_REG_IRQ_STATUS     0x010u
#define LV_REG_IRQ_ENABLE     0x014u
#define LV_REG_IRQ_THRESHOLD  0x018u
#define LV_REG_VERSION        0x01Cu
#define LV_REG_NCO_FWORD      0x020u
#define LV_REG_DDC_SHIFT      0x024u
#define LV_REG_W_DET          0x028u
#define LV_REG_HOLDOFF        0x02Cu
#define LV_REG_CFAR_ALPHA     0x030u
#define LV_REG_CFAR_FLOOR     0x034u
#define LV_REG_GATE_SHIFT     0x038u
#define LV_REG_SOUND_SPEED    0x0E0u
#define LV_REG_APERTURE       0x0E4u

/* Register arrays, by code, channel, counter or chip word */
#define LV_REG_CODE_LEN(code)           (0x040u + 4u * (unsigned)(code))
#define LV_REG_CABLE_DELAY(ch)          (0x060u + 4u * (unsigned)(ch))
#define LV_REG_GEOM_X(ch)               (0x080u + 4u * (unsigned)(ch))
#define LV_REG_GEOM_Y(ch)               (0x0A0u + 4u * (unsigned)(ch))
#define LV_REG_GEOM_Z(ch)               (0x0C0u + 4u * (unsigned)(ch))
#define LV_REG_COUNTER(k)               (0x100u + 4u * (unsigned)(k))
#define LV_REG_CODE_CHIPS(code, word)   (0x400u + 64u * (unsigned)(code) + 4u * (unsigned)(word))

#define LV_MAX_CH             8u
#define LV_MAX_CODES          8u
#define LV_CHIP_WORDS         16u
#define LV_MAX_CHIPS          511u

/* ID */
#define LV_ID_VALUE           0x4C565444u

/* VERSION */
#define LV_VERSION_MINOR_SHIFT    0u
#define LV_VERSION_MINOR_MASK     (0xFFu << LV_VERSION_MINOR_SHIFT)
#define LV_VERSION_MAJOR_SHIFT    8u
#define LV_VERSION_MAJOR_MASK     (0xFFu << LV_VERSION_MAJOR_SHIFT)
#define LV_VERSION_MAJOR_VALUE    1u
#define LV_VERSION_MINOR_VALUE    0u

/* CTRL */
#define LV_CTRL_RUN           (1u << 0)
#define LV_CTRL_COMMIT        (1u << 1)

/* STATUS */
#define LV_STATUS_RUN             (1u << 0)
#define LV_STATUS_GEOM_PENDING    (1u << 1)
#define LV_STATUS_BANK            (1u << 2)
#define LV_STATUS_RECORDS_SHIFT   8u
#define LV_STATUS_RECORDS_MASK    (0x1Fu << LV_STATUS_RECORDS_SHIFT)
#define LV_STATUS_EPOCH_SHIFT     16u
#define LV_STATUS_EPOCH_MASK      (0xFu << LV_STATUS_EPOCH_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define LV_IRQ_QUEUE          (1u << 0)
#define LV_IRQ_STALE          (1u << 1)
#define LV_IRQ_GAP            (1u << 2)
#define LV_IRQ_LATE           (1u << 3)
#define LV_IRQ_DROP           (1u << 4)
#define LV_IRQ_SLVERR         (1u << 5)
#define LV_IRQ_STICKY_MASK    0x3Eu
#define LV_IRQ_ALL_MASK       0x3Fu
#define LV_IRQ_THRESHOLD_MASK 0x1Fu

/* Field masks, every field starts at bit 0 unless a shift is given */
#define LV_CODE_EN_MASK       0xFFu
#define LV_DDC_SHIFT_MASK     0x1Fu
#define LV_W_DET_MASK         0xFFFu
#define LV_HOLDOFF_MASK       0xFFFFu
#define LV_CFAR_ALPHA_MASK    0xFFFFu
#define LV_CFAR_FLOOR_MANT_SHIFT  0u
#define LV_CFAR_FLOOR_MANT_MASK   0xFFFFu
#define LV_CFAR_FLOOR_EXP_SHIFT   16u
#define LV_CFAR_FLOOR_EXP_MASK    (0x3Fu << LV_CFAR_FLOOR_EXP_SHIFT)
#define LV_GATE_SHIFT_MASK    0x3Fu
#define LV_CODE_LEN_MASK      0x1FFu
#define LV_CABLE_DELAY_MASK   0xFFFFFu
#define LV_SOUND_SPEED_MASK   0x7FFFFFFu
#define LV_APERTURE_MASK      0x7FFFFFFu

/* Fixed-point formats, as fraction bits */
#define LV_CFAR_ALPHA_FRAC    12u
#define LV_CABLE_DELAY_FRAC   12u
#define LV_COORD_FRAC         12u
#define LV_SOUND_SPEED_FRAC   16u
#define LV_APERTURE_FRAC      16u
#define LV_TAG_FRAC           12u
#define LV_DT_FRAC            12u

/* Reset values */
#define LV_DDC_SHIFT_RESET    17u
#define LV_W_DET_RESET        384u
#define LV_HOLDOFF_RESET      2428u
#define LV_CFAR_ALPHA_RESET   2048u
#define LV_GATE_SHIFT_RESET   4u
#define LV_IRQ_THRESHOLD_RESET 1u

/* Counters */
#define LV_CNT_FRAMES         0u
#define LV_CNT_STOPPED        1u
#define LV_CNT_GAPS           2u
#define LV_CNT_STALE          3u
#define LV_CNT_WRAPS          4u
#define LV_CNT_ARR_DROPPED    5u
#define LV_CNT_DUPLICATES     6u
#define LV_CNT_RECORDS        7u
#define LV_CNT_LATE           8u
#define LV_COUNTERS           9u

/* Fix record, eight 64-bit beats */
#define LV_REC_BEATS          8u
#define LV_REC_BEAT_HEAD      0u
#define LV_REC_BEAT_TAG       1u
#define LV_REC_BEAT_XY        2u
#define LV_REC_BEAT_ZR        3u
#define LV_REC_BEAT_DT        4u
#define LV_REC_DT_BEAT(ch)    (LV_REC_BEAT_DT + (unsigned)(ch) / 2u)
#define LV_REC_DT_SHIFT(ch)   (32u * ((unsigned)(ch) % 2u))

/* Beat 0 */
#define LV_REC_STATUS_SHIFT   0u
#define LV_REC_STATUS_MASK    0xFFFull
#define LV_REC_COUNT_SHIFT    12u
#define LV_REC_COUNT_MASK     (0xFull << LV_REC_COUNT_SHIFT)
#define LV_REC_CODE_SHIFT     16u
#define LV_REC_CODE_MASK      (0x7ull << LV_REC_CODE_SHIFT)
#define LV_REC_BANK_SHIFT     19u
#define LV_REC_BANK_MASK      (0x1ull << LV_REC_BANK_SHIFT)
#define LV_REC_REF_CH_SHIFT   20u
#define LV_REC_REF_CH_MASK    (0x7ull << LV_REC_REF_CH_SHIFT)
#define LV_REC_MASK_SHIFT     24u
#define LV_REC_MASK_MASK      (0xFFull << LV_REC_MASK_SHIFT)
#define LV_REC_SEQ_SHIFT      32u
#define LV_REC_SEQ_MASK       (0xFFFFFFFFull << LV_REC_SEQ_SHIFT)

/* Beat 1 */
#define LV_REC_TAG_MASK       0x0FFFFFFFFFFFFFFFull

/* Beats 2 and 3, binary32 in each half */
#define LV_REC_X_SHIFT        0u
#define LV_REC_Y_SHIFT        32u
#define LV_REC_Z_SHIFT        0u
#define LV_REC_RANGE_SHIFT    32u
#define LV_REC_NAN            0x7FC00000u

/* Record status bits */
#define LV_ST_VALID           (1u << 0)
#define LV_ST_SINGULAR        (1u << 1)
#define LV_ST_NEG_RADICAND    (1u << 2)
#define LV_ST_FEW             (1u << 3)
#define LV_ST_DIVERGED        (1u << 4)
#define LV_ST_GAP             (1u << 5)
#define LV_ST_ABORTED         (1u << 6)
#define LV_ST_DUPLICATE       (1u << 7)
#define LV_ST_LATE            (1u << 8)
#define LV_ST_CAND_OVERFLOW   (1u << 9)
#define LV_ST_NONFINITE       (1u << 10)
#define LV_ST_AMBIGUOUS       (1u << 11)

/* Latency from window close to the first beat, in clock cycles */
#define LV_T_FIX              20000u

#endif /* LV_TDOA_REGS_H */
