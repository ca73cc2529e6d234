+incdir+rtl/include
+define+AMV_NETLIST
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeram7_64x28.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/bfm/amv_apb_master.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_axis_source.sv
dv/bfm/amv_axis_sink.sv
dv/tb/tb_m2m.sv
