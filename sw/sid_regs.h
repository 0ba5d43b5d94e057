#ifndef SID_REGS_H
#define SID_REGS_H

#include <stdint.h>

/* global registers */
#define SID_ID                 0x0000u
#define SID_GLB_CTRL           0x0004u
#define SID_GLB_CMD            0x0008u
#define SID_SDM_DIV            0x000Cu
#define SID_GLB_STATUS         0x0010u
#define SID_GLB_IRQ_STATUS     0x0014u
#define SID_GLB_IRQ_ENABLE     0x0018u
#define SID_CAP_CTRL           0x0020u
#define SID_CAP_STATUS         0x0024u
#define SID_PM_COUNT(i)        (0x0040u + 4u * (uint32_t)(i))
#define SID_RES_PERIOD         0x0080u
#define SID_RES_AMPL           0x0084u
#define SID_RES_CMD            0x0088u
#define SID_RES_PERIOD_ACTIVE  0x008Cu
#define SID_RES_STATE          0x0090u
#define SID_RES_SET(r)         (0x00A0u + 4u * (uint32_t)(r))
#define SID_RES_SET_ACTIVE(r)  (0x00C0u + 4u * (uint32_t)(r))

#define SID_ID_VALUE           0x51D00100u

#define SID_GLB_CTRL_PARK      (1u << 0)
#define SID_GLB_CMD_RESTART    (1u << 0)
#define SID_GLB_CMD_CAP_TRIGGER (1u << 1)
#define SID_GLB_IRQ_CAP_TRIGGERED (1u << 0)
#define SID_GLB_IRQ_PARKED     (1u << 1)
#define SID_GLB_IRQ_RES_FAULT  (1u << 2)
#define SID_GLB_IRQ_RES_VALID  (1u << 3)

#define SID_PM_COUNT_WORDS     13u
#define SID_PM_COUNT_TOTAL     0u
#define SID_PM_COUNT_DP        1u
#define SID_PM_COUNT_CORDIC    2u
#define SID_PM_COUNT_FILTER0   3u
#define SID_PM_COUNT_CAP       7u
#define SID_PM_COUNT_MOD0      8u
#define SID_PM_COUNT_RES       12u

/* resolver excitation set and state */
#define SID_RES_PERIOD_MASK    0x1FFFFu
#define SID_RES_PERIOD_RESET   40000u
#define SID_RES_PERIOD_MIN     20000u
#define SID_RES_PERIOD_MAX     80000u
#define SID_RES_AMPL_MASK      0xFFFFu
#define SID_RES_AMPL_MAX       0x6666u
#define SID_RES_CMD_COMMIT     (1u << 0)

#define SID_RES_SET_OSR_SHIFT  0u
#define SID_RES_SET_OSR_MASK   0x1FFu
#define SID_RES_SET_DELAY_SHIFT 16u
#define SID_RES_SET_DELAY_MASK (0xFFFFu << 16)
#define SID_RES_SET_RESET      0x000000FAu
#define SID_RES_SET_VALUE(osr, delay) \
    (((uint32_t)(uint16_t)(delay) << 16) | ((uint32_t)(osr) & 0x1FFu))
#define SID_RES_OSR_MIN        16u
#define SID_RES_OSR_MAX        256u

#define SID_RES_STATE_ON(r)    (1u << (uint32_t)(r))
#define SID_RES_STATE_VALID(r) (1u << (8u + (uint32_t)(r)))
#define SID_RES_STATE_RUNNING  (1u << 16)

/* resolver blocks: resolver r = 2 * lender + pair */
#define SID_NUM_RES            8u
#define SID_RES_BASE           0x0800u
#define SID_RES_STRIDE         0x0040u
#define SID_RES(r)             (SID_RES_BASE + SID_RES_STRIDE * (uint32_t)(r))

