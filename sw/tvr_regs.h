#ifndef TVR_REGS_H
#define TVR_REGS_H

/* IDENTIFICATION */
#define TVR_ADDR_W                     12u
#define TVR_ID_VALUE                   0x54565243u
#define TVR_VERSION                    0x01u

/* GLOBAL */
#define TVR_ADDR_ID                    0x000u
#define TVR_ADDR_BUILD                 0x004u
#define TVR_ADDR_CTRL                  0x008u
#define TVR_ADDR_STATUS                0x00Cu
#define TVR_ADDR_IRQ_STATUS            0x010u
#define TVR_ADDR_IRQ_ENABLE            0x014u
#define TVR_ADDR_ACTIVE_PH             0x018u
#define TVR_ADDR_ACTIVE_PERIOD         0x01Cu

/* SETPOINT */
#define TVR_ADDR_VID_TARGET            0x020u
#define TVR_ADDR_VID_SLEW              0x024u
#define TVR_ADDR_BOOT_VID              0x028u
#define TVR_ADDR_SS_SLEW               0x02Cu
#define TVR_ADDR_VID_MAX               0x030u
#define TVR_ADDR_VID_STATUS            0x034u
#define TVR_ADDR_LOADLINE              0x038u

/* DPWM, SHADOWED UNLESS NOTED */
#define TVR_ADDR_PERIOD                0x040u
#define TVR_ADDR_PHASE_CNT             0x044u
#define TVR_ADDR_PWM_MODE              0x048u
#define TVR_ADDR_DT_RISE               0x04Cu
#define TVR_ADDR_DT_FALL               0x050u
#define TVR_ADDR_TON_MIN               0x054u
#define TVR_ADDR_TOFF_MIN              0x058u
#define TVR_ADDR_DE_THR                0x05Cu
#define TVR_ADDR_DUTY_OL               0x060u  /* immediate */
#define TVR_ADDR_DUTY_MIN              0x064u  /* immediate */
#define TVR_ADDR_DUTY_MAX              0x068u  /* immediate */
#define TVR_ADDR_BAL_KP                0x06Cu
#define TVR_ADDR_BAL_KI                0x070u
#define TVR_ADDR_BAL_TRIM_MAX          0x074u

/* COMPENSATOR */
#define TVR_ADDR_FF_GAIN               0x078u
#define TVR_ADDR_COEF_SEL              0x07Cu
#define TVR_ADDR_COEF_BASE             0x080u
#define TVR_ADDR_COEF(bank, coef)      (TVR_ADDR_COEF_BASE + TVR_COEF_BANK_STRIDE * (bank) + 4u * (coef))
#define TVR_ADDR_COMP_STATUS           0x0C0u
#define TVR_ADDR_SAMPLE_DROP_CNT       0x0C4u
#define TVR_COEF_BANK_STRIDE           32u

/* COEFFICIENT ORDER WITHIN A BANK */
#define TVR_COEF_A1                    0u
#define TVR_COEF_A2                    1u
#define TVR_COEF_A3                    2u
#define TVR_COEF_B0                    3u
#define TVR_COEF_B1                    4u
#define TVR_COEF_B2                    5u
#define TVR_COEF_B3                    6u

/* PHASE MANAGER */
#define TVR_ADDR_PH_DWELL              0x0D0u
#define TVR_ADDR_PH_ADD_THR            0x0D4u
#define TVR_ADDR_PH_DROP_THR           0x0D8u

/* FRONT END */
#define TVR_ADDR_IADC_BLANK            0x100u
#define TVR_ADDR_IFILT_SHIFT           0x104u
#define TVR_ADDR_ISAT                  0x108u
#define TVR_ADDR_ITOTAL                0x10Cu
#define TVR_ADDR_IOFFSET_BASE          0x140u
#define TVR_ADDR_IOFFSET(k)            (TVR_ADDR_IOFFSET_BASE + 4u * (k))
#define TVR_ADDR_IGAIN_BASE            0x180u
#define TVR_ADDR_IGAIN(k)              (TVR_ADDR_IGAIN_BASE + 4u * (k))
#define TVR_ADDR_IPHASE_BASE           0x1C0u
#define TVR_ADDR_IPHASE(k)             (TVR_ADDR_IPHASE_BASE + 4u * (k))

