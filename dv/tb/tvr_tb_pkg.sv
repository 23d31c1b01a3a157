package tvr_tb_pkg;
  import tvr_pkg::*;
  import tvr_reg_pkg::*;

  // CLOCK
  localparam int unsigned CLK_PERIOD_PS = 2353;
  localparam real TCLK = 1.0 / 425.0e6;  // seconds, the time step of the plant

  // PIN EDGES
  typedef struct {
    int  phase;
    bit  hs;
    bit  level;
    real t_cyc;
  } pin_edge_t;

  pin_edge_t pin_edges[$];  // every pin transition, consumed by the edge checker
  pin_edge_t plant_edges[MAX_PHASES][$];  // the same transitions on the plant time axis

  // TIME
  int unsigned cycle;  // index of the newest rising edge, 0 at edge 0
  bit started;  // edge 0 has been seen since the last reset
  longint unsigned tick;  // rising edges since time 0, never reset
  int unsigned reset_count;

  // DELAY LINES
  real dl_tpc[MAX_PHASES] = '{default: 50.0};  // taps per clock
  real dl_drift[MAX_PHASES] = '{default: 0.0};  // taps per clock per million cycles
  int dl_meas_latency[MAX_PHASES] = '{default: 0};  // 64..128, or 0 for random per answer
  int dl_meas_override[MAX_PHASES] = '{default: -1};  // forced count, -2 for no answer

  // POWER STAGE AND PLANT
  real vin = 12.0;
  real v_diode = 0.7;
  real l_phase[MAX_PHASES] = '{default: 150.0e-9};
  real dcr_phase[MAX_PHASES] = '{default: 0.5e-3};
  // The output bank scales with the build so that the LC filter seen by the loop is the same
  // for both builds: 250 uF and 6 mOhm of ESR per phase.
  real c_out = NUM_PHASES * 250.0e-6;
  real esr_out = 6.0e-3 / NUM_PHASES;
  real g_load = 0.0;  // resistive part of the load, siemens
  real load_knee = 0.2;  // volts, the current sink folds back below it

  // LOAD PROFILE
  real load_now = 0.0;  // current sink, A
  real load_target = 0.0;
  real load_step = 0.0;  // A per cycle while ramping

  // PLANT STATE, updated once per cycle
  real il[MAX_PHASES];
  real vc;
  real vout;
  real itot;
  real vsw_avg[MAX_PHASES];

  // PLANT STATISTICS since the last stats_clear
  real vout_min;
  real vout_max;
  real il_min[MAX_PHASES];
  real il_max[MAX_PHASES];
  real dead_rise_min[MAX_PHASES];  // low side off to high side on, cycles
  real dead_fall_min[MAX_PHASES];  // high side off to low side on, cycles
  int unsigned hs_pulses[MAX_PHASES];
  int unsigned shoot_through;

  // ERROR ADC
  int eadc_latency = 4;  // strobe edge to capture edge
  int dac_delay = 4;  // cycles from o_ref_code to the settled DAC output
  real eadc_noise_mv = 0.0;
  int unsigned eadc_samples;
  int unsigned eadc_strobes;

  // CURRENT ADCS: code = IADC_ZERO + offset + I * (1 + gain_err) / IADC_LSB
  localparam int IADC_ZERO = 128;
  localparam real IADC_LSB = 0.1;  // A per code
  int iadc_latency = 4;
  real iadc_offset[MAX_PHASES] = '{default: 0.0};  // codes
  real iadc_gain_err[MAX_PHASES] = '{default: 0.0};  // fraction
  int unsigned iadc_strobes[MAX_PHASES];

  // TEMPERATURE SENSORS AND OCP COMPARATORS
  int temp_interval = 2000;  // cycles between samples of one sensor
  int temp_code[MAX_PHASES] = '{default: 60};
  real ocp_thr[MAX_PHASES] = '{default: 1.0e6};  // A

  // VERDICT
  import "DPI-C" function void tvr_tb_exit(input int code);
  import "DPI-C" function void tvr_tb_quiet();
  int unsigned error_count;
  string first_error;
  bit verdict_done;

  function automatic void tb_error(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    if (error_count <= 20) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // LOAD CONTROL
  function automatic void load_set(real amps);
    load_now = amps;
    load_target = amps;
    load_step = 0.0;
  endfunction

  function automatic void load_ramp(real amps, int cycles);
    load_target = amps;
    load_step   = (cycles > 0) ? (amps - load_now) / cycles : 0.0;
    if (cycles <= 0) load_now = amps;
  endfunction

  function automatic void plant_precharge(real volts);
    vc   = volts;
    vout = volts;
    for (int k = 0; k < MAX_PHASES; k++) il[k] = 0.0;
  endfunction

  function automatic void stats_clear();
    vout_min = vout;
    vout_max = vout;
    shoot_through = 0;
    for (int k = 0; k < MAX_PHASES; k++) begin
      il_min[k] = il[k];
      il_max[k] = il[k];
      dead_rise_min[k] = 1.0e9;
      dead_fall_min[k] = 1.0e9;
      hs_pulses[k] = 0;
    end
  endfunction

  // REGISTER NAMES
  // Names are the register names of the map. Per-phase and coefficient registers take an
  // index in brackets: IOFFSET[3], COEF[9] (bank 1, A2), DL_SCALE[0], TUNE_B[2].
  function automatic bit reg_addr(input string text, output addr_t addr);
    string name;
    int index;
    int open;
    addr_t base;
    bit ok;
    name  = text;
    index = 0;
    open  = -1;
    for (int i = 0; i < text.len(); i++) if (text[i] == "[") open = i;
    if (open > 0) begin
      name  = text.substr(0, open - 1);
      index = text.substr(open + 1, text.len() - 2).atoi();
    end
    ok = 1;
    case (name)
      "ID": base = ADDR_ID;
      "BUILD": base = ADDR_BUILD;
      "CTRL": base = ADDR_CTRL;
      "STATUS": base = ADDR_STATUS;
      "IRQ_STATUS": base = ADDR_IRQ_STATUS;
      "IRQ_ENABLE": base = ADDR_IRQ_ENABLE;
      "ACTIVE_PH": base = ADDR_ACTIVE_PH;
      "ACTIVE_PERIOD": base = ADDR_ACTIVE_PERIOD;
      "VID_TARGET": base = ADDR_VID_TARGET;
      "VID_SLEW": base = ADDR_VID_SLEW;
      "BOOT_VID": base = ADDR_BOOT_VID;
      "SS_SLEW": base = ADDR_SS_SLEW;
      "VID_MAX": base = ADDR_VID_MAX;
      "VID_STATUS": base = ADDR_VID_STATUS;
      "LOADLINE": base = ADDR_LOADLINE;
      "PERIOD": base = ADDR_PERIOD;
      "PHASE_CNT": base = ADDR_PHASE_CNT;
      "PWM_MODE": base = ADDR_PWM_MODE;
      "DT_RISE": base = ADDR_DT_RISE;
      "DT_FALL": base = ADDR_DT_FALL;
      "TON_MIN": base = ADDR_TON_MIN;
      "TOFF_MIN": base = ADDR_TOFF_MIN;
      "DE_THR": base = ADDR_DE_THR;
      "DUTY_OL": base = ADDR_DUTY_OL;
      "DUTY_MIN": base = ADDR_DUTY_MIN;
      "DUTY_MAX": base = ADDR_DUTY_MAX;
      "BAL_KP": base = ADDR_BAL_KP;
      "BAL_KI": base = ADDR_BAL_KI;
      "BAL_TRIM_MAX": base = ADDR_BAL_TRIM_MAX;
      "FF_GAIN": base = ADDR_FF_GAIN;
      "COEF_SEL": base = ADDR_COEF_SEL;
      "COEF": base = ADDR_COEF_BASE;
      "COMP_STATUS": base = ADDR_COMP_STATUS;
      "SAMPLE_DROP_CNT": base = ADDR_SAMPLE_DROP_CNT;
      "PH_DWELL": base = ADDR_PH_DWELL;
      "PH_ADD_THR": base = ADDR_PH_ADD_THR;
      "PH_DROP_THR": base = ADDR_PH_DROP_THR;
      "IADC_BLANK": base = ADDR_IADC_BLANK;
      "IFILT_SHIFT": base = ADDR_IFILT_SHIFT;
      "ISAT": base = ADDR_ISAT;
      "ITOTAL": base = ADDR_ITOTAL;
      "IOFFSET": base = ADDR_IOFFSET_BASE;
      "IGAIN": base = ADDR_IGAIN_BASE;
      "IPHASE": base = ADDR_IPHASE_BASE;
      "PROT_EN": base = ADDR_PROT_EN;
      "OVP_CFG": base = ADDR_OVP_CFG;
      "UVP_CFG": base = ADDR_UVP_CFG;
      "AOCP_THR": base = ADDR_AOCP_THR;
      "AOCP_DEB": base = ADDR_AOCP_DEB;
      "OTP_CFG": base = ADDR_OTP_CFG;
      "OCP_CNT": base = ADDR_OCP_CNT;
      "HICCUP_CFG": base = ADDR_HICCUP_CFG;
      "FAULT_LOG": base = ADDR_FAULT_LOG;
      "FAULT_TIME": base = ADDR_FAULT_TIME;
      "FAULT_CLR": base = ADDR_FAULT_CLR;
      "PG_WIN": base = ADDR_PG_WIN;
      "PROT_STATUS": base = ADDR_PROT_STATUS;
      "UVP_ARM": base = ADDR_UVP_ARM;
      "TR_UP_LVL": base = ADDR_TR_UP_LVL;
      "TR_UP_SLOPE": base = ADDR_TR_UP_SLOPE;
      "TR_DN_LVL": base = ADDR_TR_DN_LVL;
      "TR_DN_SLOPE": base = ADDR_TR_DN_SLOPE;
      "TR_OVL_WIDTH": base = ADDR_TR_OVL_WIDTH;
      "TR_BLANK_WIDTH": base = ADDR_TR_BLANK_WIDTH;
      "TR_CTRL": base = ADDR_TR_CTRL;
      "TELEM_CFG": base = ADDR_TELEM_CFG;
      "CAL_INTERVAL": base = ADDR_CAL_INTERVAL;
      "CAL_STATUS": base = ADDR_CAL_STATUS;
      "CAL_ERR": base = ADDR_CAL_ERR;
      "DL_SCALE": base = ADDR_DL_SCALE_BASE;
      "TUNE_CTRL": base = ADDR_TUNE_CTRL;
      "TUNE_FREQ": base = ADDR_TUNE_FREQ;
      "TUNE_AMP": base = ADDR_TUNE_AMP;
      "TUNE_AVG": base = ADDR_TUNE_AVG;
      "TUNE_SETTLE": base = ADDR_TUNE_SETTLE;
      "TUNE_PM_TARGET": base = ADDR_TUNE_PM_TARGET;
      "TUNE_GTOL": base = ADDR_TUNE_GTOL;
      "TUNE_PTOL": base = ADDR_TUNE_PTOL;
      "TUNE_MAX_ITER": base = ADDR_TUNE_MAX_ITER;
      "TUNE_TIMEOUT": base = ADDR_TUNE_TIMEOUT;
      "TUNE_STATUS": base = ADDR_TUNE_STATUS;
      "TUNE_K": base = ADDR_TUNE_K;
      "TUNE_MIX": base = ADDR_TUNE_MIX;
      "TUNE_MAG_U": base = ADDR_TUNE_MAG_U;
      "TUNE_MAG_D": base = ADDR_TUNE_MAG_D;
      "TUNE_MARGIN": base = ADDR_TUNE_MARGIN;
      "TUNE_B": base = ADDR_TUNE_B_BASE;
      default: ok = 0;
    endcase
    addr = base + addr_t'(4 * index);
    return ok;
  endfunction

endpackage
