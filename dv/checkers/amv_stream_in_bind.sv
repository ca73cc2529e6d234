// Stream input checker bind

bind amv_stream_in amv_stream_in_checker u_stream_in_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (vin_tvalid),
    .tready     (vin_tready),
    .tpayload   ({vin_tlast, vin_tuser, vin_tdata}),
    .waiting    (state == ST_WAIT),
    .frame_allow(si_frame_allow),
    .out_valid  (si_valid),
    .out_ready  (si_ready),
    .out_record ({si_eol, si_sof, si_data}),
    .frame_start(si_frame_start),
    .frame_end  (si_frame_end)
);
