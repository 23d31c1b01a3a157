// Types shared by the DPWM units.
package tvr_dpwm_pkg;
  import tvr_pkg::*;

  localparam int unsigned POS_W = FINE_W + SUB_W;  // position inside a clock, 1/16 fs
  localparam int unsigned GEN_W = 2;  // commit generation counter
  localparam int unsigned PROD_W = POS_W + SCALE_W;
  localparam int unsigned TAP_SHIFT = POS_W + SCALE_FRAC;  // x * s / 2^15 gives taps

  // Relative times reach 16 * PERIOD_MAX plus a start position, a dead time and a trim,
  // and reach back a dead time and half a trim before the start cycle.
  localparam int unsigned REL_W = $clog2(16 * PERIOD_MAX + 3 * (1 << 13)) + 1;
  localparam int unsigned CNT_W = REL_W - POS_W;  // signed cycle distance to a pulse's start cycle
  localparam int unsigned SUCC_W = REL_W + 1;  // distance to the next start, up to two periods

  typedef logic [POS_W-1:0] pos_t;
  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [CNT_W-1:0] dist_t;
  typedef logic [GEN_W-1:0] gen_t;

  // One scheduled gate transition, placed COMMIT_LEAD edges after its issue.
  typedef struct packed {
    logic valid;
    logic on;
    logic lead;   // leading edge of a pulse (low side off)
    logic start;  // pulse start S, also without a gate change
    pos_t pos;
  } gate_evt_t;

  // Pulse settings of one phase.
  typedef struct packed {
    period_t period;
    logic dual_edge;
    logic dither;
    logic diode_emu;
    dt_t dt_rise;
    dt_t dt_fall;
    logic [TON_MIN_W-1:0] ton_min;
    logic [TOFF_MIN_W-1:0] toff_min;
    cur_t de_thr;
    trim_t trim;
  } pulse_cfg_t;

  // Terms of one commit generation, relative to a pulse's exact start S. Each is added to the
  // start position once per pulse.
  typedef struct packed {
    pulse_cfg_t cfg;
    rel_t       x_base;  // moving trailing edge before on-time and trim
    rel_t       lo;      // earliest trailing edge, never past hi
    rel_t       hi;      // latest trailing edge without a successor
    rel_t       fixed;   // trailing edge mode: high side on; dual edge mode: centre less DT_RISE
    rel_t       on_lo;   // dual edge mode: earliest leading edge
    rel_t       on_hi;   // dual edge mode: latest leading edge, never before on_lo
    rel_t       tail;    // S + 16*P
    rel_t       margin;  // successor start to the latest trailing edge
    rel_t       skip;    // moving edge at an on-time of exactly TON_MIN, trim left out
  } gen_terms_t;

  // Edge times of one armed pulse, relative to its start cycle.
  typedef struct packed {
    pos_t start_pos;
    logic trim_lsb;
    rel_t x_base;
    rel_t lo;
    rel_t hi;
    rel_t fixed;
    rel_t on_lo;
    rel_t on_hi;
    rel_t tail;
    rel_t skip;
  } pulse_arm_t;

endpackage
