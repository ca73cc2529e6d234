+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_sync_fifo.v
rtl/features/amv_feat_mul.v
rtl/features/amv_binner.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_binner_checker.sv
dv/checkers/amv_binner_bind.sv
dv/unit/binner/tb_binner.sv
