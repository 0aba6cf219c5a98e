/* Register offsets for the top-level testbench */
#include <string.h>
#include "../../include/clm_regs.h"

#ifdef __cplusplus
extern "C" int clm_tb_reg(const char *name, int index);
#endif

int clm_tb_reg(const char *name, int index)
{
    if (!strcmp(name, "ID")) return CLM_ID;
    if (!strcmp(name, "BUILD")) return CLM_BUILD;
    if (!strcmp(name, "CTRL")) return CLM_CTRL;
    if (!strcmp(name, "STATUS")) return CLM_STATUS;
    if (!strcmp(name, "IRQ_STATUS")) return CLM_IRQ_STATUS;
    if (!strcmp(name, "IRQ_ENABLE")) return CLM_IRQ_ENABLE;
    if (!strcmp(name, "LINE")) return CLM_LINE;
    if (!strcmp(name, "PERIOD")) return CLM_PERIOD;
    if (!strcmp(name, "LINE_COUNT")) return CLM_LINE_COUNT;
    if (!strcmp(name, "DITHER")) return CLM_DITHER;
    if (!strcmp(name, "COINC")) return CLM_COINC;
    if (!strcmp(name, "BLANK")) return CLM_BLANK;
    if (!strcmp(name, "PEAK")) return CLM_PEAK;
    if (!strcmp(name, "WALK")) return CLM_WALK(index);
    if (!strcmp(name, "CH_MASK")) return CLM_CH_MASK(index);
    if (!strcmp(name, "CH_T0")) return CLM_CH_T0(index);
    if (!strcmp(name, "CH_CAL")) return CLM_CH_CAL(index);
    if (!strcmp(name, "CH_SINGLES")) return CLM_CH_SINGLES(index);
    if (!strcmp(name, "CH_ACCEPTS")) return CLM_CH_ACCEPTS(index);
    if (!strcmp(name, "ID_VALUE")) return (int)CLM_ID_VALUE;
    if (!strcmp(name, "CTRL_EN")) return CLM_CTRL_EN;
    if (!strcmp(name, "CTRL_UPDATE")) return CLM_CTRL_UPDATE;
    if (!strcmp(name, "CTRL_CNT_CLR")) return CLM_CTRL_CNT_CLR;
    if (!strcmp(name, "STATUS_BUSY")) return CLM_STATUS_BUSY;
    if (!strcmp(name, "DITHER_EN")) return CLM_DITHER_EN;
    if (!strcmp(name, "COINC_WINDOW_SHIFT")) return CLM_COINC_WINDOW_SHIFT;
    if (!strcmp(name, "COINC_HOLDOFF_SHIFT")) return CLM_COINC_HOLDOFF_SHIFT;
    if (!strcmp(name, "LINE_KF_SHIFT")) return CLM_LINE_KF_SHIFT;
    if (!strcmp(name, "PEAK_CFAR_K_SHIFT")) return CLM_PEAK_CFAR_K_SHIFT;
    if (!strcmp(name, "PEAK_MIN_SEP_SHIFT")) return CLM_PEAK_MIN_SEP_SHIFT;
    return -1;
}
