// Register select decode shared by the register file and its read multiplexer.
package tvr_regs_sel_pkg;

  import tvr_pkg::*;
  import tvr_reg_pkg::*;

  // REGISTER SELECT
  typedef enum logic [6:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ACTIVE_PH,
    REG_ACTIVE_PERIOD,
    REG_VID_TARGET,
    REG_VID_SLEW,
    REG_BOOT_VID,
    REG_SS_SLEW,
    REG_VID_MAX,
    REG_VID_STATUS,
    REG_LOADLINE,
    REG_PERIOD,
    REG_PHASE_CNT,
    REG_PWM_MODE,
    REG_DT_RISE,
    REG_DT_FALL,
    REG_TON_MIN,
    REG_TOFF_MIN,
    REG_DE_THR,
    REG_DUTY_OL,
    REG_DUTY_MIN,
    REG_DUTY_MAX,
    REG_BAL_KP,
    REG_BAL_KI,
    REG_BAL_TRIM_MAX,
    REG_FF_GAIN,
    REG_COEF_SEL,
    REG_COEF,
    REG_COMP_STATUS,
    REG_SAMPLE_DROP_CNT,
    REG_PH_DWELL,
    REG_PH_ADD_THR,
    REG_PH_DROP_THR,
    REG_IADC_BLANK,
    REG_IFILT_SHIFT,
    REG_ISAT,
    REG_ITOTAL,
    REG_IOFFSET,
    REG_IGAIN,
    REG_IPHASE,
    REG_PROT_EN,
    REG_OVP_CFG,
    REG_UVP_CFG,
    REG_AOCP_THR,
    REG_AOCP_DEB,
    REG_OTP_CFG,
    REG_OCP_CNT,
    REG_HICCUP_CFG,
    REG_FAULT_LOG,
    REG_FAULT_TIME,
    REG_FAULT_CLR,
    REG_PG_WIN,
    REG_PROT_STATUS,
    REG_UVP_ARM,
    REG_TR_UP_LVL,
    REG_TR_UP_SLOPE,
    REG_TR_DN_LVL,
    REG_TR_DN_SLOPE,
    REG_TR_OVL_WIDTH,
    REG_TR_BLANK_WIDTH,
    REG_TR_CTRL,
    REG_TELEM_CFG,
    REG_TELEM_IOUT,
    REG_TELEM_IOUT_MIN,
    REG_TELEM_IOUT_MAX,
    REG_TELEM_VOUT,
    REG_TELEM_VOUT_MIN,
    REG_TELEM_VOUT_MAX,
    REG_ENERGY_LO,
    REG_ENERGY_HI,
    REG_TELEM_PH_I,
    REG_TELEM_PH_MIN,
    REG_TELEM_PH_MAX,
    REG_CAL_INTERVAL,
    REG_CAL_STATUS,
    REG_CAL_ERR,
    REG_DL_SCALE,
    REG_TUNE_CTRL,
    REG_TUNE_FREQ,
    REG_TUNE_AMP,
    REG_TUNE_AVG,
    REG_TUNE_SETTLE,
    REG_TUNE_PM_TARGET,
    REG_TUNE_GTOL,
    REG_TUNE_PTOL,
    REG_TUNE_MAX_ITER,
    REG_TUNE_TIMEOUT,
    REG_TUNE_STATUS,
    REG_TUNE_K,
    REG_TUNE_MIX,
    REG_TUNE_MAG_U,
    REG_TUNE_MAG_D,
    REG_TUNE_MARGIN,
    REG_TUNE_B,
    REG_COUNT
  } reg_e;

  localparam int unsigned NUM_REGS = int'(REG_COUNT);

  // BLOCK DECODE
  localparam int unsigned BLOCK_LSB = 6;  // per-phase and coefficient blocks span 64 bytes
  localparam int unsigned INDEX_W = 4;
  typedef logic [ADDR_W-BLOCK_LSB-1:0] block_t;
  typedef logic [INDEX_W-1:0] index_t;

  localparam block_t BLOCK_COEF = ADDR_COEF_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_IOFFSET = ADDR_IOFFSET_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_IGAIN = ADDR_IGAIN_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_IPHASE = ADDR_IPHASE_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_TELEM_PH_I = ADDR_TELEM_PH_I_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_TELEM_PH_MIN = ADDR_TELEM_PH_MIN_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_TELEM_PH_MAX = ADDR_TELEM_PH_MAX_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_DL_SCALE = ADDR_DL_SCALE_BASE[ADDR_W-1:BLOCK_LSB];
  localparam block_t BLOCK_TUNE_B = ADDR_TUNE_B_BASE[ADDR_W-1:BLOCK_LSB];

  localparam index_t LAST_MAP_PHASE = index_t'(MAX_PHASES - 1);
  localparam index_t LAST_PHASE = index_t'(NUM_PHASES - 1);
  localparam logic [2:0] LAST_COEF = 3'(NUM_COEF - 1);
  localparam int unsigned BANK_BIT = 3;  // of the index, 0x20 bank stride
  localparam index_t LAST_TUNE_B = index_t'(3);

  // PACKED FIELDS
  localparam int unsigned BUILD_VERSION_LSB = 8;
  localparam int unsigned DROP_CNT_W = 16;  // SAMPLE_DROP_CNT, saturating
  localparam int unsigned VID_REF_LSB = 16;
  localparam int unsigned PV_DEB_LSB = 8;  // OVP_CFG, UVP_CFG
  localparam int unsigned PV_THR_W = 7;
  localparam int unsigned OTP_HYST_LSB = 8;
  localparam int unsigned OTP_DEB_LSB = 16;
  localparam int unsigned HICCUP_RETRY_LSB = 16;
  localparam int unsigned LOG_PHASE_LSB = 8;
  localparam int unsigned LOG_VALID_BIT = 16;
  localparam int unsigned PROT_LOCKED_BIT = 8;
  localparam int unsigned TRIM_MAX_W = 13;
  localparam int unsigned CTRL_W = 8;
  localparam int unsigned PH_READ_W = 16;  // per-phase read fields

  function automatic reg_e decode(input addr_t addr);
    block_t block;
    index_t index;
    block  = addr[ADDR_W-1:BLOCK_LSB];
    index  = addr[BLOCK_LSB-1:2];
    decode = REG_NONE;
    case (addr)
      ADDR_ID: decode = REG_ID;
      ADDR_BUILD: decode = REG_BUILD;
      ADDR_CTRL: decode = REG_CTRL;
      ADDR_STATUS: decode = REG_STATUS;
      ADDR_IRQ_STATUS: decode = REG_IRQ_STATUS;
      ADDR_IRQ_ENABLE: decode = REG_IRQ_ENABLE;
      ADDR_ACTIVE_PH: decode = REG_ACTIVE_PH;
      ADDR_ACTIVE_PERIOD: decode = REG_ACTIVE_PERIOD;
      ADDR_VID_TARGET: decode = REG_VID_TARGET;
      ADDR_VID_SLEW: decode = REG_VID_SLEW;
      ADDR_BOOT_VID: decode = REG_BOOT_VID;
      ADDR_SS_SLEW: decode = REG_SS_SLEW;
      ADDR_VID_MAX: decode = REG_VID_MAX;
      ADDR_VID_STATUS: decode = REG_VID_STATUS;
      ADDR_LOADLINE: decode = REG_LOADLINE;
      ADDR_PERIOD: decode = REG_PERIOD;
      ADDR_PHASE_CNT: decode = REG_PHASE_CNT;
      ADDR_PWM_MODE: decode = REG_PWM_MODE;
      ADDR_DT_RISE: decode = REG_DT_RISE;
      ADDR_DT_FALL: decode = REG_DT_FALL;
      ADDR_TON_MIN: decode = REG_TON_MIN;
      ADDR_TOFF_MIN: decode = REG_TOFF_MIN;
      ADDR_DE_THR: decode = REG_DE_THR;
      ADDR_DUTY_OL: decode = REG_DUTY_OL;
      ADDR_DUTY_MIN: decode = REG_DUTY_MIN;
      ADDR_DUTY_MAX: decode = REG_DUTY_MAX;
      ADDR_BAL_KP: decode = REG_BAL_KP;
      ADDR_BAL_KI: decode = REG_BAL_KI;
      ADDR_BAL_TRIM_MAX: decode = REG_BAL_TRIM_MAX;
      ADDR_FF_GAIN: decode = REG_FF_GAIN;
      ADDR_COEF_SEL: decode = REG_COEF_SEL;
      ADDR_COMP_STATUS: decode = REG_COMP_STATUS;
      ADDR_SAMPLE_DROP_CNT: decode = REG_SAMPLE_DROP_CNT;
      ADDR_PH_DWELL: decode = REG_PH_DWELL;
      ADDR_PH_ADD_THR: decode = REG_PH_ADD_THR;
      ADDR_PH_DROP_THR: decode = REG_PH_DROP_THR;
      ADDR_IADC_BLANK: decode = REG_IADC_BLANK;
      ADDR_IFILT_SHIFT: decode = REG_IFILT_SHIFT;
      ADDR_ISAT: decode = REG_ISAT;
      ADDR_ITOTAL: decode = REG_ITOTAL;
      ADDR_PROT_EN: decode = REG_PROT_EN;
      ADDR_OVP_CFG: decode = REG_OVP_CFG;
      ADDR_UVP_CFG: decode = REG_UVP_CFG;
      ADDR_AOCP_THR: decode = REG_AOCP_THR;
      ADDR_AOCP_DEB: decode = REG_AOCP_DEB;
      ADDR_OTP_CFG: decode = REG_OTP_CFG;
      ADDR_OCP_CNT: decode = REG_OCP_CNT;
      ADDR_HICCUP_CFG: decode = REG_HICCUP_CFG;
      ADDR_FAULT_LOG: decode = REG_FAULT_LOG;
      ADDR_FAULT_TIME: decode = REG_FAULT_TIME;
      ADDR_FAULT_CLR: decode = REG_FAULT_CLR;
      ADDR_PG_WIN: decode = REG_PG_WIN;
      ADDR_PROT_STATUS: decode = REG_PROT_STATUS;
      ADDR_UVP_ARM: decode = REG_UVP_ARM;
      ADDR_TR_UP_LVL: decode = REG_TR_UP_LVL;
      ADDR_TR_UP_SLOPE: decode = REG_TR_UP_SLOPE;
      ADDR_TR_DN_LVL: decode = REG_TR_DN_LVL;
      ADDR_TR_DN_SLOPE: decode = REG_TR_DN_SLOPE;
      ADDR_TR_OVL_WIDTH: decode = REG_TR_OVL_WIDTH;
      ADDR_TR_BLANK_WIDTH: decode = REG_TR_BLANK_WIDTH;
      ADDR_TR_CTRL: decode = REG_TR_CTRL;
      ADDR_TELEM_CFG: decode = REG_TELEM_CFG;
      ADDR_TELEM_IOUT: decode = REG_TELEM_IOUT;
      ADDR_TELEM_IOUT_MIN: decode = REG_TELEM_IOUT_MIN;
      ADDR_TELEM_IOUT_MAX: decode = REG_TELEM_IOUT_MAX;
      ADDR_TELEM_VOUT: decode = REG_TELEM_VOUT;
      ADDR_TELEM_VOUT_MIN: decode = REG_TELEM_VOUT_MIN;
      ADDR_TELEM_VOUT_MAX: decode = REG_TELEM_VOUT_MAX;
      ADDR_ENERGY_LO: decode = REG_ENERGY_LO;
      ADDR_ENERGY_HI: decode = REG_ENERGY_HI;
      ADDR_CAL_INTERVAL: decode = REG_CAL_INTERVAL;
      ADDR_CAL_STATUS: decode = REG_CAL_STATUS;
      ADDR_CAL_ERR: decode = REG_CAL_ERR;
      ADDR_TUNE_CTRL: decode = REG_TUNE_CTRL;
      ADDR_TUNE_FREQ: decode = REG_TUNE_FREQ;
      ADDR_TUNE_AMP: decode = REG_TUNE_AMP;
      ADDR_TUNE_AVG: decode = REG_TUNE_AVG;
      ADDR_TUNE_SETTLE: decode = REG_TUNE_SETTLE;
      ADDR_TUNE_PM_TARGET: decode = REG_TUNE_PM_TARGET;
      ADDR_TUNE_GTOL: decode = REG_TUNE_GTOL;
      ADDR_TUNE_PTOL: decode = REG_TUNE_PTOL;
      ADDR_TUNE_MAX_ITER: decode = REG_TUNE_MAX_ITER;
      ADDR_TUNE_TIMEOUT: decode = REG_TUNE_TIMEOUT;
      ADDR_TUNE_STATUS: decode = REG_TUNE_STATUS;
      ADDR_TUNE_K: decode = REG_TUNE_K;
      ADDR_TUNE_MIX: decode = REG_TUNE_MIX;
      ADDR_TUNE_MAG_U: decode = REG_TUNE_MAG_U;
      ADDR_TUNE_MAG_D: decode = REG_TUNE_MAG_D;
      ADDR_TUNE_MARGIN: decode = REG_TUNE_MARGIN;
      default: begin
        if (addr[1:0] == 2'b00) begin
          if (block == BLOCK_COEF) begin
            if (index[2:0] <= LAST_COEF) decode = REG_COEF;
          end else if (block == BLOCK_TUNE_B) begin
            if (index <= LAST_TUNE_B) decode = REG_TUNE_B;
          end else if (index <= LAST_MAP_PHASE) begin
            case (block)
              BLOCK_IOFFSET: decode = REG_IOFFSET;
              BLOCK_IGAIN: decode = REG_IGAIN;
              BLOCK_IPHASE: decode = REG_IPHASE;
              BLOCK_TELEM_PH_I: decode = REG_TELEM_PH_I;
              BLOCK_TELEM_PH_MIN: decode = REG_TELEM_PH_MIN;
              BLOCK_TELEM_PH_MAX: decode = REG_TELEM_PH_MAX;
              BLOCK_DL_SCALE: decode = REG_DL_SCALE;
              default: decode = REG_NONE;
            endcase
          end
        end
      end
    endcase
  endfunction

  function automatic logic is_read_only(input reg_e sel);
    case (sel)
      REG_ID, REG_BUILD, REG_STATUS, REG_ACTIVE_PH, REG_ACTIVE_PERIOD, REG_VID_STATUS,
      REG_COMP_STATUS, REG_SAMPLE_DROP_CNT, REG_ITOTAL, REG_IPHASE, REG_FAULT_LOG, REG_FAULT_TIME,
      REG_PROT_STATUS, REG_TELEM_IOUT, REG_TELEM_IOUT_MIN, REG_TELEM_IOUT_MAX,
      REG_TELEM_VOUT, REG_TELEM_VOUT_MIN, REG_TELEM_VOUT_MAX, REG_ENERGY_LO,
      REG_ENERGY_HI, REG_TELEM_PH_I, REG_TELEM_PH_MIN, REG_TELEM_PH_MAX,
      REG_CAL_STATUS, REG_DL_SCALE, REG_TUNE_STATUS, REG_TUNE_K, REG_TUNE_MIX, REG_TUNE_MAG_U,
      REG_TUNE_MAG_D, REG_TUNE_MARGIN, REG_TUNE_B:
      is_read_only = 1'b1;
      default: is_read_only = 1'b0;
    endcase
  endfunction

  function automatic logic is_phase_block(input reg_e sel);
    case (sel)
      REG_IOFFSET, REG_IGAIN, REG_IPHASE, REG_TELEM_PH_I, REG_TELEM_PH_MIN,
      REG_TELEM_PH_MAX, REG_DL_SCALE:
      is_phase_block = 1'b1;
      default: is_phase_block = 1'b0;
    endcase
  endfunction

  // Tuning configuration, refused while a run is busy
  function automatic logic is_tune_cfg(input reg_e sel);
    case (sel)
      REG_TUNE_FREQ, REG_TUNE_AMP, REG_TUNE_AVG, REG_TUNE_SETTLE, REG_TUNE_PM_TARGET, REG_TUNE_GTOL,
      REG_TUNE_PTOL, REG_TUNE_MAX_ITER, REG_TUNE_TIMEOUT:
      is_tune_cfg = 1'b1;
      default: is_tune_cfg = 1'b0;
    endcase
  endfunction

endpackage
