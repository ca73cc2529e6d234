+incdir+rtl/include
+define+SYNTHESIS
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeram7_64x28.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_1rw.v
dv/unit/ram_tiling/tb_ram_tiling.sv
