[options]
mode prove

[engines]
abc scorr -l; strash; pdr

[script]
read_slang -I rtl/include -y rtl/control -y rtl/common amv_regs_miter.sv amv_regs_mutant.v --top amv_regs_miter
prep -flatten -top amv_regs_miter
memory_map
chtype -map $shiftx $shift
setundef -zero -init
opt -full

[files]
rtl $AMV_GOLD_RTL
amv_regs_mutant.v $AMV_MUTANT
amv_regs_miter.sv