/* PROTECTION */
#define TVR_ADDR_PROT_EN               0x200u
#define TVR_ADDR_OVP_CFG               0x204u
#define TVR_ADDR_UVP_CFG               0x208u
#define TVR_ADDR_AOCP_THR              0x20Cu
#define TVR_ADDR_AOCP_DEB              0x210u
#define TVR_ADDR_OTP_CFG               0x214u
#define TVR_ADDR_OCP_CNT               0x218u
#define TVR_ADDR_HICCUP_CFG            0x21Cu
#define TVR_ADDR_FAULT_LOG             0x220u
#define TVR_ADDR_FAULT_TIME            0x224u
#define TVR_ADDR_FAULT_CLR             0x228u
#define TVR_ADDR_PG_WIN                0x22Cu
#define TVR_ADDR_PROT_STATUS           0x230u
#define TVR_ADDR_UVP_ARM               0x234u

/* TRANSIENT RESPONDER */
#define TVR_ADDR_TR_UP_LVL             0x240u
#define TVR_ADDR_TR_UP_SLOPE           0x244u
#define TVR_ADDR_TR_DN_LVL             0x248u
#define TVR_ADDR_TR_DN_SLOPE           0x24Cu
#define TVR_ADDR_TR_OVL_WIDTH          0x250u
#define TVR_ADDR_TR_BLANK_WIDTH        0x254u
#define TVR_ADDR_TR_CTRL               0x258u

/* TELEMETRY */
#define TVR_ADDR_TELEM_CFG             0x280u
#define TVR_ADDR_TELEM_IOUT            0x284u
#define TVR_ADDR_TELEM_IOUT_MIN        0x288u
#define TVR_ADDR_TELEM_IOUT_MAX        0x28Cu
#define TVR_ADDR_TELEM_VOUT            0x290u
#define TVR_ADDR_TELEM_VOUT_MIN        0x294u
#define TVR_ADDR_TELEM_VOUT_MAX        0x298u
#define TVR_ADDR_ENERGY_LO             0x2A0u
#define TVR_ADDR_ENERGY_HI             0x2A4u
#define TVR_ADDR_TELEM_PH_I_BASE       0x2C0u
#define TVR_ADDR_TELEM_PH_I(k)         (TVR_ADDR_TELEM_PH_I_BASE + 4u * (k))
#define TVR_ADDR_TELEM_PH_MIN_BASE     0x300u
#define TVR_ADDR_TELEM_PH_MIN(k)       (TVR_ADDR_TELEM_PH_MIN_BASE + 4u * (k))
#define TVR_ADDR_TELEM_PH_MAX_BASE     0x340u
#define TVR_ADDR_TELEM_PH_MAX(k)       (TVR_ADDR_TELEM_PH_MAX_BASE + 4u * (k))

/* CALIBRATION */
#define TVR_ADDR_CAL_INTERVAL          0x380u
#define TVR_ADDR_CAL_STATUS            0x384u
#define TVR_ADDR_CAL_ERR               0x388u
#define TVR_ADDR_DL_SCALE_BASE         0x3C0u
#define TVR_ADDR_DL_SCALE(k)           (TVR_ADDR_DL_SCALE_BASE + 4u * (k))

/* CTRL FIELDS */
#define TVR_CTRL_EN_POS                0u
#define TVR_CTRL_EN_MSK                (1u << TVR_CTRL_EN_POS)
#define TVR_CTRL_HOLD_POS              1u
#define TVR_CTRL_HOLD_MSK              (1u << TVR_CTRL_HOLD_POS)
#define TVR_CTRL_OPEN_LOOP_POS         2u
#define TVR_CTRL_OPEN_LOOP_MSK         (1u << TVR_CTRL_OPEN_LOOP_POS)
#define TVR_CTRL_CAL_EN_POS            3u
#define TVR_CTRL_CAL_EN_MSK            (1u << TVR_CTRL_CAL_EN_POS)
#define TVR_CTRL_TR_EN_POS             4u
#define TVR_CTRL_TR_EN_MSK             (1u << TVR_CTRL_TR_EN_POS)
#define TVR_CTRL_HICCUP_EN_POS         5u
#define TVR_CTRL_HICCUP_EN_MSK         (1u << TVR_CTRL_HICCUP_EN_POS)
#define TVR_CTRL_AUTO_PH_POS           6u
#define TVR_CTRL_AUTO_PH_MSK           (1u << TVR_CTRL_AUTO_PH_POS)
#define TVR_CTRL_BAL_EN_POS            7u
#define TVR_CTRL_BAL_EN_MSK            (1u << TVR_CTRL_BAL_EN_POS)

