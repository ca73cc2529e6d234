// Stream input checker bind

bind amv_stream_in amv_stream_in_checker u_stream_in_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_valid (vin_tvalid),
    .port_ready (vin_tready),
    .port_payload({vin_tlast, vin_tuser, vin_tdata}),
    .tvalid     (in_valid),
    .tready     (in_ready),
    .tpayload   ({in_last, in_user, in_data}),
    .waiting    (state == ST_WAIT),
    .frame_allow(si_frame_allow),
    .out_valid  (si_valid),
    .out_ready  (si_ready),
    .out_record ({si_eol, si_sof, si_data}),
    .frame_start(si_frame_start),
    .frame_end  (si_frame_end),
    .frame_abort(si_frame_abort)
);
