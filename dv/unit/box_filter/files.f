+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/saliency/amv_box_filter.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_box_filter_checker.sv
dv/checkers/amv_box_filter_bind.sv
dv/unit/box_filter/tb_box_filter.sv
