# M09: reset value of otp_episode_r in tvr_protect, small build.
# Every port of the faulty unit must equal the original's for every input
# sequence whose first cycle has i_rst_n low. The wrapper forces that first
# reset and leaves i_rst_n free afterwards.

# Both reads end in a heredoc that the [script] section completes.
[gold]
read_slang -DTVR_BUILD_SMALL -DSYNTHESIS @GOLD@/rtl/tvr_pkg.sv @GOLD@/rtl/tvr_protect.sv <<EOT

[gate]
read_slang -DTVR_BUILD_SMALL -DSYNTHESIS @GATE@/rtl/tvr_pkg.sv @GATE@/rtl/tvr_protect.sv <<EOT

[script]
module tvr_protect_equiv
  import tvr_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_en,
    input  logic                                     i_hiccup_en,
    input  prot_cfg_t                                i_cfg,
    input  rail_state_e                              i_rail_state,
    input  logic                                     i_pre_bias,
    input  logic                                     i_err_valid,
    input  err_t                                     i_err,
    input  ph_mask_t                                 i_temp_valid,
    input  logic        [NUM_PHASES-1:0][TEMP_W-1:0] i_temp_code,
    input  ph_mask_t                                 i_ocp_sync,
    input  ph_mask_t                                 i_phase_start,
    input  ph_mask_t                                 i_ocp_trunc_evt,
    input  itot_t                                    i_itotal,
    input  logic                                     i_clr_latch,
    input  logic                                     i_clr_log,
    output logic                                     o_fault,
    output logic                                     o_fault_evt,
    output fault_log_t                               o_fault_log,
    output logic        [           7:0]             o_retry_cnt,
    output logic                                     o_locked,
    output logic                                     o_pgood
);
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  tvr_protect u_unit (
      .*,
      .i_rst_n(i_rst_n && started_r)
  );
endmodule
EOT
prep -top tvr_protect_equiv
memory_map
flatten

# RESET AND EPISODE LOOP
# The reset logic is copied into every partition so that no partition sees a
# free reset in the first cycle. The episode flag differs right after reset,
# so it and the latch loop that reads it are left unmatched, and the latch is
# proved together with every block that reads it.
[match *]
gold-nomatch started_r
gold-nomatch u_unit.i_rst_n
gold-nomatch u_unit.otp_episode_r
gold-nomatch u_unit.clr_hiccup
gold-nomatch u_unit.latch_free
gold-nomatch u_unit.fault_set
gold-nomatch u_unit.fault_nxt

[collect *]
join *

[partition *]
sticky u_unit.fault_r
sticky u_unit.o_fault
sticky o_fault
name episode u_unit.fault_r

# STRATEGIES
# Only the sby strategy is used. With the installed Yosys, the sat strategy
# constrains the start state of every gate register to be both undefined and
# defined, so any partition holding a register passes without a check. PDR
# finds the invariant of the episode partition by itself.
[strategy pdr]
use sby
engine abc pdr
timeout 1200