#define SID_RES_KP(r)          (SID_RES(r) + 0x00u)
#define SID_RES_KI(r)          (SID_RES(r) + 0x04u)
#define SID_RES_MAG(r)         (SID_RES(r) + 0x08u)
#define SID_RES_DC(r)          (SID_RES(r) + 0x0Cu)
#define SID_RES_TRACK(r)       (SID_RES(r) + 0x10u)
#define SID_RES_ACQ(r)         (SID_RES(r) + 0x14u)
#define SID_RES_SPEED_MAX(r)   (SID_RES(r) + 0x18u)
#define SID_RES_ANGLE(r)       (SID_RES(r) + 0x20u)
#define SID_RES_SPEED(r)       (SID_RES(r) + 0x24u)
#define SID_RES_PSI(r)         (SID_RES(r) + 0x28u)
#define SID_RES_MAG_ST(r)      (SID_RES(r) + 0x2Cu)
#define SID_RES_ERROR(r)       (SID_RES(r) + 0x30u)
#define SID_RES_FLAGS(r)       (SID_RES(r) + 0x34u)
#define SID_RES_DC_ST(r)       (SID_RES(r) + 0x38u)
#define SID_RES_FAULT(r)       (SID_RES(r) + 0x3Cu)

#define SID_RES_GAIN_MANT_MASK 0xFFFFu
#define SID_RES_GAIN_SHIFT_SHIFT 16u
#define SID_RES_GAIN_SHIFT_MASK (0x1Fu << 16)
#define SID_RES_GAIN(mant, shift) \
    ((((uint32_t)(shift) & 0x1Fu) << 16) | ((uint32_t)(mant) & 0xFFFFu))
#define SID_RES_MAG_MIN_MASK   0xFFFFu
#define SID_RES_MAG_MAX_SHIFT  16u
#define SID_RES_MAG_MAX_MASK   (0xFFFFu << 16)
#define SID_RES_MAG_VALUE(min, max) (((uint32_t)(uint16_t)(max) << 16) | (uint32_t)(uint16_t)(min))
#define SID_RES_DC_LIMIT_MASK  0xFFFFu
#define SID_RES_DC_RAIL_CHECK  (1u << 16)
#define SID_RES_TRACK_ERR_LIMIT_MASK 0xFFFFu
#define SID_RES_TRACK_VALID_COUNT_SHIFT 16u
#define SID_RES_TRACK_VALID_COUNT_MASK (0xFFu << 16)
#define SID_RES_ACQ_LIMIT_MASK 0xFFFFu

#define SID_RES_FLAGS_ON       (1u << 0)
#define SID_RES_FLAGS_VALID    (1u << 1)
#define SID_RES_FLAGS_SETTLED  (1u << 2)
#define SID_RES_FLAGS_ACQUIRING (1u << 3)
#define SID_RES_FLAGS_FAULT    (1u << 4)
#define SID_RES_FLAGS_FAULTS_SHIFT 8u
#define SID_RES_FLAGS_FAULTS_MASK (0xFFu << 8)
#define SID_RES_FLAGS_UPDATES_SHIFT 16u
#define SID_RES_FLAGS_UPDATES_MASK (0xFFFFu << 16)
#define SID_RES_DC_ST_COS_SHIFT 16u

/* resolver fault bits, in RES_FAULT and RES_FLAGS[15:8] */
#define SID_RES_FAULT_MAG_LOW  (1u << 0)
#define SID_RES_FAULT_MAG_HIGH (1u << 1)
#define SID_RES_FAULT_RAIL     (1u << 2)
#define SID_RES_FAULT_DC       (1u << 3)
#define SID_RES_FAULT_TRACK    (1u << 4)
#define SID_RES_FAULT_SPEED    (1u << 5)
#define SID_RES_FAULT_ACQ      (1u << 6)
#define SID_RES_FAULT_CHANNEL  (1u << 7)

/* observer slots: slot s serves axis s, words as in a resolver block */
#define SID_NUM_OBS            4u
#define SID_OBS_BASE           0x0A00u
#define SID_OBS_STRIDE         0x0040u
#define SID_OBS(s)             (SID_OBS_BASE + SID_OBS_STRIDE * (uint32_t)(s))

