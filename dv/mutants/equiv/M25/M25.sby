[options]
mode prove

[engines]
abc scorr -l; strash; pdr

[script]
read_slang -I rtl/include -y rtl/render -y rtl/common amv_ewa_setup_miter.sv amv_ewa_setup_mutant.v --top amv_ewa_setup_miter
prep -flatten -top amv_ewa_setup_miter
memory_map
chtype -map $shiftx $shift
setundef -zero -init
opt -full

[files]
rtl $AMV_GOLD_RTL
amv_ewa_setup_mutant.v $AMV_MUTANT
amv_ewa_setup_miter.sv
