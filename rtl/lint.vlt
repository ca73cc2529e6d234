`verilator_config
// Lint waivers, each with its reason

// Outputs that a parent does not need are left open by name on purpose (for example the write arbiter's wlast, which the port guard regenerates)
lint_off -rule PINCONNECTEMPTY

// The busy outputs of the frame scheduler, solve stage and render stage have no reader in either build. Their unit testbenches read them, and the bound checkers read them, or for the scheduler the register that drives them, inside the units
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'solve_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'solve_stage_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'render_busy'*"

// The memory-to-memory build generates no stream input, so the core's video input ports and the scheduler's frame allow and keep outputs have no reader there
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tuser'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tlast'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vin_tvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_frame_allow'*"
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v" -match "*'vid_frame_keep'*"

// The port guard samples the core reset and resets the core from that copy, and takes the same copy as data to close its core side at the edge at which the core's registers are reset
lint_off -rule SYNCASYNCNET -file "*amv_sync_2ff.v" -match "*u_axi_guard.u_core_rst_sync.sync*"