#define SID_OBS_KP(s)          (SID_OBS(s) + 0x00u)
#define SID_OBS_KI(s)          (SID_OBS(s) + 0x04u)
#define SID_OBS_MAG(s)         (SID_OBS(s) + 0x08u)
#define SID_OBS_TRACK(s)       (SID_OBS(s) + 0x10u)
#define SID_OBS_ACQ(s)         (SID_OBS(s) + 0x14u)
#define SID_OBS_SPEED_MAX(s)   (SID_OBS(s) + 0x18u)
#define SID_OBS_ANGLE(s)       (SID_OBS(s) + 0x20u)
#define SID_OBS_SPEED(s)       (SID_OBS(s) + 0x24u)
#define SID_OBS_PSI(s)         (SID_OBS(s) + 0x28u)
#define SID_OBS_MAG_ST(s)      (SID_OBS(s) + 0x2Cu)
#define SID_OBS_ERROR(s)       (SID_OBS(s) + 0x30u)
#define SID_OBS_FLAGS(s)       (SID_OBS(s) + 0x34u)
#define SID_OBS_EMF(s)         (SID_OBS(s) + 0x38u)

#define SID_OBS_EMF_ALPHA_MASK 0xFFFFu
#define SID_OBS_EMF_BETA_SHIFT 16u
#define SID_OBS_EMF_BETA_MASK  (0xFFFFu << 16)

/* capture control and status */
#define SID_CAP_CTRL_ARM       (1u << 0)
#define SID_CAP_CTRL_FAULT_TRIGGER (1u << 1)
#define SID_CAP_CTRL_POST_SHIFT 8u
#define SID_CAP_CTRL_POST_MASK (0xFFu << 8)

#define SID_CAP_ST_STATE_MASK  0x3u
#define SID_CAP_STATE_IDLE     0u
#define SID_CAP_STATE_RUN      1u
#define SID_CAP_STATE_POST     2u
#define SID_CAP_STATE_FROZEN   3u
#define SID_CAP_ST_WRAPPED     (1u << 2)
#define SID_CAP_ST_FAULT       (1u << 3)
#define SID_CAP_ST_WPTR_SHIFT  8u
#define SID_CAP_ST_TRIG_PTR_SHIFT 16u
#define SID_CAP_ST_POST_LEFT_SHIFT 24u
#define SID_CAP_ST_FIELD_MASK  0xFFu

/* capture window: word k of the record in slot s */
#define SID_CAP_WINDOW_BASE    0x2000u
#define SID_CAP_SLOTS          256u
#define SID_CAP_RECORD_WORDS   4u
#define SID_CAP_WORD(s, k)     (SID_CAP_WINDOW_BASE + 16u * (uint32_t)(s) + 4u * (uint32_t)(k))

/* axis blocks */
#define SID_AXIS_BASE          0x1000u
#define SID_AXIS_STRIDE        0x0400u
#define SID_AXIS(n)            (SID_AXIS_BASE + SID_AXIS_STRIDE * (uint32_t)(n))

#define SID_AX_CTRL(n)         (SID_AXIS(n) + 0x000u)
#define SID_AX_CMD(n)          (SID_AXIS(n) + 0x004u)
#define SID_AX_REF(n)          (SID_AXIS(n) + 0x008u)
#define SID_AX_IRQ_STATUS(n)   (SID_AXIS(n) + 0x00Cu)
#define SID_AX_IRQ_ENABLE(n)   (SID_AXIS(n) + 0x010u)
#define SID_AX_CFG(n, w)       (SID_AXIS(n) + 0x100u + 4u * (uint32_t)(w))
#define SID_AX_PRM_SHADOW(n, w) (SID_AXIS(n) + 0x200u + 4u * (uint32_t)(w))
#define SID_AX_PRM_ACTIVE(n, w) (SID_AXIS(n) + 0x280u + 4u * (uint32_t)(w))
#define SID_AX_STATUS(n, w)    (SID_AXIS(n) + 0x300u + 4u * (uint32_t)(w))
#define SID_AX_COEF(n, w)      (SID_AXIS(n) + 0x080u + 4u * (uint32_t)(w))
#define SID_AX_SL(n, w)        (SID_AXIS(n) + 0x040u + 4u * (uint32_t)(w))

#define SID_CFG_WORDS          64u
#define SID_PRM_WORDS          32u
#define SID_STATUS_WORDS       64u
#define SID_COEF_WORDS         18u
#define SID_COEF_OBS_SALIENCY  16u
#define SID_COEF_OBS_WTS       17u

