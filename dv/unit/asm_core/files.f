+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_pcs_lane.v
rtl/solver/amv_pcs_add.v
rtl/solver/amv_fp_pack.v
rtl/assembly/amv_asm_compare.v
rtl/assembly/amv_asm_mac.v
rtl/assembly/amv_asm_core.v
dv/checkers/amv_asm_core_checker.sv
dv/checkers/amv_asm_core_bind.sv
dv/unit/asm_core/tb_asm_core.sv
