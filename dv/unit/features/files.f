+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/features/amv_feat_mul.v
rtl/features/amv_corner.v
rtl/features/amv_nms.v
rtl/features/amv_wh_desc.v
rtl/features/amv_tile_cap.v
rtl/features/amv_features.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_features_checker.sv
dv/checkers/amv_features_bind.sv
dv/unit/features/tb_features.sv
