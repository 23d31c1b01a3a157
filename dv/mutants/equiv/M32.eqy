# M32: reset value of load_r in tvr_phase_mgr, small build.
# Every port of the faulty unit must equal the original's for every input
# sequence whose first cycle has i_rst_n low. The wrapper forces that first
# reset and leaves i_rst_n free afterwards.

# Both reads end in a heredoc that the [script] section completes.
[gold]
read_slang -DTVR_BUILD_SMALL -DSYNTHESIS @GOLD@/rtl/tvr_pkg.sv @GOLD@/rtl/tvr_phase_mgr.sv <<EOT

[gate]
read_slang -DTVR_BUILD_SMALL -DSYNTHESIS @GATE@/rtl/tvr_pkg.sv @GATE@/rtl/tvr_phase_mgr.sv <<EOT

[script]
module tvr_phase_mgr_equiv
  import tvr_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  ph_cnt_t                                i_shadow_cnt,
    input  period_t                                i_shadow_period,
    input  logic                                   i_recalc,
    input  logic                                   i_commit,
    input  logic                                   i_auto,
    input  auto_cfg_t                              i_auto_cfg,
    input  itot_t                                  i_itotal,
    input  logic                                   i_period_tick,
    input  logic                                   i_step_up,
    input  logic                                   i_soft_start,
    output logic                                   o_table_busy,
    output ph_cnt_t                                o_active_cnt,
    output logic      [NUM_PHASES-1:0][SPAN_W-1:0] o_offset,
    output recip_t                                 o_recip,
    output logic                                   o_ph_change_evt
);
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  tvr_phase_mgr u_unit (
      .*,
      .i_rst_n(i_rst_n && started_r)
  );
endmodule
EOT
prep -top tvr_phase_mgr_equiv
memory_map
flatten

# RESET AND TABLE PIPELINE
# The reset logic is copied into every partition so that no partition sees a
# free reset in the first cycle. Only the ports are matched, so the whole
# unit, table pipeline and active table included, is one partition.
[match *]
nodefault
gold-match i_*
gold-match o_*

[collect *]
group o_*

# STRATEGIES
# A bounded search from reset runs first, because a load flag set by reset
# takes its operands from whatever the shadow inputs hold in the first cycle.
# PDR runs only if the search finds no difference. The sat strategy is not
# used, because with the installed Yosys it passes any partition that holds a
# register without a check.
[strategy bmc]
use sby
engine smtbmc bitwuzla
depth 20
timeout 600

[strategy pdr]
use sby
engine abc pdr
timeout 1200
