+incdir+rtl/include
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeram7_64x28.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/tb/tb_m2m_reset.sv
