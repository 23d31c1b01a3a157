# M25: bit select of the otp_en reset value in tvr_regs, small build.
# Every port of the faulty unit must equal the original's for every input
# sequence and every start state, with no assumption on i_rst_n. Both reset
# values are bits of the same constant, so after elaboration the two register
# files hold the same logic and every partition is matched.

[gold]
read_slang -DTVR_BUILD_SMALL -DSYNTHESIS --top tvr_regs @GOLD@/rtl/tvr_pkg.sv @GOLD@/rtl/tvr_reg_pkg.sv @GOLD@/rtl/tvr_regs_sel_pkg.sv @GOLD@/rtl/tvr_regs_read.sv @GOLD@/rtl/tvr_regs.sv
prep -top tvr_regs
memory_map
flatten

[gate]
read_slang -DTVR_BUILD_SMALL -DSYNTHESIS --top tvr_regs @GATE@/rtl/tvr_pkg.sv @GATE@/rtl/tvr_reg_pkg.sv @GATE@/rtl/tvr_regs_sel_pkg.sv @GATE@/rtl/tvr_regs_read.sv @GATE@/rtl/tvr_regs.sv
prep -top tvr_regs
memory_map
flatten

# Bits of one wire are proved together, to keep the number of solver runs low.
[collect *]
join *

# Only the sby strategy is used. With the installed Yosys, the sat strategy
# constrains the start state of every gate register to be both undefined and
# defined, so any partition holding a register passes without a check.
[strategy pdr]
use sby
engine abc pdr
timeout 1200
