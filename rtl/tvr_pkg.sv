// Build parameters, number formats and unit interface types.
package tvr_pkg;

  // Shared by every unit and the testbench, so no single build uses them all.
  /* verilator lint_off UNUSEDPARAM */

  // BUILD
`ifdef TVR_BUILD_SMALL
  localparam int unsigned NUM_PHASES = 4;
`else
  localparam int unsigned NUM_PHASES = 12;
`endif
  localparam int unsigned MAX_PHASES = 12;  // register map span, build independent
  localparam int unsigned PH_IDX_W = 4;
  localparam int unsigned PH_CNT_W = 4;

  typedef logic [PH_IDX_W-1:0] ph_idx_t;
  typedef logic [PH_CNT_W-1:0] ph_cnt_t;
  typedef logic [NUM_PHASES-1:0] ph_mask_t;

  // TIME BASE
  // Absolute time is {coarse, fine, sub}: clock cycles, 1/32 clock, 1/16 fine step.
  localparam int unsigned FINE_W = 5;
  localparam int unsigned SUB_W = 4;
  localparam int unsigned COARSE_W = 24;
  localparam int unsigned TIME_W = COARSE_W + FINE_W + SUB_W;
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned SPAN_W = PERIOD_W + SUB_W;  // offsets and on-times, 1/16 fine step

  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic [SPAN_W-1:0] span_t;

  localparam int unsigned PERIOD_MIN = 6800;  // 2 MHz
  localparam int unsigned PERIOD_MAX = 54400;  // 250 kHz
  localparam int unsigned PERIOD_RESET = 13600;  // 1 MHz

  // Stages from the edge commit register to the gate output register.
  localparam int unsigned COMMIT_LEAD = 4;
  // Cycles from the commit point to the coarse cycle of the next master period start.
  localparam int unsigned COMMIT_ADVANCE = 48;
  // Coarse cycle of the first master period start after reset.
  localparam int unsigned FIRST_START = 64;
  // A duty latched at edge d is used by commit decisions from edge d + ONTIME_LAT on.
  localparam int unsigned ONTIME_LAT = 4;
  // Error-ADC capture edge to duty latch edge, upper bound.
  localparam int unsigned DUTY_LAT_MAX = 16;

  // DEAD TIME AND CLAMPS, fine steps
  localparam int unsigned DT_W = 9;
  localparam int unsigned TON_MIN_W = 10;
  localparam int unsigned TOFF_MIN_W = 10;
  typedef logic [DT_W-1:0] dt_t;

  // DUTY AND COMPENSATOR
  localparam int unsigned DUTY_W = 16;
  typedef logic [DUTY_W-1:0] duty_t;
  localparam int unsigned COEF_W = 24;
  localparam int unsigned COEF_A_FRAC = 20;  // a1..a3 range [-8, 8)
  localparam int unsigned COEF_B_FRAC = 8;  // b0..b3 in duty LSB per mV
  localparam int unsigned COMP_FRAC = 8;  // output history fraction bits
  localparam int unsigned COMP_HIST_W = DUTY_W + COMP_FRAC;
  localparam int unsigned COMP_INTERVAL = 17;  // minimum cycles between accepted samples
  localparam int unsigned NUM_COEF = 7;
  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    coef_t b3;
    coef_t b2;
    coef_t b1;
    coef_t b0;
    coef_t a3;
    coef_t a2;
    coef_t a1;
  } coef_bank_t;

  // VOLTAGE CODES, 0.5 mV per LSB
  localparam int unsigned VID_W = 12;
  localparam int unsigned SLEW_W = 9;
  localparam int unsigned SLEW_DEN = 425;  // clock cycles per microsecond
  localparam int unsigned SEARCH_STEP = 250;  // 125 mV
  typedef logic [VID_W-1:0] vid_t;

  // ERROR SAMPLES, 1 mV per LSB, reference minus output
  localparam int unsigned ERR_W = 8;
  typedef logic signed [ERR_W-1:0] err_t;
  localparam logic signed [ERR_W-1:0] ERR_SAT_LO = -8'sd128;
  localparam logic signed [ERR_W-1:0] ERR_SAT_HI = 8'sd127;

  // CURRENT, 1/64 A per LSB after offset and gain correction
  localparam int unsigned IADC_W = 10;
  localparam int unsigned CUR_W = 16;
  localparam int unsigned ITOT_W = 20;
  localparam int unsigned IGAIN_W = 16;
  localparam int unsigned IGAIN_FRAC = 12;
  localparam int unsigned IFILT_FRAC = 8;
  typedef logic [IADC_W-1:0] iadc_t;
  typedef logic signed [CUR_W-1:0] cur_t;
  typedef logic signed [ITOT_W-1:0] itot_t;
  typedef logic signed [IADC_W-1:0] ioffset_t;
  typedef logic [IGAIN_W-1:0] igain_t;

  // Load line: droop codes = (itotal * LOADLINE * LL_MUL) >> LL_SHIFT, about itotal * LOADLINE / 3200.
  localparam int unsigned LL_W = 10;
  localparam int unsigned LL_MUL = 1311;
  localparam int unsigned LL_SHIFT = 22;

  // TEMPERATURE
  localparam int unsigned TEMP_W = 8;
  typedef logic [TEMP_W-1:0] temp_t;

  // DELAY LINES
  localparam int unsigned TAP_W = 6;
  localparam int unsigned SCALE_W = 12;  // taps per clock, 6 fraction bits
  localparam int unsigned SCALE_FRAC = 6;
  localparam logic [SCALE_W-1:0] SCALE_DEFAULT = 12'd2048;  // 32 taps per clock
  localparam logic [SCALE_W-1:0] SCALE_MIN = 12'd2560;  // 40 taps per clock
  localparam int unsigned CAL_WINDOW = 64;  // clocks per measurement
  localparam int unsigned CAL_TIMEOUT = 256;
  typedef logic [TAP_W-1:0] tap_t;
  typedef logic [SCALE_W-1:0] scale_t;

  // BALANCER TRIMS, 1/16 fine step, signed
  localparam int unsigned TRIM_W = 14;
  typedef logic signed [TRIM_W-1:0] trim_t;

  // RECIPROCALS
  localparam int unsigned RECIP_W = 25;
  localparam int unsigned RECIP_SHIFT = 24;
  typedef logic [RECIP_W-1:0] recip_t;

  // round(2^24 / n) for n = 1..12, used for offsets k*P/N and the balancer mean
  function automatic recip_t recip_of(input ph_cnt_t n);
    unique case (n)
      4'd1: recip_of = 25'd16777216;
      4'd2: recip_of = 25'd8388608;
      4'd3: recip_of = 25'd5592405;
      4'd4: recip_of = 25'd4194304;
      4'd5: recip_of = 25'd3355443;
      4'd6: recip_of = 25'd2796203;
      4'd7: recip_of = 25'd2396745;
      4'd8: recip_of = 25'd2097152;
      4'd9: recip_of = 25'd1864135;
      4'd10: recip_of = 25'd1677722;
      4'd11: recip_of = 25'd1525201;
      4'd12: recip_of = 25'd1398101;
      default: recip_of = 25'd0;
    endcase
  endfunction

  // FAULT SOURCES
  typedef enum logic [3:0] {
    FLT_NONE = 4'd0,
    FLT_OVP  = 4'd1,
    FLT_UVP  = 4'd2,
    FLT_OCP  = 4'd3,
    FLT_AOCP = 4'd4,
    FLT_OTP  = 4'd5
  } fault_src_e;

  // RAIL SEQUENCE STATES
  typedef enum logic [2:0] {
    RAIL_OFF      = 3'd0,
    RAIL_WAIT_CAL = 3'd1,
    RAIL_SEARCH   = 3'd2,
    RAIL_SOFT     = 3'd3,
    RAIL_RUN      = 3'd4,
    RAIL_FAULT    = 3'd5
  } rail_state_e;

  // SHADOWED CONFIGURATION, active copy committed at the commit point
  typedef struct packed {
    period_t period;
    ph_cnt_t phase_cnt;
    logic dual_edge;
    logic dither;
    logic diode_emu;
    dt_t dt_rise;
    dt_t dt_fall;
    logic [TON_MIN_W-1:0] ton_min;
    logic [TOFF_MIN_W-1:0] toff_min;
    cur_t de_thr;
    logic [LL_W-1:0] loadline;
    logic [7:0] bal_kp;
    logic [7:0] bal_ki;
    trim_t bal_trim_max;
  } pwm_cfg_t;

  // IMMEDIATE CONFIGURATION
  typedef struct packed {
    logic en;
    logic hold;
    logic open_loop;
    logic cal_en;
    logic tr_en;
    logic hiccup_en;
    logic auto_ph;
    logic bal_en;
  } ctrl_t;

  typedef struct packed {
    vid_t boot_vid;
    vid_t vid_max;
    logic [SLEW_W-1:0] vid_slew;
    logic [SLEW_W-1:0] ss_slew;
  } sp_cfg_t;

  typedef struct packed {
    logic  coef_sel;
    duty_t duty_min;
    duty_t duty_max;
  } comp_cfg_t;

  typedef struct packed {
    logic [7:0] iadc_blank;   // cycles
    logic [3:0] ifilt_shift;
  } fe_cfg_t;

  typedef struct packed {
    logic ovp_en;
    logic uvp_en;
    logic aocp_en;
    logic otp_en;
    logic ocp_en;
    logic [6:0] ovp_thr;  // mV above reference
    logic [7:0] ovp_deb;  // samples
    logic [6:0] uvp_thr;  // mV below reference
    logic [7:0] uvp_deb;
    logic [ITOT_W-2:0] aocp_thr;  // 1/64 A
    logic [15:0] aocp_deb;  // cycles
    temp_t otp_thr;
    temp_t otp_hyst;
    logic [7:0] otp_deb;  // samples
    logic [7:0] ocp_cnt;  // consecutive truncated periods
    logic [15:0] hiccup_time;  // units of 1024 cycles
    logic [7:0] retry_max;
    logic [6:0] pg_win;  // mV
    logic [11:0] uvp_arm;  // units of 1024 cycles
  } prot_cfg_t;

  typedef struct packed {
    logic [6:0] up_lvl;  // mV
    logic [7:0] up_slope;  // mV/us
    logic [6:0] dn_lvl;
    logic [7:0] dn_slope;  // mV/us
    logic [11:0] ovl_width;  // bound, cycles
    logic [11:0] blank_width;  // bound, cycles
    logic brake;  // both switches off while blanked
    logic timed;  // every action lasts its bound
  } tr_cfg_t;

  typedef struct packed {
    logic [7:0] dwell;  // master periods
    cur_t add_thr;  // per active phase
    cur_t drop_thr;
  } auto_cfg_t;

  typedef struct packed {
    logic [3:0] window;  // 2^window master periods
  } tel_cfg_t;

  typedef struct packed {
    logic [15:0] interval;  // cycles between line visits
  } cal_cfg_t;

  // TELEMETRY RESULTS, last complete window
  typedef struct packed {
    logic [NUM_PHASES-1:0][CUR_W-1:0] ph_avg;
    logic [NUM_PHASES-1:0][CUR_W-1:0] ph_min;
    logic [NUM_PHASES-1:0][CUR_W-1:0] ph_max;
    itot_t itot_avg;
    itot_t itot_min;
    itot_t itot_max;
    vid_t vout_avg;
    vid_t vout_min;
    vid_t vout_max;
    logic [47:0] energy;
  } tel_res_t;

  // FAULT LOG
  typedef struct packed {
    logic valid;
    fault_src_e src;
    ph_idx_t phase;
    logic [31:0] stamp;
  } fault_log_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
