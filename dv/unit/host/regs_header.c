#include <string.h>
#include "../../../sw/sid_regs.h"

#ifdef __cplusplus
extern "C"
#endif
int sid_header_value(const char *name, int index, int word)
{
    if (!strcmp(name, "ID")) return SID_ID;
    if (!strcmp(name, "GLB_CTRL")) return SID_GLB_CTRL;
    if (!strcmp(name, "GLB_CMD")) return SID_GLB_CMD;
    if (!strcmp(name, "SDM_DIV")) return SID_SDM_DIV;
    if (!strcmp(name, "GLB_STATUS")) return SID_GLB_STATUS;
    if (!strcmp(name, "GLB_IRQ_STATUS")) return SID_GLB_IRQ_STATUS;
    if (!strcmp(name, "GLB_IRQ_ENABLE")) return SID_GLB_IRQ_ENABLE;
    if (!strcmp(name, "CAP_CTRL")) return SID_CAP_CTRL;
    if (!strcmp(name, "CAP_STATUS")) return SID_CAP_STATUS;
    if (!strcmp(name, "PM_COUNT")) return SID_PM_COUNT(index);
    if (!strcmp(name, "ID_VALUE")) return (int)SID_ID_VALUE;
    if (!strcmp(name, "AX_CTRL")) return SID_AX_CTRL(index);
    if (!strcmp(name, "AX_CMD")) return SID_AX_CMD(index);
    if (!strcmp(name, "AX_REF")) return SID_AX_REF(index);
    if (!strcmp(name, "AX_IRQ_STATUS")) return SID_AX_IRQ_STATUS(index);
    if (!strcmp(name, "AX_IRQ_ENABLE")) return SID_AX_IRQ_ENABLE(index);
    if (!strcmp(name, "AX_CFG")) return SID_AX_CFG(index, word);
    if (!strcmp(name, "AX_PRM_SHADOW")) return SID_AX_PRM_SHADOW(index, word);
    if (!strcmp(name, "AX_PRM_ACTIVE")) return SID_AX_PRM_ACTIVE(index, word);
    if (!strcmp(name, "AX_STATUS")) return SID_AX_STATUS(index, word);
    if (!strcmp(name, "AX_COEF")) return SID_AX_COEF(index, word);
    if (!strcmp(name, "COEF_WORDS")) return SID_COEF_WORDS;
    if (!strcmp(name, "AX_CMD_COEF_VALID")) return SID_AX_CMD_COEF_VALID;
    if (!strcmp(name, "CAP_WORD")) return SID_CAP_WORD(index, word);
    if (!strcmp(name, "CAP_WINDOW_BASE")) return SID_CAP_WINDOW_BASE;
    if (!strcmp(name, "CAP_SLOTS")) return SID_CAP_SLOTS;
    if (!strcmp(name, "CAP_RECORD_WORDS")) return SID_CAP_RECORD_WORDS;
    if (!strcmp(name, "CAP_CTRL_ARM")) return SID_CAP_CTRL_ARM;
    if (!strcmp(name, "CAP_CTRL_FAULT_TRIGGER")) return SID_CAP_CTRL_FAULT_TRIGGER;
    if (!strcmp(name, "CAP_CTRL_POST_SHIFT")) return SID_CAP_CTRL_POST_SHIFT;
    if (!strcmp(name, "CAP_CTRL_POST_MASK")) return SID_CAP_CTRL_POST_MASK;
    if (!strcmp(name, "CAP_ST_STATE_MASK")) return SID_CAP_ST_STATE_MASK;
    if (!strcmp(name, "CAP_STATE")) {
        const unsigned states[] = {SID_CAP_STATE_IDLE, SID_CAP_STATE_RUN, SID_CAP_STATE_POST,
                                   SID_CAP_STATE_FROZEN};
        return (int)states[index];
    }
    if (!strcmp(name, "CAP_ST_WRAPPED")) return SID_CAP_ST_WRAPPED;
    if (!strcmp(name, "CAP_ST_FAULT")) return SID_CAP_ST_FAULT;
    if (!strcmp(name, "CAP_ST_WPTR_SHIFT")) return SID_CAP_ST_WPTR_SHIFT;
    if (!strcmp(name, "CAP_ST_TRIG_PTR_SHIFT")) return SID_CAP_ST_TRIG_PTR_SHIFT;
    if (!strcmp(name, "CAP_ST_POST_LEFT_SHIFT")) return SID_CAP_ST_POST_LEFT_SHIFT;
    if (!strcmp(name, "CAP_ST_FIELD_MASK")) return SID_CAP_ST_FIELD_MASK;
    if (!strcmp(name, "AX_CTRL_ENABLE")) return SID_AX_CTRL_ENABLE;
    if (!strcmp(name, "AX_CTRL_CH_EN_SHIFT")) return SID_AX_CTRL_CH_EN_SHIFT;
    if (!strcmp(name, "AX_CTRL_SAFE")) return SID_AX_CTRL_SAFE_LOW_SHORT;
    if (!strcmp(name, "AX_CTRL_ANGLE_SRC")) return SID_AX_CTRL_ANGLE_HALL;
    if (!strcmp(name, "AX_CTRL_CAPTURE")) return SID_AX_CTRL_CAPTURE;
    if (!strcmp(name, "AX_CMD_COMMIT")) return SID_AX_CMD_COMMIT;
    if (!strcmp(name, "AX_CMD_REARM")) return SID_AX_CMD_REARM;
    if (!strcmp(name, "AX_IRQ")) {
        const unsigned bits[] = {SID_AX_IRQ_TRIP, SID_AX_IRQ_OVERRUN, SID_AX_IRQ_LOCK_LOST,
                                 SID_AX_IRQ_INDEX, SID_AX_IRQ_APPLIED, SID_AX_IRQ_SKIPPED,
                                 SID_AX_IRQ_SL_MODE, SID_AX_IRQ_SL_LOST};
        return (int)bits[index];
    }
    if (!strcmp(name, "GLB_IRQ")) {
        const unsigned bits[] = {SID_GLB_IRQ_CAP_TRIGGERED, SID_GLB_IRQ_PARKED};
        return (int)bits[index];
    }
    if (!strcmp(name, "PRM")) {
        const unsigned words[] = {SID_PRM_MODE, SID_PRM_PERIOD, SID_PRM_TIMER, SID_PRM_VLIMIT,
                                  SID_PRM_GAIN(0), SID_PRM_OFFSET(0), SID_PRM_KP_D, SID_PRM_KI_D,
                                  SID_PRM_KP_Q, SID_PRM_KI_Q, SID_PRM_KB, SID_PRM_R, SID_PRM_LD,
                                  SID_PRM_LQ, SID_PRM_PSI, SID_PRM_TS, SID_PRM_WSCALE,
                                  SID_PRM_VDC_MIN, SID_PRM_HYST_BAND, SID_PRM_HYST_DWELL,
                                  SID_PRM_HYST_RATE, SID_PRM_HYST_SCALE, SID_PRM_OBS_G1,
                                  SID_PRM_OBS_G2};
        return (int)words[index];
    }
    if (!strcmp(name, "FIRST")) {
        const unsigned words[] = {SID_CFG_SDM_FIRST, SID_CFG_PWM_FIRST, SID_CFG_ENC_FIRST,
                                  SID_CFG_PROT_FIRST, SID_CFG_SCHED_FIRST, SID_CFG_DP_FIRST,
                                  SID_ST_SDM_FIRST, SID_ST_ENC_FIRST, SID_ST_PROT_FIRST,
                                  SID_ST_SCHED_FIRST, SID_ST_PWM_FIRST, SID_ST_DP_FIRST,
                                  SID_ST_HYST_FIRST, SID_ST_SCHED_GATE_SKIPS};
        return (int)words[index];
    }
    if (!strcmp(name, "CAUSE")) {
        const unsigned causes[] = {SID_CAUSE_CMP_HIGH(0), SID_CAUSE_CMP_LOW(0),
                                   SID_CAUSE_DRV_FAULT(0), SID_CAUSE_ENCODER, SID_CAUSE_STUCK,
                                   SID_CAUSE_CLK_MISSING, SID_CAUSE_LOCK, SID_CAUSE_OVERRUN,
                                   SID_CAUSE_MISSED, SID_CAUSE_GATE_CONFLICT, SID_CAUSE_RESET};
        return (int)causes[index];
    }
    if (!strcmp(name, "PM_COUNT_WORDS")) return SID_PM_COUNT_WORDS;
    if (!strcmp(name, "PM_COUNT_INDEX")) {
        const unsigned counts[] = {SID_PM_COUNT_TOTAL, SID_PM_COUNT_DP, SID_PM_COUNT_CORDIC,
                                   SID_PM_COUNT_FILTER0, SID_PM_COUNT_CAP, SID_PM_COUNT_MOD0,
                                   SID_PM_COUNT_RES};
        return (int)counts[index];
    }
    if (!strcmp(name, "GLB_IRQ_RES")) {
        const unsigned bits[] = {SID_GLB_IRQ_RES_FAULT, SID_GLB_IRQ_RES_VALID};
        return (int)bits[index];
    }
    if (!strcmp(name, "RES_PERIOD")) return SID_RES_PERIOD;
    if (!strcmp(name, "RES_AMPL")) return SID_RES_AMPL;
    if (!strcmp(name, "RES_CMD")) return SID_RES_CMD;
    if (!strcmp(name, "RES_PERIOD_ACTIVE")) return SID_RES_PERIOD_ACTIVE;
    if (!strcmp(name, "RES_STATE")) return SID_RES_STATE;
    if (!strcmp(name, "RES_SET")) return SID_RES_SET(index);
    if (!strcmp(name, "RES_SET_ACTIVE")) return SID_RES_SET_ACTIVE(index);
    if (!strcmp(name, "NUM_RES")) return SID_NUM_RES;
    if (!strcmp(name, "RES_BASE")) return SID_RES_BASE;
    if (!strcmp(name, "RES_STRIDE")) return SID_RES_STRIDE;
    if (!strcmp(name, "RES_BLOCK")) return SID_RES(index);
    if (!strcmp(name, "RES_WORD")) {
        /* word 7 is reserved and has no name */
        const unsigned words[] = {SID_RES_KP(index), SID_RES_KI(index), SID_RES_MAG(index),
                                  SID_RES_DC(index), SID_RES_TRACK(index), SID_RES_ACQ(index),
                                  SID_RES_SPEED_MAX(index), 0u, SID_RES_ANGLE(index),
                                  SID_RES_SPEED(index), SID_RES_PSI(index), SID_RES_MAG_ST(index),
                                  SID_RES_ERROR(index), SID_RES_FLAGS(index), SID_RES_DC_ST(index),
                                  SID_RES_FAULT(index)};
        return (int)words[word];
    }
    if (!strcmp(name, "RES_CFG_MASK")) {
        const unsigned masks[] = {
            SID_RES_GAIN_MANT_MASK | SID_RES_GAIN_SHIFT_MASK,
            SID_RES_GAIN(0xFFFFu, 0x1Fu),
            SID_RES_MAG_MIN_MASK | SID_RES_MAG_MAX_MASK,
            SID_RES_DC_LIMIT_MASK | SID_RES_DC_RAIL_CHECK,
            SID_RES_TRACK_ERR_LIMIT_MASK | SID_RES_TRACK_VALID_COUNT_MASK,
            SID_RES_ACQ_LIMIT_MASK,
            0xFFFFFFFFu};
        return (int)masks[index];
    }
    if (!strcmp(name, "RES_MAG_VALUE")) return (int)SID_RES_MAG_VALUE(index, word);
    if (!strcmp(name, "RES_MAG_MAX_SHIFT")) return SID_RES_MAG_MAX_SHIFT;
    if (!strcmp(name, "RES_GAIN_SHIFT_SHIFT")) return SID_RES_GAIN_SHIFT_SHIFT;
    if (!strcmp(name, "RES_TRACK_VALID_COUNT_SHIFT")) return SID_RES_TRACK_VALID_COUNT_SHIFT;
    if (!strcmp(name, "RES_DC_RAIL_CHECK")) return SID_RES_DC_RAIL_CHECK;
    if (!strcmp(name, "RES_DC_ST_COS_SHIFT")) return SID_RES_DC_ST_COS_SHIFT;
    if (!strcmp(name, "RES_PERIOD_MASK")) return SID_RES_PERIOD_MASK;
    if (!strcmp(name, "RES_PERIOD_RESET")) return SID_RES_PERIOD_RESET;
    if (!strcmp(name, "RES_PERIOD_MIN")) return SID_RES_PERIOD_MIN;
    if (!strcmp(name, "RES_PERIOD_MAX")) return SID_RES_PERIOD_MAX;
    if (!strcmp(name, "RES_AMPL_MASK")) return SID_RES_AMPL_MASK;
    if (!strcmp(name, "RES_AMPL_MAX")) return SID_RES_AMPL_MAX;
    if (!strcmp(name, "RES_CMD_COMMIT")) return SID_RES_CMD_COMMIT;
    if (!strcmp(name, "RES_SET_OSR_SHIFT")) return SID_RES_SET_OSR_SHIFT;
    if (!strcmp(name, "RES_SET_OSR_MASK")) return SID_RES_SET_OSR_MASK;
    if (!strcmp(name, "RES_SET_DELAY_SHIFT")) return SID_RES_SET_DELAY_SHIFT;
    if (!strcmp(name, "RES_SET_DELAY_MASK")) return (int)SID_RES_SET_DELAY_MASK;
    if (!strcmp(name, "RES_SET_RESET")) return SID_RES_SET_RESET;
    if (!strcmp(name, "RES_SET_VALUE")) return (int)SID_RES_SET_VALUE(index, word);
    if (!strcmp(name, "RES_OSR_MIN")) return SID_RES_OSR_MIN;
    if (!strcmp(name, "RES_OSR_MAX")) return SID_RES_OSR_MAX;
    if (!strcmp(name, "RES_STATE_ON")) return SID_RES_STATE_ON(index);
    if (!strcmp(name, "RES_STATE_VALID")) return SID_RES_STATE_VALID(index);
    if (!strcmp(name, "RES_STATE_RUNNING")) return SID_RES_STATE_RUNNING;
    if (!strcmp(name, "RES_FLAGS")) {
        const unsigned bits[] = {SID_RES_FLAGS_ON, SID_RES_FLAGS_VALID, SID_RES_FLAGS_SETTLED,
                                 SID_RES_FLAGS_ACQUIRING, SID_RES_FLAGS_FAULT};
        return (int)bits[index];
    }
    if (!strcmp(name, "RES_FLAGS_FAULTS_SHIFT")) return SID_RES_FLAGS_FAULTS_SHIFT;
    if (!strcmp(name, "RES_FLAGS_FAULTS_MASK")) return SID_RES_FLAGS_FAULTS_MASK;
    if (!strcmp(name, "RES_FLAGS_UPDATES_SHIFT")) return SID_RES_FLAGS_UPDATES_SHIFT;
    if (!strcmp(name, "RES_FLAGS_UPDATES_MASK")) return (int)SID_RES_FLAGS_UPDATES_MASK;
    if (!strcmp(name, "RES_FAULT_BIT")) {
        const unsigned bits[] = {SID_RES_FAULT_MAG_LOW, SID_RES_FAULT_MAG_HIGH, SID_RES_FAULT_RAIL,
                                 SID_RES_FAULT_DC, SID_RES_FAULT_TRACK, SID_RES_FAULT_SPEED,
                                 SID_RES_FAULT_ACQ, SID_RES_FAULT_CHANNEL};
        return (int)bits[index];
    }
    if (!strcmp(name, "AX_CTRL_LEND")) return SID_AX_CTRL_LEND;
    if (!strcmp(name, "AX_CTRL_RES_SOURCE")) return SID_AX_CTRL_RES_SOURCE;
    if (!strcmp(name, "AX_CTRL_LENDER_SHIFT")) return SID_AX_CTRL_LENDER_SHIFT;
    if (!strcmp(name, "AX_CTRL_LENDER_MASK")) return SID_AX_CTRL_LENDER_MASK;
    if (!strcmp(name, "AX_CTRL_PAIR")) return SID_AX_CTRL_PAIR;
    if (!strcmp(name, "AX_CTRL_RESOLVER")) return SID_AX_CTRL_RESOLVER(index);
    if (!strcmp(name, "AX_CTRL_SENSORLESS")) return SID_AX_CTRL_SENSORLESS;
    if (!strcmp(name, "COEF_OBS")) {
        const unsigned words[] = {SID_COEF_OBS_SALIENCY, SID_COEF_OBS_WTS};
        return (int)words[index];
    }
    if (!strcmp(name, "AX_SL")) return SID_AX_SL(index, word);
    if (!strcmp(name, "AX_SL_WORD")) {
        /* word 7 is reserved and has no name */
        const unsigned words[] = {SID_AX_SL_ALIGN(index), SID_AX_SL_TARGET(index),
                                  SID_AX_SL_ACCEL(index), SID_AX_SL_HANDOVER(index),
                                  SID_AX_SL_LOW(index), SID_AX_SL_STEP(index),
                                  SID_AX_SL_TIMEOUT(index), 0u, SID_AX_SL_STATE(index),
                                  SID_AX_SL_FORCED_ANGLE(index), SID_AX_SL_FORCED_SPEED(index),
                                  SID_AX_SL_OBS_ANGLE(index), SID_AX_SL_OBS_SPEED(index),
                                  SID_AX_SL_OFFSET(index), SID_AX_SL_ANGLE(index),
                                  SID_AX_SL_SPEED(index)};
        return (int)words[word];
    }
    if (!strcmp(name, "AX_SL_NAMED")) {
        const unsigned words[] = {SID_AX_SL_ALIGN(0), SID_AX_SL_TARGET(0), SID_AX_SL_ACCEL(0),
                                  SID_AX_SL_HANDOVER(0), SID_AX_SL_LOW(0), SID_AX_SL_STEP(0),
                                  SID_AX_SL_TIMEOUT(0), SID_AX_SL_STATE(0),
                                  SID_AX_SL_FORCED_ANGLE(0), SID_AX_SL_FORCED_SPEED(0),
                                  SID_AX_SL_OBS_ANGLE(0), SID_AX_SL_OBS_SPEED(0),
                                  SID_AX_SL_OFFSET(0), SID_AX_SL_ANGLE(0), SID_AX_SL_SPEED(0)};
        return (int)words[index];
    }
    if (!strcmp(name, "OBS_NAMED")) {
        const unsigned words[] = {SID_OBS_KP(0), SID_OBS_KI(0), SID_OBS_MAG(0), SID_OBS_TRACK(0),
                                  SID_OBS_ACQ(0), SID_OBS_SPEED_MAX(0), SID_OBS_ANGLE(0),
                                  SID_OBS_SPEED(0), SID_OBS_PSI(0), SID_OBS_MAG_ST(0),
                                  SID_OBS_ERROR(0), SID_OBS_FLAGS(0), SID_OBS_EMF(0)};
        return (int)words[index];
    }
    if (!strcmp(name, "SL_CFG_MASK")) {
        const unsigned masks[] = {SID_SL_ALIGN_ANGLE_MASK | SID_SL_ALIGN_SAMPLES_MASK,
                                  0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
                                  0xFFFFFFFFu, SID_SL_TIMEOUT_MASK, 0u};
        return (int)masks[index];
    }
    if (!strcmp(name, "SL_ALIGN_SAMPLES_SHIFT")) return SID_SL_ALIGN_SAMPLES_SHIFT;
    if (!strcmp(name, "SL_ALIGN_VALUE")) return (int)SID_SL_ALIGN_VALUE(index, word);
    if (!strcmp(name, "SL_STATE_MODE_MASK")) return SID_SL_STATE_MODE_MASK;
    if (!strcmp(name, "SL_MODE")) {
        const unsigned modes[] = {SID_SL_MODE_OFF, SID_SL_MODE_FORCED, SID_SL_MODE_OBSERVER,
                                  SID_SL_MODE_LOST};
        return (int)modes[index];
    }
    if (!strcmp(name, "SL_STATE_ALIGNING")) return SID_SL_STATE_ALIGNING;
    if (!strcmp(name, "SL_STATE_SLOT_VALID")) return SID_SL_STATE_SLOT_VALID;
    if (!strcmp(name, "SL_STATE_LOST_CAUSE_SHIFT")) return SID_SL_STATE_LOST_CAUSE_SHIFT;
    if (!strcmp(name, "SL_STATE_LOST_CAUSE_MASK")) return SID_SL_STATE_LOST_CAUSE_MASK;
    if (!strcmp(name, "SL_LOST")) {
        const unsigned causes[] = {SID_SL_LOST_TIMEOUT, SID_SL_LOST_LOSS};
        return (int)causes[index];
    }
    if (!strcmp(name, "SL_STATE_TIMEOUT_COUNT_SHIFT")) return SID_SL_STATE_TIMEOUT_COUNT_SHIFT;
    if (!strcmp(name, "SL_STATE_TIMEOUT_COUNT_MASK")) return (int)SID_SL_STATE_TIMEOUT_COUNT_MASK;
    if (!strcmp(name, "NUM_OBS")) return SID_NUM_OBS;
    if (!strcmp(name, "OBS_BASE")) return SID_OBS_BASE;
    if (!strcmp(name, "OBS_STRIDE")) return SID_OBS_STRIDE;
    if (!strcmp(name, "OBS_BLOCK")) return SID_OBS(index);
    if (!strcmp(name, "OBS_WORD")) {
        /* words 3, 7 and 15 have no name: DC is unused, 7 and 15 are reserved */
        const unsigned words[] = {SID_OBS_KP(index), SID_OBS_KI(index), SID_OBS_MAG(index), 0u,
                                  SID_OBS_TRACK(index), SID_OBS_ACQ(index),
                                  SID_OBS_SPEED_MAX(index), 0u, SID_OBS_ANGLE(index),
                                  SID_OBS_SPEED(index), SID_OBS_PSI(index), SID_OBS_MAG_ST(index),
                                  SID_OBS_ERROR(index), SID_OBS_FLAGS(index), SID_OBS_EMF(index),
                                  0u};
        return (int)words[word];
    }
    if (!strcmp(name, "OBS_EMF_BETA_SHIFT")) return SID_OBS_EMF_BETA_SHIFT;
    if (!strcmp(name, "OBS_EMF_MASK")) return (int)(SID_OBS_EMF_ALPHA_MASK | SID_OBS_EMF_BETA_MASK);
    return -1;
}
