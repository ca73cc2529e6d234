+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_fp_mul.v
rtl/solver/amv_fp_pack.v
rtl/solver/amv_fp_recip_seed.v
rtl/solver/amv_fp_recip.v
rtl/solver/amv_pcs_add.v
rtl/solver/amv_pcs_lane.v
rtl/solver/amv_pcs_dot.v
rtl/solver/amv_ldlt_lanes.v
rtl/solver/amv_ldlt_record.v
rtl/solver/amv_ldlt_engine.v
dv/checkers/amv_ldlt_engine_checker.sv
dv/checkers/amv_ldlt_engine_bind.sv
dv/unit/ldlt_engine/tb_ldlt_engine.sv
