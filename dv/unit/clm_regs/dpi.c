/* Register offsets and field positions taken from the C header */
#include "../../../include/clm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int clm_off_id(void) { return CLM_ID; }
int clm_off_build(void) { return CLM_BUILD; }
int clm_off_ctrl(void) { return CLM_CTRL; }
int clm_off_status(void) { return CLM_STATUS; }
int clm_off_irq_status(void) { return CLM_IRQ_STATUS; }
int clm_off_irq_enable(void) { return CLM_IRQ_ENABLE; }
int clm_off_pix_row(void) { return CLM_PIX_ROW; }
int clm_off_spatial(void) { return CLM_SPATIAL; }
int clm_off_line(void) { return CLM_LINE; }
int clm_off_period(void) { return CLM_PERIOD; }
int clm_off_line_count(void) { return CLM_LINE_COUNT; }
int clm_off_dither(void) { return CLM_DITHER; }
int clm_off_coinc(void) { return CLM_COINC; }
int clm_off_blank(void) { return CLM_BLANK; }
int clm_off_peak(void) { return CLM_PEAK; }
int clm_off_flash(void) { return CLM_FLASH; }
int clm_off_stat_period(void) { return CLM_STAT_PERIOD; }
int clm_off_stat_status(void) { return CLM_STAT_STATUS; }
int clm_off_alarm_noret(void) { return CLM_ALARM_NORET; }
int clm_off_alarm_sat(void) { return CLM_ALARM_SAT; }
int clm_off_bloom(void) { return CLM_BLOOM; }
int clm_off_bloom_src(void) { return CLM_BLOOM_SRC; }
int clm_off_dma_base(void) { return CLM_DMA_BASE; }
int clm_off_dma_mask(void) { return CLM_DMA_MASK; }
int clm_off_dma_ctrl(void) { return CLM_DMA_CTRL; }
int clm_off_dma_status(void) { return CLM_DMA_STATUS; }
int clm_off_dma_addr(void) { return CLM_DMA_ADDR; }
int clm_off_walk(int i) { return CLM_WALK(i); }
int clm_walk_entries(void) { return CLM_WALK_ENTRIES; }
int clm_off_ch_mask(int c) { return CLM_CH_MASK(c); }
int clm_off_ch_t0(int c) { return CLM_CH_T0(c); }
int clm_off_ch_cal(int c) { return CLM_CH_CAL(c); }
int clm_off_ch_singles(int c) { return CLM_CH_SINGLES(c); }
int clm_off_ch_accepts(int c) { return CLM_CH_ACCEPTS(c); }
int clm_off_ch_alarm(int c) { return CLM_CH_ALARM(c); }
int clm_ch_stride(void) { return CLM_CH_STRIDE; }
int clm_off_st_singles_lo(int c) { return CLM_ST_SINGLES_LO(c); }
int clm_off_st_singles_hi(int c) { return CLM_ST_SINGLES_HI(c); }
int clm_off_st_accepts_lo(int c) { return CLM_ST_ACCEPTS_LO(c); }
int clm_off_st_accepts_hi(int c) { return CLM_ST_ACCEPTS_HI(c); }
int clm_off_st_noret(int c) { return CLM_ST_NORET(c); }
int clm_off_st_sat(int c) { return CLM_ST_SAT(c); }
int clm_off_st_ambient(int c) { return CLM_ST_AMBIENT(c); }
unsigned clm_id_value(void) { return CLM_ID_VALUE; }

int clm_build_num_ch_shift(void) { return CLM_BUILD_NUM_CH_SHIFT; }
int clm_build_spads_shift(void) { return CLM_BUILD_SPADS_SHIFT; }
int clm_build_win_max_shift(void) { return CLM_BUILD_WIN_MAX_SHIFT; }
int clm_build_zones_shift(void) { return CLM_BUILD_ZONES_SHIFT; }
int clm_build_rows_shift(void) { return CLM_BUILD_ROWS_SHIFT; }
unsigned clm_pix_row_mask(void) { return CLM_PIX_ROW_MASK; }
unsigned clm_flash_mode(void) { return CLM_FLASH_MODE; }
int clm_flash_row_settle_shift(void) { return CLM_FLASH_ROW_SETTLE_SHIFT; }

