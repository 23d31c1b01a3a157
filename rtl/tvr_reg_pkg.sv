// Register addresses, fields and reset values seen over APB.
package tvr_reg_pkg;

  // Register block, header check and testbench each use part of the map.
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned ADDR_W = 12;
  typedef logic [ADDR_W-1:0] addr_t;

  localparam logic [31:0] ID_VALUE = 32'h5456_5243;
  localparam logic [7:0] VERSION = 8'h01;

  // GLOBAL
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_BUILD = 12'h004;
  localparam addr_t ADDR_CTRL = 12'h008;
  localparam addr_t ADDR_STATUS = 12'h00C;
  localparam addr_t ADDR_IRQ_STATUS = 12'h010;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h014;
  localparam addr_t ADDR_ACTIVE_PH = 12'h018;
  localparam addr_t ADDR_ACTIVE_PERIOD = 12'h01C;

  // SETPOINT
  localparam addr_t ADDR_VID_TARGET = 12'h020;
  localparam addr_t ADDR_VID_SLEW = 12'h024;
  localparam addr_t ADDR_BOOT_VID = 12'h028;
  localparam addr_t ADDR_SS_SLEW = 12'h02C;
  localparam addr_t ADDR_VID_MAX = 12'h030;
  localparam addr_t ADDR_VID_STATUS = 12'h034;
  localparam addr_t ADDR_LOADLINE = 12'h038;

  // DPWM, shadowed unless noted
  localparam addr_t ADDR_PERIOD = 12'h040;
  localparam addr_t ADDR_PHASE_CNT = 12'h044;
  localparam addr_t ADDR_PWM_MODE = 12'h048;
  localparam addr_t ADDR_DT_RISE = 12'h04C;
  localparam addr_t ADDR_DT_FALL = 12'h050;
  localparam addr_t ADDR_TON_MIN = 12'h054;
  localparam addr_t ADDR_TOFF_MIN = 12'h058;
  localparam addr_t ADDR_DE_THR = 12'h05C;
  localparam addr_t ADDR_DUTY_OL = 12'h060;  // immediate
  localparam addr_t ADDR_DUTY_MIN = 12'h064;  // immediate
  localparam addr_t ADDR_DUTY_MAX = 12'h068;  // immediate
  localparam addr_t ADDR_BAL_KP = 12'h06C;
  localparam addr_t ADDR_BAL_KI = 12'h070;
  localparam addr_t ADDR_BAL_TRIM_MAX = 12'h074;

  // COMPENSATOR
  localparam addr_t ADDR_FF_GAIN = 12'h078;
  localparam addr_t ADDR_COEF_SEL = 12'h07C;
  localparam addr_t ADDR_COEF_BASE = 12'h080;  // bank b, coefficient i: BASE + 0x20*b + 4*i
  localparam addr_t ADDR_COMP_STATUS = 12'h0C0;
  localparam addr_t ADDR_SAMPLE_DROP_CNT = 12'h0C4;
  localparam int unsigned COEF_BANK_STRIDE = 32;

  // coefficient order within a bank
  localparam int unsigned COEF_A1 = 0;
  localparam int unsigned COEF_A2 = 1;
  localparam int unsigned COEF_A3 = 2;
  localparam int unsigned COEF_B0 = 3;
  localparam int unsigned COEF_B1 = 4;
  localparam int unsigned COEF_B2 = 5;
  localparam int unsigned COEF_B3 = 6;

  // PHASE MANAGER
  localparam addr_t ADDR_PH_DWELL = 12'h0D0;
  localparam addr_t ADDR_PH_ADD_THR = 12'h0D4;
  localparam addr_t ADDR_PH_DROP_THR = 12'h0D8;

  // FRONT END
  localparam addr_t ADDR_IADC_BLANK = 12'h100;
  localparam addr_t ADDR_IFILT_SHIFT = 12'h104;
  localparam addr_t ADDR_ISAT = 12'h108;
  localparam addr_t ADDR_ITOTAL = 12'h10C;
  localparam addr_t ADDR_IOFFSET_BASE = 12'h140;
  localparam addr_t ADDR_IGAIN_BASE = 12'h180;
  localparam addr_t ADDR_IPHASE_BASE = 12'h1C0;

  // PROTECTION
  localparam addr_t ADDR_PROT_EN = 12'h200;
  localparam addr_t ADDR_OVP_CFG = 12'h204;
  localparam addr_t ADDR_UVP_CFG = 12'h208;
  localparam addr_t ADDR_AOCP_THR = 12'h20C;
  localparam addr_t ADDR_AOCP_DEB = 12'h210;
  localparam addr_t ADDR_OTP_CFG = 12'h214;
  localparam addr_t ADDR_OCP_CNT = 12'h218;
  localparam addr_t ADDR_HICCUP_CFG = 12'h21C;
  localparam addr_t ADDR_FAULT_LOG = 12'h220;
  localparam addr_t ADDR_FAULT_TIME = 12'h224;
  localparam addr_t ADDR_FAULT_CLR = 12'h228;
  localparam addr_t ADDR_PG_WIN = 12'h22C;
  localparam addr_t ADDR_PROT_STATUS = 12'h230;
  localparam addr_t ADDR_UVP_ARM = 12'h234;

  // TRANSIENT RESPONDER
  localparam addr_t ADDR_TR_UP_LVL = 12'h240;
  localparam addr_t ADDR_TR_UP_SLOPE = 12'h244;
  localparam addr_t ADDR_TR_DN_LVL = 12'h248;
  localparam addr_t ADDR_TR_DN_SLOPE = 12'h24C;
  localparam addr_t ADDR_TR_OVL_WIDTH = 12'h250;
  localparam addr_t ADDR_TR_BLANK_WIDTH = 12'h254;
  localparam addr_t ADDR_TR_CTRL = 12'h258;

  // TELEMETRY
  localparam addr_t ADDR_TELEM_CFG = 12'h280;
  localparam addr_t ADDR_TELEM_IOUT = 12'h284;
  localparam addr_t ADDR_TELEM_IOUT_MIN = 12'h288;
  localparam addr_t ADDR_TELEM_IOUT_MAX = 12'h28C;
  localparam addr_t ADDR_TELEM_VOUT = 12'h290;
  localparam addr_t ADDR_TELEM_VOUT_MIN = 12'h294;
  localparam addr_t ADDR_TELEM_VOUT_MAX = 12'h298;
  localparam addr_t ADDR_ENERGY_LO = 12'h2A0;
  localparam addr_t ADDR_ENERGY_HI = 12'h2A4;
  localparam addr_t ADDR_TELEM_PH_I_BASE = 12'h2C0;
  localparam addr_t ADDR_TELEM_PH_MIN_BASE = 12'h300;
  localparam addr_t ADDR_TELEM_PH_MAX_BASE = 12'h340;

  // CALIBRATION
  localparam addr_t ADDR_CAL_INTERVAL = 12'h380;
  localparam addr_t ADDR_CAL_STATUS = 12'h384;
  localparam addr_t ADDR_CAL_ERR = 12'h388;
  localparam addr_t ADDR_DL_SCALE_BASE = 12'h3C0;

  // CTRL FIELDS
  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_HOLD = 1;
  localparam int unsigned CTRL_OPEN_LOOP = 2;
  localparam int unsigned CTRL_CAL_EN = 3;
  localparam int unsigned CTRL_TR_EN = 4;
  localparam int unsigned CTRL_HICCUP_EN = 5;
  localparam int unsigned CTRL_AUTO_PH = 6;
  localparam int unsigned CTRL_BAL_EN = 7;

  // PWM_MODE FIELDS
  localparam int unsigned MODE_DUAL_EDGE = 0;
  localparam int unsigned MODE_DITHER = 1;
  localparam int unsigned MODE_DIODE_EMU = 2;

  // STATUS FIELDS
  localparam int unsigned STATUS_RAIL_LSB = 0;  // 3 bits, rail_state_e
  localparam int unsigned STATUS_FAULT = 3;
  localparam int unsigned STATUS_PGOOD = 4;
  localparam int unsigned STATUS_CAL_READY = 5;
  localparam int unsigned STATUS_TABLE_BUSY = 6;
  localparam int unsigned STATUS_RAMPING = 7;

  // IRQ FIELDS, shared by IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_RAMP_DONE = 0;
  localparam int unsigned IRQ_FAULT = 1;
  localparam int unsigned IRQ_DVFS_CONFLICT = 2;
  localparam int unsigned IRQ_SAMPLE_DROP = 3;
  localparam int unsigned IRQ_CAL_ERR = 4;
  localparam int unsigned IRQ_ISAT = 5;
  localparam int unsigned IRQ_TELEM_DONE = 6;
  localparam int unsigned IRQ_PH_CHANGE = 7;
  localparam int unsigned IRQ_TRANSIENT = 8;
  localparam int unsigned NUM_IRQ = 9;

  // PROT_EN FIELDS
  localparam int unsigned PROT_OVP = 0;
  localparam int unsigned PROT_UVP = 1;
  localparam int unsigned PROT_AOCP = 2;
  localparam int unsigned PROT_OTP = 3;
  localparam int unsigned PROT_OCP = 4;

  // TR_CTRL FIELDS
  localparam int unsigned TR_CTRL_BRAKE = 0;
  localparam int unsigned TR_CTRL_TIMED = 1;

  // FAULT_CLR FIELDS
  localparam int unsigned FAULT_CLR_LATCH = 0;
  localparam int unsigned FAULT_CLR_LOG = 1;

  // RESET VALUES
  localparam logic [31:0] CTRL_RESET = 32'h0000_0008;
  localparam logic [31:0] VID_TARGET_RESET = 32'd0;
  localparam logic [31:0] VID_SLEW_RESET = 32'd20;
  localparam logic [31:0] BOOT_VID_RESET = 32'd1600;  // 800 mV
  localparam logic [31:0] SS_SLEW_RESET = 32'd4;  // 2 mV/us
  localparam logic [31:0] VID_MAX_RESET = 32'd2800;  // 1400 mV
  localparam logic [31:0] LOADLINE_RESET = 32'd0;
  localparam logic [31:0] PERIOD_RESET = 32'd13600;
  localparam logic [31:0] PWM_MODE_RESET = 32'd0;
  localparam logic [31:0] DT_RISE_RESET = 32'd136;  // 10 ns
  localparam logic [31:0] DT_FALL_RESET = 32'd136;
  localparam logic [31:0] TON_MIN_RESET = 32'd272;  // 20 ns
  localparam logic [31:0] TOFF_MIN_RESET = 32'd544;  // 40 ns
  localparam logic [31:0] DE_THR_RESET = 32'd0;
  localparam logic [31:0] DUTY_OL_RESET = 32'd0;
  localparam logic [31:0] DUTY_MIN_RESET = 32'd0;
  localparam logic [31:0] DUTY_MAX_RESET = 32'hE000;
  localparam logic [31:0] BAL_KP_RESET = 32'd16;
  localparam logic [31:0] BAL_KI_RESET = 32'd4;
  localparam logic [31:0] BAL_TRIM_MAX_RESET = 32'd1024;
  localparam logic [31:0] FF_GAIN_RESET = 32'd11185;  // 12 V input
  localparam logic [31:0] PH_DWELL_RESET = 32'd4;
  localparam logic [31:0] PH_ADD_THR_RESET = 32'd2560;  // 40 A per phase
  localparam logic [31:0] PH_DROP_THR_RESET = 32'd1920;  // 30 A per phase
  localparam logic [31:0] IADC_BLANK_RESET = 32'd16;
  localparam logic [31:0] IFILT_SHIFT_RESET = 32'd3;
  localparam logic [31:0] IGAIN_RESET = 32'd4096;
  localparam logic [31:0] PROT_EN_RESET = 32'h1F;
  localparam logic [31:0] OVP_CFG_RESET = 32'h0000_0264;  // 100 mV, 2 samples
  localparam logic [31:0] UVP_CFG_RESET = 32'h0000_0264;
  localparam logic [31:0] AOCP_THR_RESET = 32'h0007_FFFF;
  localparam logic [31:0] AOCP_DEB_RESET = 32'd425;
  localparam logic [31:0] OTP_CFG_RESET = 32'h0002_14C8;  // 200, hysteresis 20, 2 samples
  localparam logic [31:0] OCP_CNT_RESET = 32'd4;
  localparam logic [31:0] HICCUP_CFG_RESET = 32'h0003_019F;  // 415 x 1024 cycles, 3 retries
  localparam logic [31:0] PG_WIN_RESET = 32'd50;
  localparam logic [31:0] UVP_ARM_RESET = 32'd42;  // 42 x 1024 cycles, 101 us
  localparam logic [31:0] TR_UP_LVL_RESET = 32'd64;
  localparam logic [31:0] TR_UP_SLOPE_RESET = 32'd40;  // mV/us
  localparam logic [31:0] TR_DN_LVL_RESET = 32'd64;
  localparam logic [31:0] TR_DN_SLOPE_RESET = 32'd40;  // mV/us
  localparam logic [31:0] TR_OVL_WIDTH_RESET = 32'd96;
  localparam logic [31:0] TR_BLANK_WIDTH_RESET = 32'd425;
  localparam logic [31:0] TR_CTRL_RESET = 32'h1;  // braking on, ending rule on
  localparam logic [31:0] TELEM_CFG_RESET = 32'd4;
  localparam logic [31:0] CAL_INTERVAL_RESET = 32'd256;

  // LEGAL RANGES
  localparam int unsigned SLEW_MAX = 424;
  localparam int unsigned IFILT_SHIFT_MAX = 10;
  localparam int unsigned TRIM_MAX_LIMIT = 4089;

  /* verilator lint_on UNUSEDPARAM */

endpackage
