dv/bfm/amv_apb_master.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_axis_source.sv
dv/bfm/amv_axis_sink.sv
dv/unit/bfm/tb_bfm.sv
