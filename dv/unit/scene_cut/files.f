+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/saliency/amv_scene_cut.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_scene_cut_checker.sv
dv/checkers/amv_scene_cut_bind.sv
dv/unit/scene_cut/tb_scene_cut.sv