unsigned clm_ctrl_en(void) { return CLM_CTRL_EN; }
unsigned clm_ctrl_update(void) { return CLM_CTRL_UPDATE; }
unsigned clm_ctrl_cnt_clr(void) { return CLM_CTRL_CNT_CLR; }
unsigned clm_status_busy(void) { return CLM_STATUS_BUSY; }
unsigned clm_status_upd_pending(void) { return CLM_STATUS_UPD_PENDING; }
int clm_status_lines_shift(void) { return CLM_STATUS_LINES_SHIFT; }
unsigned clm_irq_line(void) { return CLM_IRQ_LINE; }
unsigned clm_irq_done(void) { return CLM_IRQ_DONE; }
unsigned clm_irq_dma(void) { return CLM_IRQ_DMA; }
unsigned clm_irq_stat(void) { return CLM_IRQ_STAT; }

unsigned clm_stat_status_periods_mask(void) { return CLM_STAT_STATUS_PERIODS_MASK; }
int clm_ch_alarm_noret_shift(void) { return CLM_CH_ALARM_NORET_SHIFT; }
int clm_ch_alarm_sat_shift(void) { return CLM_CH_ALARM_SAT_SHIFT; }
unsigned clm_dma_ctrl_arm(void) { return CLM_DMA_CTRL_ARM; }
unsigned clm_dma_status_busy(void) { return CLM_DMA_STATUS_BUSY; }
unsigned clm_dma_status_done(void) { return CLM_DMA_STATUS_DONE; }
int clm_dma_status_err_shift(void) { return CLM_DMA_STATUS_ERR_SHIFT; }
unsigned clm_dma_status_err_mask(void) { return CLM_DMA_STATUS_ERR_MASK; }

int clm_spatial_mode_shift(void) { return CLM_SPATIAL_MODE_SHIFT; }
unsigned clm_spatial_mode_mask(void) { return CLM_SPATIAL_MODE_MASK; }
int clm_spatial_n_shift(void) { return CLM_SPATIAL_N_SHIFT; }
unsigned clm_spatial_n_mask(void) { return CLM_SPATIAL_N_MASK; }
int clm_spatial_win_shift(void) { return CLM_SPATIAL_WIN_SHIFT; }
unsigned clm_spatial_win_mask(void) { return CLM_SPATIAL_WIN_MASK; }
int clm_bloom_mode_shift(void) { return CLM_BLOOM_MODE_SHIFT; }
unsigned clm_bloom_mode_mask(void) { return CLM_BLOOM_MODE_MASK; }
int clm_bloom_radius_shift(void) { return CLM_BLOOM_RADIUS_SHIFT; }
unsigned clm_bloom_radius_mask(void) { return CLM_BLOOM_RADIUS_MASK; }
int clm_bloom_shift_shift(void) { return CLM_BLOOM_SHIFT_SHIFT; }
unsigned clm_bloom_shift_mask(void) { return CLM_BLOOM_SHIFT_MASK; }
int clm_bloom_tol_shift(void) { return CLM_BLOOM_TOL_SHIFT; }
unsigned clm_bloom_tol_mask(void) { return CLM_BLOOM_TOL_MASK; }
int clm_bloom_src_min_shift(void) { return CLM_BLOOM_SRC_MIN_SHIFT; }
unsigned clm_bloom_src_min_mask(void) { return CLM_BLOOM_SRC_MIN_MASK; }
int clm_line_kc_shift(void) { return CLM_LINE_KC_SHIFT; }
int clm_line_kf_shift(void) { return CLM_LINE_KF_SHIFT; }
int clm_dither_seed_shift(void) { return CLM_DITHER_SEED_SHIFT; }
unsigned clm_dither_en(void) { return CLM_DITHER_EN; }
int clm_coinc_n_shift(void) { return CLM_COINC_N_SHIFT; }
int clm_coinc_window_shift(void) { return CLM_COINC_WINDOW_SHIFT; }
int clm_coinc_holdoff_shift(void) { return CLM_COINC_HOLDOFF_SHIFT; }
int clm_peak_boxcar_shift(void) { return CLM_PEAK_BOXCAR_SHIFT; }
int clm_peak_cfar_k_shift(void) { return CLM_PEAK_CFAR_K_SHIFT; }
int clm_peak_min_sep_shift(void) { return CLM_PEAK_MIN_SEP_SHIFT; }

#ifdef __cplusplus
}
#endif
