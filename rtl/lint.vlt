`verilator_config
// Lint waivers, each with its reason

// Outputs that a parent does not need are left open by name on purpose (for example the write arbiter's wlast, which the port guard regenerates)
lint_off -rule PINCONNECTEMPTY

// The inline build does not integrate its render path yet, so the render's stage, panel and AXI client signals have no reader there
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'out_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'out_retire_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_start'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_set'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_frame'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_warp_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_warp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'rd_arready'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'rd_rvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'wr_awready'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'wr_wready'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'wr_bvalid'*"

// Stage busy flags are read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'solve_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'solve_stage_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_busy'*"

// The memory-to-memory build ties off the core's inline video input, which only the inline build reads
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tuser'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tlast'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_sof'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_eol'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_frame_allow'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_frame_keep'*"
