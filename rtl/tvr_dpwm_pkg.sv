// Types shared by the DPWM units.
package tvr_dpwm_pkg;
  import tvr_pkg::*;

  localparam int unsigned POS_W = FINE_W + SUB_W;  // position inside a clock, 1/16 fs
  localparam int unsigned REL_W = 24;  // signed time relative to a pulse's start cycle, 1/16 fs
  localparam int unsigned CNT_W = 16;  // signed cycle distance to a pulse's start cycle
  localparam int unsigned GEN_W = 2;  // commit generation counter
  localparam int unsigned PROD_W = POS_W + SCALE_W;
  localparam int unsigned TAP_SHIFT = POS_W + SCALE_FRAC;  // x * s / 2^15 gives taps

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

  // Per-pulse settings captured at arming.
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

endpackage
