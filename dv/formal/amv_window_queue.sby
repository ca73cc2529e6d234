[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang amv_window_queue.v amv_window_queue_formal.sv --top amv_window_queue_formal
prep -top amv_window_queue_formal

[files]
amv_formal_reset.svh dv/formal/amv_formal_reset.svh
amv_window_queue.v rtl/render/amv_window_queue.v
amv_window_queue_formal.sv dv/formal/amv_window_queue_formal.sv
