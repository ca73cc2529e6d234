[options]
mode prove

[engines]
abc scorr -l; strash; pdr

[script]
read_slang -I rtl/include -y rtl/control -y rtl/common amv_frame_sched_miter.sv amv_frame_sched_mutant.v --top amv_frame_sched_miter
prep -flatten -top amv_frame_sched_miter
memory_map
chtype -map $shiftx $shift
setundef -zero -init
opt -full

[files]
rtl $AMV_GOLD_RTL
amv_frame_sched_mutant.v $AMV_MUTANT
amv_frame_sched_miter.sv