#define SID_AX_CTRL_ENABLE     (1u << 0)
#define SID_AX_CTRL_CH_EN_SHIFT 4u
#define SID_AX_CTRL_CH_EN_MASK (0xFu << 4)
#define SID_AX_CTRL_SAFE_LOW_SHORT (1u << 8)
#define SID_AX_CTRL_ANGLE_HALL (1u << 9)
#define SID_AX_CTRL_CAPTURE    (1u << 10)
#define SID_AX_CTRL_LEND       (1u << 11)
#define SID_AX_CTRL_RES_SOURCE (1u << 12)
#define SID_AX_CTRL_LENDER_SHIFT 13u
#define SID_AX_CTRL_LENDER_MASK (0x3u << 13)
#define SID_AX_CTRL_PAIR       (1u << 15)
#define SID_AX_CTRL_RESOLVER(r) ((((uint32_t)(r) >> 1) << 13) | (((uint32_t)(r) & 1u) << 15))
#define SID_AX_CTRL_SENSORLESS (1u << 16)

#define SID_AX_CMD_COMMIT      (1u << 0)
#define SID_AX_CMD_REARM       (1u << 1)
#define SID_AX_CMD_COEF_VALID  (1u << 2)

#define SID_AX_IRQ_TRIP        (1u << 0)
#define SID_AX_IRQ_OVERRUN     (1u << 1)
#define SID_AX_IRQ_LOCK_LOST   (1u << 2)
#define SID_AX_IRQ_INDEX       (1u << 3)
#define SID_AX_IRQ_APPLIED     (1u << 4)
#define SID_AX_IRQ_SKIPPED     (1u << 5)
#define SID_AX_IRQ_SL_MODE     (1u << 6)
#define SID_AX_IRQ_SL_LOST     (1u << 7)

#define SID_AX_REF_VALUE(id, iq) (((uint32_t)(uint16_t)(iq) << 16) | (uint32_t)(uint16_t)(id))

/* sensorless block of an axis: configuration words 0 to 6, status words 8 to 15 */
#define SID_AX_SL_ALIGN(n)     SID_AX_SL(n, 0u)
#define SID_AX_SL_TARGET(n)    SID_AX_SL(n, 1u)
#define SID_AX_SL_ACCEL(n)     SID_AX_SL(n, 2u)
#define SID_AX_SL_HANDOVER(n)  SID_AX_SL(n, 3u)
#define SID_AX_SL_LOW(n)       SID_AX_SL(n, 4u)
#define SID_AX_SL_STEP(n)      SID_AX_SL(n, 5u)
#define SID_AX_SL_TIMEOUT(n)   SID_AX_SL(n, 6u)
#define SID_AX_SL_STATE(n)     SID_AX_SL(n, 8u)
#define SID_AX_SL_FORCED_ANGLE(n) SID_AX_SL(n, 9u)
#define SID_AX_SL_FORCED_SPEED(n) SID_AX_SL(n, 10u)
#define SID_AX_SL_OBS_ANGLE(n) SID_AX_SL(n, 11u)
#define SID_AX_SL_OBS_SPEED(n) SID_AX_SL(n, 12u)
#define SID_AX_SL_OFFSET(n)    SID_AX_SL(n, 13u)
#define SID_AX_SL_ANGLE(n)     SID_AX_SL(n, 14u)
#define SID_AX_SL_SPEED(n)     SID_AX_SL(n, 15u)

#define SID_SL_ALIGN_ANGLE_MASK 0xFFFFu
#define SID_SL_ALIGN_SAMPLES_SHIFT 16u
#define SID_SL_ALIGN_SAMPLES_MASK (0xFFFFu << 16)
#define SID_SL_ALIGN_VALUE(angle, samples) \
    (((uint32_t)(uint16_t)(samples) << 16) | (uint32_t)(uint16_t)(angle))
#define SID_SL_TIMEOUT_MASK    0xFFFFu

#define SID_SL_STATE_MODE_MASK 0x3u
#define SID_SL_MODE_OFF        0u
#define SID_SL_MODE_FORCED     1u
#define SID_SL_MODE_OBSERVER   2u
#define SID_SL_MODE_LOST       3u
#define SID_SL_STATE_ALIGNING  (1u << 2)
#define SID_SL_STATE_SLOT_VALID (1u << 3)
#define SID_SL_STATE_LOST_CAUSE_SHIFT 4u
#define SID_SL_STATE_LOST_CAUSE_MASK (0x3u << 4)
#define SID_SL_LOST_TIMEOUT    1u
#define SID_SL_LOST_LOSS       2u
#define SID_SL_STATE_TIMEOUT_COUNT_SHIFT 16u
#define SID_SL_STATE_TIMEOUT_COUNT_MASK (0xFFFFu << 16)

