+incdir+rtl/include
+define+SYNTHESIS
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
dv/unit/ram_tree/tb_ram_tree.sv