/* PWM_MODE FIELDS */
#define TVR_MODE_DUAL_EDGE_POS         0u
#define TVR_MODE_DUAL_EDGE_MSK         (1u << TVR_MODE_DUAL_EDGE_POS)
#define TVR_MODE_DITHER_POS            1u
#define TVR_MODE_DITHER_MSK            (1u << TVR_MODE_DITHER_POS)
#define TVR_MODE_DIODE_EMU_POS         2u
#define TVR_MODE_DIODE_EMU_MSK         (1u << TVR_MODE_DIODE_EMU_POS)

/* STATUS FIELDS */
#define TVR_STATUS_RAIL_POS            0u  /* 3 bits, 0 off to 5 fault */
#define TVR_STATUS_RAIL_MSK            (0x7u << TVR_STATUS_RAIL_POS)
#define TVR_STATUS_FAULT_POS           3u
#define TVR_STATUS_FAULT_MSK           (1u << TVR_STATUS_FAULT_POS)
#define TVR_STATUS_PGOOD_POS           4u
#define TVR_STATUS_PGOOD_MSK           (1u << TVR_STATUS_PGOOD_POS)
#define TVR_STATUS_CAL_READY_POS       5u
#define TVR_STATUS_CAL_READY_MSK       (1u << TVR_STATUS_CAL_READY_POS)
#define TVR_STATUS_TABLE_BUSY_POS      6u
#define TVR_STATUS_TABLE_BUSY_MSK      (1u << TVR_STATUS_TABLE_BUSY_POS)
#define TVR_STATUS_RAMPING_POS         7u
#define TVR_STATUS_RAMPING_MSK         (1u << TVR_STATUS_RAMPING_POS)

/* IRQ FIELDS, SHARED BY IRQ_STATUS AND IRQ_ENABLE */
#define TVR_IRQ_RAMP_DONE_POS          0u
#define TVR_IRQ_RAMP_DONE_MSK          (1u << TVR_IRQ_RAMP_DONE_POS)
#define TVR_IRQ_FAULT_POS              1u
#define TVR_IRQ_FAULT_MSK              (1u << TVR_IRQ_FAULT_POS)
#define TVR_IRQ_DVFS_CONFLICT_POS      2u
#define TVR_IRQ_DVFS_CONFLICT_MSK      (1u << TVR_IRQ_DVFS_CONFLICT_POS)
#define TVR_IRQ_SAMPLE_DROP_POS        3u
#define TVR_IRQ_SAMPLE_DROP_MSK        (1u << TVR_IRQ_SAMPLE_DROP_POS)
#define TVR_IRQ_CAL_ERR_POS            4u
#define TVR_IRQ_CAL_ERR_MSK            (1u << TVR_IRQ_CAL_ERR_POS)
#define TVR_IRQ_ISAT_POS               5u
#define TVR_IRQ_ISAT_MSK               (1u << TVR_IRQ_ISAT_POS)
#define TVR_IRQ_TELEM_DONE_POS         6u
#define TVR_IRQ_TELEM_DONE_MSK         (1u << TVR_IRQ_TELEM_DONE_POS)
#define TVR_IRQ_PH_CHANGE_POS          7u
#define TVR_IRQ_PH_CHANGE_MSK          (1u << TVR_IRQ_PH_CHANGE_POS)
#define TVR_IRQ_TRANSIENT_POS          8u
#define TVR_IRQ_TRANSIENT_MSK          (1u << TVR_IRQ_TRANSIENT_POS)
#define TVR_NUM_IRQ                    9u

/* PROT_EN FIELDS */
#define TVR_PROT_OVP_POS               0u
#define TVR_PROT_OVP_MSK               (1u << TVR_PROT_OVP_POS)
#define TVR_PROT_UVP_POS               1u
#define TVR_PROT_UVP_MSK               (1u << TVR_PROT_UVP_POS)
#define TVR_PROT_AOCP_POS              2u
#define TVR_PROT_AOCP_MSK              (1u << TVR_PROT_AOCP_POS)
#define TVR_PROT_OTP_POS               3u
#define TVR_PROT_OTP_MSK               (1u << TVR_PROT_OTP_POS)
#define TVR_PROT_OCP_POS               4u
#define TVR_PROT_OCP_MSK               (1u << TVR_PROT_OCP_POS)