/* parameter words */
#define SID_PRM_MODE           0u
#define SID_PRM_PERIOD         1u
#define SID_PRM_TIMER          2u
#define SID_PRM_VLIMIT         3u
#define SID_PRM_GAIN(c)        (4u + (uint32_t)(c))
#define SID_PRM_OFFSET(c)      (8u + (uint32_t)(c))
#define SID_PRM_KP_D           12u
#define SID_PRM_KI_D           13u
#define SID_PRM_KP_Q           14u
#define SID_PRM_KI_Q           15u
#define SID_PRM_KB             16u
#define SID_PRM_R              17u
#define SID_PRM_LD             18u
#define SID_PRM_LQ             19u
#define SID_PRM_PSI            20u
#define SID_PRM_TS             21u
#define SID_PRM_WSCALE         22u
#define SID_PRM_VDC_MIN        23u
#define SID_PRM_HYST_SCALE     24u
#define SID_PRM_HYST_BAND      25u
#define SID_PRM_HYST_DWELL     26u
#define SID_PRM_HYST_RATE      27u
#define SID_PRM_OBS_G1         28u
#define SID_PRM_OBS_G2         29u

#define SID_PRM_MODE_LAW_SHIFT 0u
#define SID_PRM_MODE_SAMPLE_SHIFT 2u
#define SID_PRM_MODE_ASYNC     (1u << 4)
#define SID_PRM_MODE_LOAD_SHIFT 5u
#define SID_PRM_MODE_FF        (1u << 7)
#define SID_PRM_VLIMIT_SHARE_SHIFT 16u

#define SID_LAW_PI             0u
#define SID_LAW_DEADBEAT       1u
#define SID_LAW_HYST_VAR       2u
#define SID_LAW_HYST_LIM       3u
#define SID_SAMPLE_ZERO        0u
#define SID_SAMPLE_PERIOD      1u
#define SID_SAMPLE_BOTH        2u
#define SID_SAMPLE_QUAD        3u
#define SID_LOAD_ZERO          0u
#define SID_LOAD_PERIOD        1u
#define SID_LOAD_BOTH          2u
#define SID_LOAD_IMMEDIATE     3u

/* coefficient words: value = mant * 2^(exp - 17) */
#define SID_COEF(mant, exp)    ((((uint32_t)(exp) & 0x3Fu) << 24) | ((uint32_t)(mant) & 0x3FFFFu))

/* configuration and status word ranges per unit */
#define SID_CFG_SDM_FIRST      0u
#define SID_CFG_PWM_FIRST      16u
#define SID_CFG_ENC_FIRST      24u
#define SID_CFG_PROT_FIRST     32u
#define SID_CFG_SCHED_FIRST    40u
#define SID_CFG_DP_FIRST       48u
#define SID_ST_SDM_FIRST       0u
#define SID_ST_ENC_FIRST       16u
#define SID_ST_PROT_FIRST      24u
#define SID_ST_SCHED_FIRST     32u
#define SID_ST_PWM_FIRST       40u
#define SID_ST_DP_FIRST        48u
#define SID_ST_HYST_FIRST      56u
#define SID_ST_SCHED_GATE_SKIPS 38u

/* trip causes */
#define SID_CAUSE_CMP_HIGH(c)  (1u << (0u + (uint32_t)(c)))
#define SID_CAUSE_CMP_LOW(c)   (1u << (4u + (uint32_t)(c)))
#define SID_CAUSE_DRV_FAULT(k) (1u << (8u + (uint32_t)(k)))
#define SID_CAUSE_ENCODER      (1u << 11)
#define SID_CAUSE_STUCK        (1u << 12)
#define SID_CAUSE_CLK_MISSING  (1u << 13)
#define SID_CAUSE_LOCK         (1u << 14)
#define SID_CAUSE_OVERRUN      (1u << 15)
#define SID_CAUSE_MISSED       (1u << 16)
#define SID_CAUSE_GATE_CONFLICT (1u << 17)
#define SID_CAUSE_RESET        (1u << 18)

#endif
