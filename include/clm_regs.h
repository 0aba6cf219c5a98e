/* Clematis-dToF register map */
#ifndef CLM_REGS_H
#define CLM_REGS_H

#define CLM_ID                0x000u
#define CLM_BUILD             0x004u
#define CLM_CTRL              0x008u
#define CLM_STATUS            0x00Cu
#define CLM_IRQ_STATUS        0x010u
#define CLM_IRQ_ENABLE        0x014u
#define CLM_PIX_ROW           0x018u
#define CLM_SPATIAL           0x01Cu
#define CLM_LINE              0x020u
#define CLM_PERIOD            0x024u
#define CLM_LINE_COUNT        0x028u
#define CLM_DITHER            0x02Cu
#define CLM_COINC             0x030u
#define CLM_BLANK             0x034u
#define CLM_PEAK              0x038u
#define CLM_FLASH             0x03Cu
#define CLM_STAT_PERIOD       0x040u
#define CLM_STAT_STATUS       0x044u
#define CLM_ALARM_NORET       0x048u
#define CLM_ALARM_SAT         0x04Cu
#define CLM_BLOOM             0x050u
#define CLM_BLOOM_SRC         0x054u
#define CLM_DMA_BASE          0x060u
#define CLM_DMA_MASK          0x064u
#define CLM_DMA_CTRL          0x068u
#define CLM_DMA_STATUS        0x06Cu
#define CLM_DMA_ADDR          0x070u
#define CLM_WALK(i)           (0x080u + 4u * (i))
#define CLM_WALK_ENTRIES      32u

#define CLM_CH_BASE           0x400u
#define CLM_CH_STRIDE         0x20u
#define CLM_CH_MASK(c)        (CLM_CH_BASE + CLM_CH_STRIDE * (c) + 0x00u)
#define CLM_CH_T0(c)          (CLM_CH_BASE + CLM_CH_STRIDE * (c) + 0x04u)
#define CLM_CH_CAL(c)         (CLM_CH_BASE + CLM_CH_STRIDE * (c) + 0x08u)
#define CLM_CH_ALARM(c)       (CLM_CH_BASE + CLM_CH_STRIDE * (c) + 0x0Cu)
#define CLM_CH_SINGLES(c)     (CLM_CH_BASE + CLM_CH_STRIDE * (c) + 0x10u)
#define CLM_CH_ACCEPTS(c)     (CLM_CH_BASE + CLM_CH_STRIDE * (c) + 0x14u)

#define CLM_ST_BASE           0x800u
#define CLM_ST_STRIDE         0x20u
#define CLM_ST_SINGLES_LO(c)  (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x00u)
#define CLM_ST_SINGLES_HI(c)  (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x04u)
#define CLM_ST_ACCEPTS_LO(c)  (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x08u)
#define CLM_ST_ACCEPTS_HI(c)  (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x0Cu)
#define CLM_ST_NORET(c)       (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x10u)
#define CLM_ST_SAT(c)         (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x14u)
#define CLM_ST_AMBIENT(c)     (CLM_ST_BASE + CLM_ST_STRIDE * (c) + 0x18u)

#define CLM_ID_VALUE          0x434C4D01u

/* BUILD */
#define CLM_BUILD_NUM_CH_SHIFT    0
#define CLM_BUILD_SPADS_SHIFT     8
#define CLM_BUILD_WIN_MAX_SHIFT   16
#define CLM_BUILD_ZONES_SHIFT     24
#define CLM_BUILD_ROWS_SHIFT      28
#define CLM_BUILD_ROWS_MASK       0x7u

/* CTRL */
#define CLM_CTRL_EN               (1u << 0)
#define CLM_CTRL_UPDATE           (1u << 1)
#define CLM_CTRL_CNT_CLR          (1u << 2)

/* STATUS */
#define CLM_STATUS_BUSY           (1u << 0)
#define CLM_STATUS_UPD_PENDING    (1u << 1)
#define CLM_STATUS_LINES_SHIFT    16
#define CLM_STATUS_LINES_MASK     0xFFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define CLM_IRQ_LINE              (1u << 0)
#define CLM_IRQ_DONE              (1u << 1)
#define CLM_IRQ_DMA               (1u << 2)
#define CLM_IRQ_STAT              (1u << 3)

