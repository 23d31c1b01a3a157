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
  typedef logic [NUM_REGS-1:0] reg_hit_t;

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

  // One-hot select straight from the address, so that the read multiplexer does not wait for
  // an encoded select. Single registers never lie in a block.
  function automatic reg_hit_t decode_hit(input addr_t addr);
    block_t block;
    index_t index;
    logic   aligned;
    block = addr[ADDR_W-1:BLOCK_LSB];
    index = addr[BLOCK_LSB-1:2];
    aligned = (addr[1:0] == 2'b00);
    decode_hit = '0;

    // single registers
    decode_hit[REG_ID] = (addr == ADDR_ID);
    decode_hit[REG_BUILD] = (addr == ADDR_BUILD);
    decode_hit[REG_CTRL] = (addr == ADDR_CTRL);
    decode_hit[REG_STATUS] = (addr == ADDR_STATUS);
    decode_hit[REG_IRQ_STATUS] = (addr == ADDR_IRQ_STATUS);
    decode_hit[REG_IRQ_ENABLE] = (addr == ADDR_IRQ_ENABLE);
    decode_hit[REG_ACTIVE_PH] = (addr == ADDR_ACTIVE_PH);
    decode_hit[REG_ACTIVE_PERIOD] = (addr == ADDR_ACTIVE_PERIOD);
    decode_hit[REG_VID_TARGET] = (addr == ADDR_VID_TARGET);
    decode_hit[REG_VID_SLEW] = (addr == ADDR_VID_SLEW);
    decode_hit[REG_BOOT_VID] = (addr == ADDR_BOOT_VID);
    decode_hit[REG_SS_SLEW] = (addr == ADDR_SS_SLEW);
    decode_hit[REG_VID_MAX] = (addr == ADDR_VID_MAX);
    decode_hit[REG_VID_STATUS] = (addr == ADDR_VID_STATUS);
    decode_hit[REG_LOADLINE] = (addr == ADDR_LOADLINE);
    decode_hit[REG_PERIOD] = (addr == ADDR_PERIOD);
    decode_hit[REG_PHASE_CNT] = (addr == ADDR_PHASE_CNT);
    decode_hit[REG_PWM_MODE] = (addr == ADDR_PWM_MODE);
    decode_hit[REG_DT_RISE] = (addr == ADDR_DT_RISE);
    decode_hit[REG_DT_FALL] = (addr == ADDR_DT_FALL);
    decode_hit[REG_TON_MIN] = (addr == ADDR_TON_MIN);
    decode_hit[REG_TOFF_MIN] = (addr == ADDR_TOFF_MIN);
    decode_hit[REG_DE_THR] = (addr == ADDR_DE_THR);
    decode_hit[REG_DUTY_OL] = (addr == ADDR_DUTY_OL);
    decode_hit[REG_DUTY_MIN] = (addr == ADDR_DUTY_MIN);
    decode_hit[REG_DUTY_MAX] = (addr == ADDR_DUTY_MAX);
    decode_hit[REG_BAL_KP] = (addr == ADDR_BAL_KP);
    decode_hit[REG_BAL_KI] = (addr == ADDR_BAL_KI);
    decode_hit[REG_BAL_TRIM_MAX] = (addr == ADDR_BAL_TRIM_MAX);
    decode_hit[REG_FF_GAIN] = (addr == ADDR_FF_GAIN);
    decode_hit[REG_COEF_SEL] = (addr == ADDR_COEF_SEL);
    decode_hit[REG_COMP_STATUS] = (addr == ADDR_COMP_STATUS);
    decode_hit[REG_SAMPLE_DROP_CNT] = (addr == ADDR_SAMPLE_DROP_CNT);
    decode_hit[REG_PH_DWELL] = (addr == ADDR_PH_DWELL);
    decode_hit[REG_PH_ADD_THR] = (addr == ADDR_PH_ADD_THR);
    decode_hit[REG_PH_DROP_THR] = (addr == ADDR_PH_DROP_THR);
    decode_hit[REG_IADC_BLANK] = (addr == ADDR_IADC_BLANK);
    decode_hit[REG_IFILT_SHIFT] = (addr == ADDR_IFILT_SHIFT);
    decode_hit[REG_ISAT] = (addr == ADDR_ISAT);
    decode_hit[REG_ITOTAL] = (addr == ADDR_ITOTAL);
    decode_hit[REG_PROT_EN] = (addr == ADDR_PROT_EN);
    decode_hit[REG_OVP_CFG] = (addr == ADDR_OVP_CFG);
    decode_hit[REG_UVP_CFG] = (addr == ADDR_UVP_CFG);
    decode_hit[REG_AOCP_THR] = (addr == ADDR_AOCP_THR);
    decode_hit[REG_AOCP_DEB] = (addr == ADDR_AOCP_DEB);
    decode_hit[REG_OTP_CFG] = (addr == ADDR_OTP_CFG);
    decode_hit[REG_OCP_CNT] = (addr == ADDR_OCP_CNT);
    decode_hit[REG_HICCUP_CFG] = (addr == ADDR_HICCUP_CFG);
    decode_hit[REG_FAULT_LOG] = (addr == ADDR_FAULT_LOG);
    decode_hit[REG_FAULT_TIME] = (addr == ADDR_FAULT_TIME);
    decode_hit[REG_FAULT_CLR] = (addr == ADDR_FAULT_CLR);
    decode_hit[REG_PG_WIN] = (addr == ADDR_PG_WIN);
    decode_hit[REG_PROT_STATUS] = (addr == ADDR_PROT_STATUS);
    decode_hit[REG_UVP_ARM] = (addr == ADDR_UVP_ARM);
    decode_hit[REG_TR_UP_LVL] = (addr == ADDR_TR_UP_LVL);
    decode_hit[REG_TR_UP_SLOPE] = (addr == ADDR_TR_UP_SLOPE);
    decode_hit[REG_TR_DN_LVL] = (addr == ADDR_TR_DN_LVL);
    decode_hit[REG_TR_DN_SLOPE] = (addr == ADDR_TR_DN_SLOPE);
    decode_hit[REG_TR_OVL_WIDTH] = (addr == ADDR_TR_OVL_WIDTH);
    decode_hit[REG_TR_BLANK_WIDTH] = (addr == ADDR_TR_BLANK_WIDTH);
    decode_hit[REG_TR_CTRL] = (addr == ADDR_TR_CTRL);
    decode_hit[REG_TELEM_CFG] = (addr == ADDR_TELEM_CFG);
    decode_hit[REG_TELEM_IOUT] = (addr == ADDR_TELEM_IOUT);
    decode_hit[REG_TELEM_IOUT_MIN] = (addr == ADDR_TELEM_IOUT_MIN);
    decode_hit[REG_TELEM_IOUT_MAX] = (addr == ADDR_TELEM_IOUT_MAX);
    decode_hit[REG_TELEM_VOUT] = (addr == ADDR_TELEM_VOUT);
    decode_hit[REG_TELEM_VOUT_MIN] = (addr == ADDR_TELEM_VOUT_MIN);
    decode_hit[REG_TELEM_VOUT_MAX] = (addr == ADDR_TELEM_VOUT_MAX);
    decode_hit[REG_ENERGY_LO] = (addr == ADDR_ENERGY_LO);
    decode_hit[REG_ENERGY_HI] = (addr == ADDR_ENERGY_HI);
    decode_hit[REG_CAL_INTERVAL] = (addr == ADDR_CAL_INTERVAL);
    decode_hit[REG_CAL_STATUS] = (addr == ADDR_CAL_STATUS);
    decode_hit[REG_CAL_ERR] = (addr == ADDR_CAL_ERR);
    decode_hit[REG_TUNE_CTRL] = (addr == ADDR_TUNE_CTRL);
    decode_hit[REG_TUNE_FREQ] = (addr == ADDR_TUNE_FREQ);
    decode_hit[REG_TUNE_AMP] = (addr == ADDR_TUNE_AMP);
    decode_hit[REG_TUNE_AVG] = (addr == ADDR_TUNE_AVG);
    decode_hit[REG_TUNE_SETTLE] = (addr == ADDR_TUNE_SETTLE);
    decode_hit[REG_TUNE_PM_TARGET] = (addr == ADDR_TUNE_PM_TARGET);
    decode_hit[REG_TUNE_GTOL] = (addr == ADDR_TUNE_GTOL);
    decode_hit[REG_TUNE_PTOL] = (addr == ADDR_TUNE_PTOL);
    decode_hit[REG_TUNE_MAX_ITER] = (addr == ADDR_TUNE_MAX_ITER);
    decode_hit[REG_TUNE_TIMEOUT] = (addr == ADDR_TUNE_TIMEOUT);
    decode_hit[REG_TUNE_STATUS] = (addr == ADDR_TUNE_STATUS);
    decode_hit[REG_TUNE_K] = (addr == ADDR_TUNE_K);
    decode_hit[REG_TUNE_MIX] = (addr == ADDR_TUNE_MIX);
    decode_hit[REG_TUNE_MAG_U] = (addr == ADDR_TUNE_MAG_U);
    decode_hit[REG_TUNE_MAG_D] = (addr == ADDR_TUNE_MAG_D);
    decode_hit[REG_TUNE_MARGIN] = (addr == ADDR_TUNE_MARGIN);

    // blocks
    decode_hit[REG_COEF] = aligned && (block == BLOCK_COEF) && (index[2:0] <= LAST_COEF);
    decode_hit[REG_TUNE_B] = aligned && (block == BLOCK_TUNE_B) && (index <= LAST_TUNE_B);
    decode_hit[REG_IOFFSET] = aligned && (block == BLOCK_IOFFSET) && (index <= LAST_MAP_PHASE);
    decode_hit[REG_IGAIN] = aligned && (block == BLOCK_IGAIN) && (index <= LAST_MAP_PHASE);
    decode_hit[REG_IPHASE] = aligned && (block == BLOCK_IPHASE) && (index <= LAST_MAP_PHASE);
    decode_hit[REG_TELEM_PH_I] = aligned && (block == BLOCK_TELEM_PH_I) && (index <= LAST_MAP_PHASE);
    decode_hit[REG_TELEM_PH_MIN] = aligned && (block == BLOCK_TELEM_PH_MIN) && (index <= LAST_MAP_PHASE);
    decode_hit[REG_TELEM_PH_MAX] = aligned && (block == BLOCK_TELEM_PH_MAX) && (index <= LAST_MAP_PHASE);
    decode_hit[REG_DL_SCALE] = aligned && (block == BLOCK_DL_SCALE) && (index <= LAST_MAP_PHASE);
  endfunction

  // Encoded select of a one-hot one, REG_NONE for none
  function automatic reg_e encode(input reg_hit_t hit);
    logic [$bits(reg_e)-1:0] code;
    code = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      code |= {$bits(reg_e) {hit[r]}} & $bits(reg_e)'(r);
    end
    return reg_e'(code);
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
