[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -I rtl/include -y rtl/solver -y rtl/common amv_ldlt_engine_miter.sv amv_ldlt_engine_mutant.v --top amv_ldlt_engine_miter
prep -flatten -top amv_ldlt_engine_miter
setundef -zero

[files]
rtl $AMV_GOLD_RTL
amv_ldlt_engine_mutant.v $AMV_MUTANT
amv_ldlt_engine_miter.sv
