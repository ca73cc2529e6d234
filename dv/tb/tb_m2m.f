-f rtl/amv_m2m_top.f
-f dv/checkers/amv_checkers.f
dv/bfm/amv_apb_master.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_axis_source.sv
dv/bfm/amv_axis_sink.sv
dv/tb/tb_m2m.sv