/* TR_CTRL FIELDS */
#define TVR_TR_CTRL_BRAKE_POS          0u
#define TVR_TR_CTRL_BRAKE_MSK          (1u << TVR_TR_CTRL_BRAKE_POS)
#define TVR_TR_CTRL_TIMED_POS          1u
#define TVR_TR_CTRL_TIMED_MSK          (1u << TVR_TR_CTRL_TIMED_POS)

/* FAULT_CLR FIELDS */
#define TVR_FAULT_CLR_LATCH_POS        0u
#define TVR_FAULT_CLR_LATCH_MSK        (1u << TVR_FAULT_CLR_LATCH_POS)
#define TVR_FAULT_CLR_LOG_POS          1u
#define TVR_FAULT_CLR_LOG_MSK          (1u << TVR_FAULT_CLR_LOG_POS)

/* RESET VALUES */
#define TVR_CTRL_RESET                 0x8u
#define TVR_VID_TARGET_RESET           0u
#define TVR_VID_SLEW_RESET             20u
#define TVR_BOOT_VID_RESET             1600u  /* 800 mV */
#define TVR_SS_SLEW_RESET              4u  /* 2 mV/us */
#define TVR_VID_MAX_RESET              2800u  /* 1400 mV */
#define TVR_LOADLINE_RESET             0u
#define TVR_PERIOD_RESET               13600u
#define TVR_PWM_MODE_RESET             0u
#define TVR_DT_RISE_RESET              136u  /* 10 ns */
#define TVR_DT_FALL_RESET              136u
#define TVR_TON_MIN_RESET              272u  /* 20 ns */
#define TVR_TOFF_MIN_RESET             544u  /* 40 ns */
#define TVR_DE_THR_RESET               0u
#define TVR_DUTY_OL_RESET              0u
#define TVR_DUTY_MIN_RESET             0u
#define TVR_DUTY_MAX_RESET             0xE000u
#define TVR_BAL_KP_RESET               16u
#define TVR_BAL_KI_RESET               4u
#define TVR_BAL_TRIM_MAX_RESET         1024u
#define TVR_FF_GAIN_RESET              11185u
#define TVR_PH_DWELL_RESET             4u
#define TVR_PH_ADD_THR_RESET           2560u  /* 40 A per phase */
#define TVR_PH_DROP_THR_RESET          1920u  /* 30 A per phase */
#define TVR_IADC_BLANK_RESET           16u
#define TVR_IFILT_SHIFT_RESET          3u
#define TVR_IGAIN_RESET                4096u
#define TVR_PROT_EN_RESET              0x1Fu
#define TVR_OVP_CFG_RESET              0x264u  /* 100 mV, 2 samples */
#define TVR_UVP_CFG_RESET              0x264u
#define TVR_AOCP_THR_RESET             0x7FFFFu
#define TVR_AOCP_DEB_RESET             425u
#define TVR_OTP_CFG_RESET              0x214C8u  /* 200, hysteresis 20, 2 samples */
#define TVR_OCP_CNT_RESET              4u
#define TVR_HICCUP_CFG_RESET           0x3019Fu  /* 415 x 1024 cycles, 3 retries */
#define TVR_PG_WIN_RESET               50u
#define TVR_UVP_ARM_RESET              42u  /* 42 x 1024 cycles, 101 us */
#define TVR_TR_UP_LVL_RESET            64u
#define TVR_TR_UP_SLOPE_RESET          40u  /* mV/us */
#define TVR_TR_DN_LVL_RESET            64u
#define TVR_TR_DN_SLOPE_RESET          40u  /* mV/us */
#define TVR_TR_OVL_WIDTH_RESET         96u
#define TVR_TR_BLANK_WIDTH_RESET       425u
#define TVR_TR_CTRL_RESET              1u  /* braking on, ending rule on */
#define TVR_TELEM_CFG_RESET            4u
#define TVR_CAL_INTERVAL_RESET         256u

/* LEGAL RANGES */
#define TVR_SLEW_MAX                   424u
#define TVR_IFILT_SHIFT_MAX            10u
#define TVR_TRIM_MAX_LIMIT             4089u

#endif
