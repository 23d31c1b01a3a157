[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DTVR_BUILD_SMALL tvr_pkg.sv tvr_reg_pkg.sv tvr_regs_sel_pkg.sv tvr_regs_read.sv tvr_regs.sv tvr_formal_regs.sv --top tvr_formal_regs
prep -top tvr_formal_regs

[files]
rtl/tvr_pkg.sv
rtl/tvr_reg_pkg.sv
rtl/tvr_regs_sel_pkg.sv
rtl/tvr_regs_read.sv
rtl/tvr_regs.sv
dv/formal/tvr_formal_regs.sv