/* PIX_ROW, the row of CH_MASK, CH_T0 and CH_CAL */
#define CLM_PIX_ROW_MASK          0x3u

/* STAT_STATUS and CH_ALARM */
#define CLM_STAT_STATUS_PERIODS_MASK  0xFFFFu
#define CLM_CH_ALARM_NORET_SHIFT      0
#define CLM_CH_ALARM_SAT_SHIFT        16

/* DMA */
#define CLM_DMA_CTRL_ARM          (1u << 0)
#define CLM_DMA_STATUS_BUSY       (1u << 0)
#define CLM_DMA_STATUS_DONE       (1u << 1)
#define CLM_DMA_STATUS_ERR_SHIFT  4
#define CLM_DMA_STATUS_ERR_MASK   0x3u
#define CLM_DMA_ERR_OK            0u
#define CLM_DMA_ERR_SLVERR        1u
#define CLM_DMA_ERR_DECERR        2u
#define CLM_DMA_ERR_OVERRUN       3u
#define CLM_DMA_CH_BYTES          768u

/* LINE */
#define CLM_LINE_KC_SHIFT         0
#define CLM_LINE_KF_SHIFT         8

/* DITHER */
#define CLM_DITHER_SEED_SHIFT     0
#define CLM_DITHER_EN             (1u << 16)

/* COINC */
#define CLM_COINC_N_SHIFT         0
#define CLM_COINC_WINDOW_SHIFT    8
#define CLM_COINC_HOLDOFF_SHIFT   16

/* PEAK */
#define CLM_PEAK_BOXCAR_SHIFT     0
#define CLM_PEAK_CFAR_K_SHIFT     8
#define CLM_PEAK_MIN_SEP_SHIFT    16

/* SPATIAL */
#define CLM_SPATIAL_MODE_SHIFT    0
#define CLM_SPATIAL_MODE_MASK     0x3u
#define CLM_SPATIAL_N_SHIFT       8
#define CLM_SPATIAL_N_MASK        0x1Fu
#define CLM_SPATIAL_WIN_SHIFT     16
#define CLM_SPATIAL_WIN_MASK      0xFu

/* BLOOM and BLOOM_SRC */
#define CLM_BLOOM_MODE_SHIFT      0
#define CLM_BLOOM_MODE_MASK       0x3u
#define CLM_BLOOM_MODE_OFF        0u
#define CLM_BLOOM_MODE_MARK       1u
#define CLM_BLOOM_MODE_CLEAR      2u
#define CLM_BLOOM_RADIUS_SHIFT    4
#define CLM_BLOOM_RADIUS_MASK     0x3u
#define CLM_BLOOM_SHIFT_SHIFT     8
#define CLM_BLOOM_SHIFT_MASK      0xFu
#define CLM_BLOOM_TOL_SHIFT       16
#define CLM_BLOOM_TOL_MASK        0xFFu
#define CLM_BLOOM_SRC_MIN_SHIFT   0
#define CLM_BLOOM_SRC_MIN_MASK    0x1FFFFu

/* FLASH */
#define CLM_FLASH_MODE            (1u << 0)
#define CLM_FLASH_ROW_SETTLE_SHIFT  8
#define CLM_FLASH_ROW_SETTLE_MASK   0xFFu

/* Record beat */
#define CLM_REC_ROW_SHIFT         62
#define CLM_REC_ROW_BITS          2
#define CLM_REC_CHAN_SHIFT        57
#define CLM_REC_ECHO_SHIFT        55
#define CLM_REC_VALID_SHIFT       54
#define CLM_REC_SAT_SHIFT         53
#define CLM_REC_RANGE_SHIFT       31
#define CLM_REC_RANGE_BITS        22
#define CLM_REC_INTEN_SHIFT       14
#define CLM_REC_INTEN_BITS        17
#define CLM_REC_WIDTH_SHIFT       7
#define CLM_REC_WIDTH_BITS        7
#define CLM_REC_CONF_SHIFT        0
#define CLM_REC_CONF_BITS         7

#endif
